// Testbench error count access

#include "verilated.h"

// Raise the error limit so an assertion failure is counted instead of stopping the run.
extern "C" void mbo_tb_set_error_limit(int limit) {
    Verilated::threadContextp()->errorLimit(limit);
}

extern "C" int mbo_tb_error_count() {
    return Verilated::threadContextp()->errorCount();
}
