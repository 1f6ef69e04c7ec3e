// Host port arbiter

module mbo_host_port
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic    fetch_hport_ar_valid,
    output logic    hport_fetch_ar_ready,
    input  mbo_ax_t fetch_hport_ar,
    output logic    hport_fetch_r_valid,
    output mbo_r_t  hport_fetch_r,
    input  logic    walk_hport_ar_valid,
    output logic    hport_walk_ar_ready,
    input  mbo_ax_t walk_hport_ar,
    output logic    hport_walk_r_valid,
    output mbo_r_t  hport_walk_r,
    input  logic    rd_hport_ar_valid,
    output logic    hport_rd_ar_ready,
    input  mbo_ax_t rd_hport_ar,
    output logic    hport_rd_r_valid,
    output mbo_r_t  hport_rd_r,
    input  logic    [ID_RD_NUM-1:0] rd_hport_id_stopped,

    // Write clients
    input  logic    wr_hport_aw_valid,
    output logic    hport_wr_aw_ready,
    input  mbo_ax_t wr_hport_aw,
    input  logic    wr_hport_w_valid,
    output logic    hport_wr_w_ready,
    input  mbo_w_t  wr_hport_w,
    output logic    hport_wr_b_valid,
    output mbo_b_t  hport_wr_b,
    input  logic    cpl_hport_aw_valid,
    output logic    hport_cpl_aw_ready,
    input  mbo_ax_t cpl_hport_aw,
    input  logic    cpl_hport_w_valid,
    output logic    hport_cpl_w_ready,
    input  mbo_w_t  cpl_hport_w,
    output logic    hport_cpl_b_valid,
    output mbo_b_t  hport_cpl_b,
    input  logic    intr_hport_aw_valid,
    output logic    hport_intr_aw_ready,
    input  mbo_ax_t intr_hport_aw,
    input  logic    intr_hport_w_valid,
    output logic    hport_intr_w_ready,
    input  mbo_w_t  intr_hport_w,
    output logic    hport_intr_b_valid,
    output mbo_b_t  hport_intr_b,

    // Host AXI4 manager
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [  HID_W-1:0] m_axi_awid,
    output logic [HADDR_W-1:0] m_axi_awaddr,
    output logic [ HLEN_W-1:0] m_axi_awlen,
    output logic [        2:0] m_axi_awsize,
    output logic [        1:0] m_axi_awburst,
    output logic [   FN_W-1:0] m_axi_awuser,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [HDATA_W-1:0] m_axi_wdata,
    output logic [HSTRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [  HID_W-1:0] m_axi_bid,
    input  logic [        1:0] m_axi_bresp,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    output logic [  HID_W-1:0] m_axi_arid,
    output logic [HADDR_W-1:0] m_axi_araddr,
    output logic [ HLEN_W-1:0] m_axi_arlen,
    output logic [        2:0] m_axi_arsize,
    output logic [        1:0] m_axi_arburst,
    output logic [   FN_W-1:0] m_axi_aruser,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready,
    input  logic [  HID_W-1:0] m_axi_rid,
    input  logic [HDATA_W-1:0] m_axi_rdata,
    input  logic [        1:0] m_axi_rresp,
    input  logic               m_axi_rlast,

    // Bus master gating and drain
    input  logic [MAX_FUNCS-1:0] cfg_bus_master_en,
    output logic [MAX_FUNCS-1:0] hport_ctrl_fn_idle,

    // Error records
    output logic         hport_err_valid,
    input  logic         err_hport_ready,
    output mbo_err_rec_t hport_err_record
);

  logic         [  MAX_FUNCS-1:0] bus_master_en_s1;
  logic                           rd_slice_valid;
  logic                           rd_slice_ready;
  mbo_ax_t                        rd_slice_ar;
  logic                           wr_slice_valid;
  logic                           wr_slice_ready;
  mbo_ax_t                        wr_slice_aw;
  logic         [    CLIENTS-1:0] rd_ar_valid;
  logic         [    CLIENTS-1:0] rd_ar_ready;
  mbo_ax_t      [    CLIENTS-1:0] rd_ar;
  logic         [    CLIENTS-1:0] rd_r_valid;
  mbo_r_t       [    CLIENTS-1:0] rd_r;
  logic         [    CLIENTS-1:0] wr_aw_valid;
  logic         [    CLIENTS-1:0] wr_aw_ready;
  mbo_ax_t      [    CLIENTS-1:0] wr_aw;
  logic         [    CLIENTS-1:0] wr_w_valid;
  logic         [    CLIENTS-1:0] wr_w_ready;
  mbo_w_t       [    CLIENTS-1:0] wr_w;
  logic         [    CLIENTS-1:0] wr_b_valid;
  mbo_b_t       [    CLIENTS-1:0] wr_b;
  logic         [  MAX_FUNCS-1:0] rd_fn_idle;
  logic         [  MAX_FUNCS-1:0] wr_fn_idle;
  logic         [ERR_SOURCES-1:0] err_valid;
  logic         [ERR_SOURCES-1:0] err_grant;
  mbo_err_rec_t [ERR_SOURCES-1:0] err_record;
  logic                           err_index;
  logic                           err_any;
  logic                           err_slice_ready;

  // Register the read mover addresses
  // The slice gives the read mover a registered ready, so its address, which decodes across
  // 48 IDs, never reaches the ready outputs in the cycle it arrives.
  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_rd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_hport_ar_valid),
      .in_ready (hport_rd_ar_ready),
      .in_data  (rd_hport_ar),
      .out_valid(rd_slice_valid),
      .out_ready(rd_slice_ready),
      .out_data (rd_slice_ar)
  );

  // Map read clients to their ID ranges
  assign rd_ar_valid          = {walk_hport_ar_valid, fetch_hport_ar_valid, rd_slice_valid};
  assign rd_ar                = {walk_hport_ar, fetch_hport_ar, rd_slice_ar};
  assign rd_slice_ready       = rd_ar_ready[CLIENT_LOW];
  assign hport_fetch_ar_ready = rd_ar_ready[CLIENT_MID];
  assign hport_walk_ar_ready  = rd_ar_ready[CLIENT_HIGH];
  assign hport_rd_r_valid     = rd_r_valid[CLIENT_LOW];
  assign hport_rd_r           = rd_r[CLIENT_LOW];
  assign hport_fetch_r_valid  = rd_r_valid[CLIENT_MID];
  assign hport_fetch_r        = rd_r[CLIENT_MID];
  assign hport_walk_r_valid   = rd_r_valid[CLIENT_HIGH];
  assign hport_walk_r         = rd_r[CLIENT_HIGH];

  // Register the bus master enables
  // They are level inputs from configuration space and fan out to every ID entry, so they are
  // taken a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_master_en_s1 <= '0;
    end else begin
      bus_master_en_s1 <= cfg_bus_master_en;
    end
  end

  mbo_host_port_rd #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .client_ar_valid   (rd_ar_valid),
      .client_ar_ready   (rd_ar_ready),
      .client_ar         (rd_ar),
      .client_r_valid    (rd_r_valid),
      .client_r          (rd_r),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_aruser      (m_axi_aruser),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .cfg_bus_master_en (bus_master_en_s1),
      .bus_master_en_next(cfg_bus_master_en),
      .id_stopped        (rd_hport_id_stopped),
      .rd_fn_idle        (rd_fn_idle),
      .rd_err_valid      (err_valid[ERR_SOURCE_RD]),
      .rd_err_ready      (err_grant[ERR_SOURCE_RD]),
      .rd_err_record     (err_record[ERR_SOURCE_RD])
  );

  // Register the write mover addresses
  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_wr_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_hport_aw_valid),
      .in_ready (hport_wr_aw_ready),
      .in_data  (wr_hport_aw),
      .out_valid(wr_slice_valid),
      .out_ready(wr_slice_ready),
      .out_data (wr_slice_aw)
  );

  // Map write clients to their ID ranges
  assign wr_aw_valid         = {intr_hport_aw_valid, cpl_hport_aw_valid, wr_slice_valid};
  assign wr_aw               = {intr_hport_aw, cpl_hport_aw, wr_slice_aw};
  assign wr_w_valid          = {intr_hport_w_valid, cpl_hport_w_valid, wr_hport_w_valid};
  assign wr_w                = {intr_hport_w, cpl_hport_w, wr_hport_w};
  assign wr_slice_ready      = wr_aw_ready[CLIENT_LOW];
  assign hport_cpl_aw_ready  = wr_aw_ready[CLIENT_MID];
  assign hport_intr_aw_ready = wr_aw_ready[CLIENT_HIGH];
  assign hport_wr_w_ready    = wr_w_ready[CLIENT_LOW];
  assign hport_cpl_w_ready   = wr_w_ready[CLIENT_MID];
  assign hport_intr_w_ready  = wr_w_ready[CLIENT_HIGH];
  assign hport_wr_b_valid    = wr_b_valid[CLIENT_LOW];
  assign hport_wr_b          = wr_b[CLIENT_LOW];
  assign hport_cpl_b_valid   = wr_b_valid[CLIENT_MID];
  assign hport_cpl_b         = wr_b[CLIENT_MID];
  assign hport_intr_b_valid  = wr_b_valid[CLIENT_HIGH];
  assign hport_intr_b        = wr_b[CLIENT_HIGH];

  mbo_host_port_wr #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .client_aw_valid   (wr_aw_valid),
      .client_aw_ready   (wr_aw_ready),
      .client_aw         (wr_aw),
      .client_w_valid    (wr_w_valid),
      .client_w_ready    (wr_w_ready),
      .client_w          (wr_w),
      .client_b_valid    (wr_b_valid),
      .client_b          (wr_b),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awuser      (m_axi_awuser),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .cfg_bus_master_en (bus_master_en_s1),
      .bus_master_en_next(cfg_bus_master_en),
      .wr_fn_idle        (wr_fn_idle),
      .wr_err_valid      (err_valid[ERR_SOURCE_WR]),
      .wr_err_ready      (err_grant[ERR_SOURCE_WR]),
      .wr_err_record     (err_record[ERR_SOURCE_WR])
  );

  assign hport_ctrl_fn_idle = rd_fn_idle & wr_fn_idle;

  // Merge the blocked-access records
  mbo_rr_arb #(
      .N(ERR_SOURCES)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (err_valid & {ERR_SOURCES{err_slice_ready}}),
      .advance    (1'b1),
      .grant      (err_grant),
      .grant_index(err_index),
      .grant_valid(err_any)
  );

  mbo_skid #(
      .WIDTH(ERR_REC_W)
  ) u_err_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_any),
      .in_ready (err_slice_ready),
      .in_data  (err_record[err_index]),
      .out_valid(hport_err_valid),
      .out_ready(err_hport_ready),
      .out_data (hport_err_record)
  );

endmodule
