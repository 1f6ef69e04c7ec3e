// Controller state

module mbo_ctrl
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Firmware control port
  input  logic                          fwc_req_valid,
  output logic                          fwc_req_ready,
  input  mbo_fwc_req_t                  fwc_req,
  output logic                          fwc_rsp_valid,
  input  logic                          fwc_rsp_ready,
  output mbo_fwc_rsp_t                  fwc_rsp,

  // Register block
  input  logic                          regs_ctrl_cc_evt_valid,
  output logic                          ctrl_regs_cc_evt_ready,
  input  mbo_cc_evt_t                   regs_ctrl_cc_evt,
  output mbo_csts_t     [MAX_FUNCS-1:0] ctrl_regs_csts,

  // Function state and configuration broadcast
  output mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
  output logic                          ctrl_all_cfg_wr_valid,
  output mbo_cfg_wr_t                   ctrl_all_cfg_wr,

  // Queue create and delete
  output logic                          ctrl_qctx_op_valid,
  input  logic                          qctx_ctrl_op_ready,
  output mbo_qop_t                      ctrl_qctx_op,
  input  logic                          qctx_ctrl_op_done_valid,
  input  logic          [3:0]           qctx_ctrl_op_status,

  // Idle and status inputs
  input  logic          [MAX_FUNCS-1:0] hport_ctrl_fn_idle,
  input  logic          [MAX_FUNCS-1:0] parse_ctrl_fn_idle,
  input  logic          [MAX_FUNCS-1:0] cpl_ctrl_fn_idle,
  input  logic          [MAX_FUNCS-1:0] intr_ctrl_fn_idle,
  input  logic          [15:0]          err_ctrl_overflow,
  input  logic          [TAG_W-1:0]     parse_all_io_free,
  input  logic          [MAX_FUNCS-1:0][6:0] parse_all_admin_free,

  // Error and event records
  output logic                          ctrl_err_valid,
  input  logic                          err_ctrl_ready,
  output mbo_err_rec_t                  ctrl_err_record
);

endmodule
