// Host read mover

module mbo_rd_mover
  import mbo_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,

  // Released H2D commands
  input  logic               parse_rd_release_valid,
  output logic               rd_parse_release_ready,
  input  mbo_h2d_release_t   parse_rd_release,

  // Chunk service
  output logic               rd_walk_req_valid,
  input  logic               walk_rd_req_ready,
  output mbo_chunk_req_t     rd_walk_req,
  input  logic               walk_rd_rsp_valid,
  input  mbo_chunk_rsp_t     walk_rd_rsp,

  // Host port reads
  output logic               rd_hport_ar_valid,
  input  logic               hport_rd_ar_ready,
  output mbo_ax_t            rd_hport_ar,
  input  logic               hport_rd_r_valid,
  input  mbo_r_t             hport_rd_r,

  // H2D stream
  output logic               h2d_tvalid,
  input  logic               h2d_tready,
  output logic [HDATA_W-1:0] h2d_tdata,
  output logic [HSTRB_W-1:0] h2d_tkeep,
  output logic               h2d_tlast,
  output logic [TAG_W-1:0]   h2d_tid,
  output logic               h2d_tuser,

  // Completion engine
  input  logic               cpl_rd_close_valid,
  output logic               rd_cpl_close_ready,
  input  mbo_tag_t           cpl_rd_close,
  output logic               rd_cpl_close_done_valid,
  output mbo_tag_t           rd_cpl_close_done,
  output logic               rd_cpl_derr_valid,
  input  logic               cpl_rd_derr_ready,
  output mbo_data_err_t      rd_cpl_derr,

  // Error records
  output logic               rd_err_valid,
  input  logic               err_rd_ready,
  output mbo_err_rec_t       rd_err_record
);

endmodule
