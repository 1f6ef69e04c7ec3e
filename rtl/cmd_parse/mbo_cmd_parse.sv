// Command parser and dispatcher

module mbo_cmd_parse
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                               clk,
  input  logic                               rst_n,

  // Fetched entries
  input  logic                               fetch_parse_sqe_valid,
  output logic                               parse_fetch_sqe_ready,
  input  mbo_sqe_t                           fetch_parse_sqe,

  // Queue, function and register state
  input  logic          [NUM_QUEUES-1:0]     qctx_parse_sq_valid,
  input  logic          [NUM_QUEUES-1:0]     qctx_parse_sq_deleting,
  input  mbo_fn_state_t [MAX_FUNCS-1:0]      ctrl_all_fn_state,
  input  logic                               ctrl_all_cfg_wr_valid,
  input  mbo_cfg_wr_t                        ctrl_all_cfg_wr,
  input  mbo_cc_t       [MAX_FUNCS-1:0]      regs_all_cc,

  // Tag pool state
  output logic                               parse_arb_entry_done_valid,
  output mbo_entry_done_t                    parse_arb_entry_done,
  output logic          [TAG_W-1:0]          parse_all_io_free,
  output logic          [MAX_FUNCS-1:0][6:0] parse_all_admin_free,
  output logic          [MAX_FUNCS-1:0]      parse_ctrl_fn_idle,

  // Command stream
  output logic                               cmd_valid,
  input  logic                               cmd_ready,
  output mbo_cmd_t                           cmd,

  // Admin mailbox
  output logic                               mbx_valid,
  input  logic                               mbx_ready,
  output mbo_mbx_t                           mbx,

  // PRP walker
  output logic                               parse_walk_reg_valid,
  input  logic                               walk_parse_reg_ready,
  output mbo_prp_reg_t                       parse_walk_reg,
  input  logic                               walk_parse_release_valid,
  input  logic          [LIST_SLOT_W-1:0]    walk_parse_release_slot,
  input  logic                               walk_parse_slot_free_valid,
  input  logic          [LIST_SLOT_W-1:0]    walk_parse_slot_free_slot,

  // Read mover
  output logic                               parse_rd_release_valid,
  input  logic                               rd_parse_release_ready,
  output mbo_h2d_release_t                   parse_rd_release,

  // Completion engine
  input  logic                               cpl_parse_claim_valid,
  output logic                               parse_cpl_claim_ready,
  input  logic          [TAG_W-1:0]          cpl_parse_claim_tag,
  output logic                               parse_cpl_claim_rsp_valid,
  output mbo_cpl_claim_rsp_t                 parse_cpl_claim_rsp,
  input  logic                               cpl_parse_free_valid,
  output logic                               parse_cpl_free_ready,
  input  logic          [TAG_W-1:0]          cpl_parse_free_tag,

  // Error records
  output logic                               parse_err_valid,
  input  logic                               err_parse_ready,
  output mbo_err_rec_t                       parse_err_record
);

endmodule
