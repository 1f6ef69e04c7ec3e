// Fetcher proof invariant table

package mbo_sq_fetch_fv_pkg;
  import mbo_pkg::*;

  localparam int CHECK_W = 64;
  localparam int INV_CLASSES = 2;
  localparam int INV_OUT_DEPTH = 2;
  localparam int INV_RETIRE_DEPTH = 2;
  localparam int INV_BUFFER_DEPTH = FETCH_SLOTS * FETCH_MAX_ENTRIES * (SQE_BYTES / HBEAT_BYTES);

  // Slot map
  // I/O slots come first and read on the ID of their low bits. Admin slots follow and read on
  // the last ID, which they share with I/O slots.
  localparam int INV_ADMIN_ID = ID_FETCH_NUM - 1;
  localparam int INV_IO_ROUNDS = FETCH_IO_SLOTS / ID_FETCH_NUM;

  // Read queues of the fetcher, in the order the harness lists their places
  localparam int INV_LOW_DEPTH = (FETCH_IO_SLOTS - INV_IO_ROUNDS > 1) ? FETCH_IO_SLOTS - INV_IO_ROUNDS : 2;
  localparam int INV_SHARED_IO_DEPTH = (INV_IO_ROUNDS > 1) ? INV_IO_ROUNDS : 2;
  localparam int INV_ADMIN_AR_DEPTH = (FETCH_ADMIN_SLOTS > 1) ? FETCH_ADMIN_SLOTS : 2;
  localparam int INV_AR_DEPTH = INV_LOW_DEPTH + INV_SHARED_IO_DEPTH + INV_ADMIN_AR_DEPTH;

  // Class order of the shared ID at the host, which can hold every read of that ID at once
  localparam int INV_ORDER_DEPTH = INV_IO_ROUNDS + FETCH_ADMIN_SLOTS;

  // The buffer words of the slots past the largest power of two are held in a second RAM
  localparam int INV_SLOT_W = $clog2(FETCH_SLOTS);
  localparam int INV_MAIN_SLOTS = (FETCH_SLOTS == 2 ** INV_SLOT_W) ? FETCH_SLOTS : 2 ** (INV_SLOT_W - 1);
  localparam int INV_MAIN_DEPTH = INV_MAIN_SLOTS * FETCH_MAX_ENTRIES * (SQE_BYTES / HBEAT_BYTES);

  // Single checks
  localparam int C_ALLOC = 0;
  localparam int C_COUNTS = 1;
  localparam int C_CREDIT = 2;
  localparam int C_AR_COUNT = 3;
  localparam int C_AR_PTRS = 4;
  localparam int C_STAGE_HIGH = 5;
  localparam int C_STAGE_LOW = 6;
  localparam int C_LOW_HELD = 7;
  localparam int C_RETIRE_RANGE = 8;
  localparam int C_RETIRE_PTRS = 9;
  localparam int C_UNRETIRED_SUM = 10;
  localparam int C_HELD_SUM = 11;
  localparam int C_FILL_SLOT = 12;
  localparam int C_FILL_DATA = 13;
  localparam int C_ADMIN_ALLOC = 14;
  localparam int C_ADMIN_TAIL = 15;
  localparam int C_ADMIN_COUNT = 16;
  localparam int C_ADMIN_HEAD = 17;
  localparam int C_ADMIN_RX = 18;
  localparam int C_ORDER_COUNT = 19;
  localparam int C_SHARED_COUNT = 20;
  localparam int C_PORT_VIEW = 21;
  localparam int C_AR_WAIT = 22;

  // Checks per class
  localparam int C_LIST_COUNT = 23;
  localparam int C_LIST_PTRS = C_LIST_COUNT + INV_CLASSES;
  localparam int C_DRAIN_POS = C_LIST_PTRS + INV_CLASSES;
  localparam int C_IN_FLIGHT = C_DRAIN_POS + INV_CLASSES;
  localparam int C_BETWEEN = C_IN_FLIGHT + INV_CLASSES;
  localparam int C_OUT_RANGE = C_BETWEEN + INV_CLASSES;
  localparam int C_OUT_PTRS = C_OUT_RANGE + INV_CLASSES;
  localparam int C_POP_ENTRY = C_OUT_PTRS + INV_CLASSES;

  // Checks per slot list place, read queue place, ID, slot, output place and buffer word
  localparam int C_LIST_ENTRY = C_POP_ENTRY + INV_CLASSES;
  localparam int C_AR_ENTRY = C_LIST_ENTRY + INV_CLASSES * FETCH_SLOTS;
  localparam int C_HOST_TAIL = C_AR_ENTRY + INV_AR_DEPTH;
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
  localparam int C_CLASS = C_NUMBER + FETCH_SLOTS;
  localparam int C_OUT_ENTRY = C_CLASS + FETCH_SLOTS;
  localparam int C_RETIRE_ENTRY = C_OUT_ENTRY + INV_CLASSES * INV_OUT_DEPTH;
  localparam int C_SHARED_ENTRY = C_RETIRE_ENTRY + INV_RETIRE_DEPTH;
  localparam int C_BUFFER = C_SHARED_ENTRY + HID_READS;
  localparam int CHECKS = C_BUFFER + INV_BUFFER_DEPTH;

endpackage
