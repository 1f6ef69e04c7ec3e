// Command parser internal types

package mbo_cmd_parse_pkg;

  import mbo_pkg::*;

  // Tag states
  typedef enum logic [1:0] {
    TAG_FREE  = 2'd0,
    TAG_FRONT = 2'd1,
    TAG_BACK  = 2'd2,
    TAG_CPL   = 2'd3
  } parse_tag_state_e;

  // Sources that hand a tag to the back end or firmware
  localparam int BACK_CMD = 0;
  localparam int BACK_MBX = 1;
  localparam int BACK_ERR = 2;
  localparam int BACK_SOURCES = 3;

  // Dispatch queues
  localparam int DISP_IO = 0;
  localparam int DISP_ADMIN = 1;
  localparam int DISP_QUEUES = 2;

  // SQE fields (bit offsets in the 64-byte entry)
  localparam int SQE_OPCODE_LSB = 0;
  localparam int SQE_FUSE_LSB = 8;
  localparam int SQE_FUSE_W = 2;
  localparam int SQE_PSDT_LSB = 14;
  localparam int SQE_PSDT_W = 2;
  localparam int SQE_CID_LSB = 16;
  localparam int SQE_CID_W = 16;
  localparam int SQE_NSID_LSB = 32;
  localparam int SQE_PRP1_LSB = 192;
  localparam int SQE_PRP2_LSB = 256;
  localparam int SQE_CDW10_LSB = 320;
  localparam int SQE_CDW12_LSB = 384;
  localparam int SQE_NLB_W = 16;

  // Entry after the checks, queued for dispatch
  typedef struct packed {
    logic [SQE_W-1:0]   sqe;
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [EPOCH_W-1:0] epoch;
    logic [LEN_W-1:0]   length;
    logic [MPS_W-1:0]   mps;
    logic [7:0]         code;
    logic               discard;
    logic               admin;
    logic               has_data;
    logic               h2d;
    logic               list;
  } parse_disp_t;

  // Command ready for release on the command stream or the mailbox
  typedef struct packed {
    logic [SQE_W-1:0]   sqe;
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [EPOCH_W-1:0] epoch;
    logic [LEN_W-1:0]   length;
    logic [7:0]         check;
    logic               admin;
    logic               h2d;
  } parse_rel_t;

endpackage
