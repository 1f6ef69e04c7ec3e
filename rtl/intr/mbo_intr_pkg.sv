// Interrupt block definitions

package mbo_intr_pkg;
  import mbo_pkg::*;

  // Register window
  localparam logic [BAR_ADDR_W-1:0] BAR_INTMS = 14'h000C;
  localparam logic [BAR_ADDR_W-1:0] BAR_INTMC = 14'h0010;
  localparam int REGION_LSB = 12;
  localparam logic [1:0] REGION_TABLE = 2'd2;
  localparam logic [1:0] REGION_PBA = 2'd3;
  localparam int ENTRY_SHIFT = 4;
  localparam int ENTRY_INDEX_W = REGION_LSB - ENTRY_SHIFT;
  localparam int PBA_INDEX_W = REGION_LSB - 2;
  localparam logic [1:0] DWORD_ADDR_LO = 2'd0;
  localparam logic [1:0] DWORD_ADDR_HI = 2'd1;
  localparam logic [1:0] DWORD_DATA = 2'd2;
  localparam logic [1:0] DWORD_CONTROL = 2'd3;
  localparam int LOCAL_MASK_BITS = 32;
  localparam int ADDR_RO_BITS = 2;

  // Messages
  localparam int MSG_IDS = ID_INTR_NUM;
  localparam int MSG_ID_W = $clog2(MSG_IDS);
  localparam int MSG_COUNT_W = $clog2(MSG_IDS + 1);
  localparam int EVENT_DEPTH = 4;
  localparam int FN_COUNT_W = 6;
  localparam int SCAN_GROUP = 32;


  // MSI-X table entry held in the RAM
  typedef struct packed {
    logic [31:0] data;
    logic [31:0] addr_hi;
    logic [31:0] addr_lo;
  } mbo_intr_entry_t;

  // Accepted CQE event
  typedef struct packed {
    logic [FN_W-1:0]  fn;
    logic [VEC_W-1:0] vector;
    logic [VEC_W-1:0] local_vector;
    logic             ien;
  } mbo_intr_event_t;

  // Message on its way to the host port
  typedef struct packed {
    logic [FN_W-1:0]  fn;
    logic [VEC_W-1:0] vector;
  } mbo_intr_msg_t;

endpackage
