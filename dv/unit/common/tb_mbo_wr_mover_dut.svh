// Write mover under test

  // The including module must declare NUM_FUNCS, CONTEXTS and the wires of
  // tb_mbo_wr_cpl_wires.svh ahead of this file, and drive the taken pulse of the error port.
  logic                         d2h_tvalid;
  logic                         d2h_tready;
  logic           [HDATA_W-1:0] d2h_tdata;
  logic                         d2h_tlast;
  logic           [  TAG_W-1:0] d2h_tid;
  logic                         wr_walk_req_valid;
  logic                         walk_wr_req_ready;
  mbo_chunk_req_t               wr_walk_req;
  logic                         walk_wr_rsp_valid;
  mbo_chunk_rsp_t               walk_wr_rsp;
  logic                         wr_hport_aw_valid;
  logic                         hport_wr_aw_ready;
  mbo_ax_t                      wr_hport_aw;
  logic                         wr_hport_w_valid;
  logic                         hport_wr_w_ready;
  mbo_w_t                       wr_hport_w;
  logic                         hport_wr_b_valid;
  mbo_b_t                       hport_wr_b;
  logic                         wr_err_valid;
  logic                         err_wr_ready;
  mbo_err_rec_t                 wr_err_record;
  logic                         err_wr_taken_valid;
  mbo_err_rec_t                 err_wr_taken;

  mbo_wr_mover #(
      .NUM_FUNCS(NUM_FUNCS),
      .CONTEXTS (CONTEXTS)
  ) u_wr_mover (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .d2h_tvalid             (d2h_tvalid),
      .d2h_tready             (d2h_tready),
      .d2h_tdata              (d2h_tdata),
      .d2h_tlast              (d2h_tlast),
      .d2h_tid                (d2h_tid),
      .wr_walk_req_valid      (wr_walk_req_valid),
      .walk_wr_req_ready      (walk_wr_req_ready),
      .wr_walk_req            (wr_walk_req),
      .walk_wr_rsp_valid      (walk_wr_rsp_valid),
      .walk_wr_rsp            (walk_wr_rsp),
      .wr_hport_aw_valid      (wr_hport_aw_valid),
      .hport_wr_aw_ready      (hport_wr_aw_ready),
      .wr_hport_aw            (wr_hport_aw),
      .wr_hport_w_valid       (wr_hport_w_valid),
      .hport_wr_w_ready       (hport_wr_w_ready),
      .wr_hport_w             (wr_hport_w),
      .hport_wr_b_valid       (hport_wr_b_valid),
      .hport_wr_b             (hport_wr_b),
      .cpl_wr_drain_valid     (cpl_wr_drain_valid),
      .wr_cpl_drain_ready     (wr_cpl_drain_ready),
      .cpl_wr_drain           (cpl_wr_drain),
      .wr_cpl_drain_done_valid(wr_cpl_drain_done_valid),
      .wr_cpl_drain_done      (wr_cpl_drain_done),
      .wr_cpl_derr_valid      (wr_cpl_derr_valid),
      .cpl_wr_derr_ready      (cpl_wr_derr_ready),
      .wr_cpl_derr            (wr_cpl_derr),
      .wr_err_valid           (wr_err_valid),
      .err_wr_ready           (err_wr_ready),
      .wr_err_record          (wr_err_record),
      .err_wr_taken_valid     (err_wr_taken_valid),
      .err_wr_taken           (err_wr_taken)
  );
