// Controller internal types

package mbo_ctrl_pkg;

  import mbo_pkg::*;

  localparam int SETTLE_W = 3;

  // Shutdown status values
  localparam logic [1:0] SHST_NORMAL = 2'd0;
  localparam logic [1:0] SHST_BUSY = 2'd1;
  localparam logic [1:0] SHST_DONE = 2'd2;

  // Shutdown progress
  typedef enum logic [1:0] {
    SD_NONE,
    SD_WAIT_ACK,
    SD_WAIT_IDLE
  } mbo_ctrl_shutdown_e;

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_DECIDE,
    ENG_LOCK,
    ENG_CREATE_CQ,
    ENG_CREATE_SQ,
    ENG_SEARCH,
    ENG_SCAN,
    ENG_DELETE,
    ENG_FINISH,
    ENG_REPORT
  } mbo_ctrl_engine_e;

  typedef enum logic [2:0] {
    FWC_IDLE,
    FWC_DECODE,
    FWC_LOCK,
    FWC_WAIT,
    FWC_RESPOND
  } mbo_ctrl_fwc_e;

  typedef enum logic [1:0] {
    PORT_FREE,
    PORT_ENGINE,
    PORT_FWC
  } mbo_ctrl_port_e;

  // Per-function controller state
  typedef struct packed {
    logic                en;
    logic                ready;
    logic                disabling;
    logic                quiesce;
    logic                resetting;
    logic                flr_pending;
    logic [EPOCH_W-1:0]  epoch;
    logic                rdy;
    logic                cfs;
    logic [1:0]          shst;
    mbo_ctrl_shutdown_e  shutdown;
    logic [SETTLE_W-1:0] settle;
  } mbo_ctrl_fn_t;

endpackage
