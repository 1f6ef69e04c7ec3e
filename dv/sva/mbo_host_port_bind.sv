// Host port checker binds

bind mbo_host_port mbo_host_port_sva u_mbo_host_port_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .client_ar_valid(rd_ar_valid),
    .client_ar      (rd_ar),
    .client_aw_valid(wr_aw_valid),
    .client_aw_ready(wr_aw_ready),
    .client_aw      (wr_aw),
    .client_w_valid (wr_w_valid),
    .client_w_ready (wr_w_ready),
    .client_w       (wr_w),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rlast    (m_axi_rlast)
);

bind mbo_host_port mbo_vr_sva #(
    .WIDTH(mbo_pkg::HID_W + mbo_pkg::HADDR_W + mbo_pkg::HLEN_W + mbo_pkg::FN_W)
) u_ar_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_arvalid),
    .ready(m_axi_arready),
    .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_aruser})
);

bind mbo_host_port mbo_vr_sva #(
    .WIDTH(mbo_pkg::HID_W + mbo_pkg::HADDR_W + mbo_pkg::HLEN_W + mbo_pkg::FN_W)
) u_aw_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_awvalid),
    .ready(m_axi_awready),
    .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awuser})
);

bind mbo_host_port mbo_vr_sva #(
    .WIDTH(mbo_pkg::HDATA_W + mbo_pkg::HSTRB_W + 1)
) u_w_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axi_wvalid),
    .ready(m_axi_wready),
    .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
);

bind mbo_host_port mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_err_rec_t))
) u_err_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(hport_err_valid),
    .ready(err_hport_ready),
    .data (hport_err_record)
);

bind mbo_host_port_grant mbo_host_port_grant_sva u_mbo_host_port_grant_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .client_valid(client_valid),
    .client_ax   (client_ax),
    .client_ready(client_ready),
    .grant       (grant),
    .take        (take),
    .grant_index (grant_index)
);

bind mbo_host_port_addr mbo_host_port_addr_sva #(
    .NUM_FUNCS (NUM_FUNCS),
    .STOPS     (STOPS),
    .HELD_DEPTH(HELD_DEPTH)
) u_mbo_host_port_addr_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .client_valid     (client_valid),
    .client_ready     (client_ready),
    .client_ax        (client_ax),
    .cfg_bus_master_en(cfg_bus_master_en),
    .id_stopped       (id_stopped),
    .take             (take),
    .block            (block),
    .grant_index      (grant_index),
    .queue_block      (queue_block),
    .queue_id         (queue_id),
    .queue_len        (queue_len),
    .queue_fn         (queue_fn),
    .queue_stopped    (queue_stopped),
    .commit           (COMMITS && commit),
    .held_commit      (held_commit),
    .settle_valid     (settle_valid),
    .settle_cancel    (settle_cancel),
    .m_axi_axvalid    (m_axi_axvalid),
    .m_axi_axready    (m_axi_axready),
    .m_axi_axid       (m_axi_axid),
    .m_axi_axaddr     (m_axi_axaddr),
    .m_axi_axlen      (m_axi_axlen),
    .m_axi_axuser     (m_axi_axuser)
);

bind mbo_host_port_wr mbo_host_port_wr_sva #(
    .NUM_FUNCS(NUM_FUNCS)
) u_mbo_host_port_wr_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .fate_in_valid    (fate_in_valid),
    .fate_in_ready    (unused_fate_ready),
    .settle_valid     (aw_settle_valid),
    .settle_cancel    (aw_settle_cancel),
    .cfg_bus_master_en(cfg_bus_master_en),
    .client_aw_valid  (client_aw_valid),
    .client_aw_ready  (client_aw_ready),
    .client_aw        (client_aw),
    .client_w_valid   (client_w_valid),
    .client_w_ready   (client_w_ready),
    .client_w         (client_w),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awuser     (m_axi_awuser),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast)
);
