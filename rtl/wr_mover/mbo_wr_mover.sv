// Host write mover

module mbo_wr_mover
  import mbo_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,

  // D2H stream
  input  logic               d2h_tvalid,
  output logic               d2h_tready,
  input  logic [HDATA_W-1:0] d2h_tdata,
  input  logic               d2h_tlast,
  input  logic [TAG_W-1:0]   d2h_tid,

  // Chunk service
  output logic               wr_walk_req_valid,
  input  logic               walk_wr_req_ready,
  output mbo_chunk_req_t     wr_walk_req,
  input  logic               walk_wr_rsp_valid,
  input  mbo_chunk_rsp_t     walk_wr_rsp,

  // Host port writes
  output logic               wr_hport_aw_valid,
  input  logic               hport_wr_aw_ready,
  output mbo_ax_t            wr_hport_aw,
  output logic               wr_hport_w_valid,
  input  logic               hport_wr_w_ready,
  output mbo_w_t             wr_hport_w,
  input  logic               hport_wr_b_valid,
  input  mbo_b_t             hport_wr_b,

  // Completion engine
  input  logic               cpl_wr_drain_valid,
  output logic               wr_cpl_drain_ready,
  input  mbo_tag_t           cpl_wr_drain,
  output logic               wr_cpl_drain_done_valid,
  output mbo_tag_t           wr_cpl_drain_done,
  output logic               wr_cpl_derr_valid,
  input  logic               cpl_wr_derr_ready,
  output mbo_data_err_t      wr_cpl_derr,

  // Error records
  output logic               wr_err_valid,
  input  logic               err_wr_ready,
  output mbo_err_rec_t       wr_err_record
);

endmodule
