// Fetcher proof invariant table

package mbo_sq_fetch_fv_pkg;
  import mbo_pkg::*;

  localparam int CHECK_W = 64;
  localparam int INV_OUT_DEPTH = 4;
  localparam int INV_RETIRE_DEPTH = 2;
  localparam int INV_BUFFER_DEPTH = FETCH_SLOTS * FETCH_MAX_ENTRIES * (SQE_BYTES / HBEAT_BYTES);

  // Single checks
  localparam int C_ALLOC = 0;
  localparam int C_COUNTS = 1;
  localparam int C_CREDIT = 2;
  localparam int C_AR_COUNT = 3;
  localparam int C_AR_PTRS = 4;
  localparam int C_HEAD = 5;
  localparam int C_DRAIN_POS = 6;
  localparam int C_IN_FLIGHT = 7;
  localparam int C_BETWEEN = 8;
  localparam int C_OUT_RANGE = 9;
  localparam int C_OUT_PTRS = 10;
  localparam int C_STAGE_HIGH = 11;
  localparam int C_STAGE_LOW = 12;
  localparam int C_LOW_HELD = 13;
  localparam int C_POP_ENTRY = 14;
  localparam int C_RETIRE_RANGE = 15;
  localparam int C_RETIRE_PTRS = 16;
  localparam int C_UNRETIRED_SUM = 17;
  localparam int C_HELD_SUM = 18;
  localparam int C_FILL_SLOT = 19;
  localparam int C_FILL_DATA = 20;

  // Checks per read queue place, ID, slot, output place and buffer word
  localparam int C_AR_ENTRY = 21;
  localparam int C_HOST_TAIL = C_AR_ENTRY + FETCH_SLOTS;
  localparam int C_HOST_COUNT = C_HOST_TAIL + ID_FETCH_NUM;
  localparam int C_HOST_HEAD = C_HOST_COUNT + ID_FETCH_NUM;
  localparam int C_HOST_BEAT = C_HOST_HEAD + ID_FETCH_NUM;
  localparam int C_RX = C_HOST_BEAT + ID_FETCH_NUM;
  localparam int C_HOST_READ = C_RX + ID_FETCH_NUM;
  localparam int C_HOST_WINDOW = C_HOST_READ + FETCH_SLOTS;
  localparam int C_META = C_HOST_WINDOW + FETCH_SLOTS;
  localparam int C_WORD = C_META + FETCH_SLOTS;
  localparam int C_ARRIVED = C_WORD + FETCH_SLOTS;
  localparam int C_DRAINED = C_ARRIVED + FETCH_SLOTS;
  localparam int C_DONE = C_DRAINED + FETCH_SLOTS;
  localparam int C_UNRETIRED_LIVE = C_DONE + FETCH_SLOTS;
  localparam int C_NUMBER = C_UNRETIRED_LIVE + FETCH_SLOTS;
  localparam int C_OUT_ENTRY = C_NUMBER + FETCH_SLOTS;
  localparam int C_RETIRE_ENTRY = C_OUT_ENTRY + INV_OUT_DEPTH;
  localparam int C_BUFFER = C_RETIRE_ENTRY + INV_RETIRE_DEPTH;
  localparam int CHECKS = C_BUFFER + INV_BUFFER_DEPTH;

endpackage
