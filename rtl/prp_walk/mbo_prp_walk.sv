// PRP walker

module mbo_prp_walk
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Registration and release
  input  logic                   parse_walk_reg_valid,
  output logic                   walk_parse_reg_ready,
  input  mbo_prp_reg_t           parse_walk_reg,
  output logic                   walk_parse_release_valid,
  output logic [LIST_SLOT_W-1:0] walk_parse_release_slot,
  output logic                   walk_parse_slot_free_valid,
  output logic [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,

  // Chunk service for the read mover
  input  logic                   rd_walk_req_valid,
  output logic                   walk_rd_req_ready,
  input  mbo_chunk_req_t         rd_walk_req,
  output logic                   walk_rd_rsp_valid,
  output mbo_chunk_rsp_t         walk_rd_rsp,

  // Chunk service for the write mover
  input  logic                   wr_walk_req_valid,
  output logic                   walk_wr_req_ready,
  input  mbo_chunk_req_t         wr_walk_req,
  output logic                   walk_wr_rsp_valid,
  output mbo_chunk_rsp_t         walk_wr_rsp,

  // Completion engine
  input  logic                   cpl_walk_close_valid,
  output logic                   walk_cpl_close_ready,
  input  mbo_tag_t               cpl_walk_close,
  output logic                   walk_cpl_derr_valid,
  input  logic                   cpl_walk_derr_ready,
  output mbo_data_err_t          walk_cpl_derr,

  // Host port list reads
  output logic                   walk_hport_ar_valid,
  input  logic                   hport_walk_ar_ready,
  output mbo_ax_t                walk_hport_ar,
  input  logic                   hport_walk_r_valid,
  input  mbo_r_t                 hport_walk_r,

  // Error records
  output logic                   walk_err_valid,
  input  logic                   err_walk_ready,
  output mbo_err_rec_t           walk_err_record
);

endmodule
