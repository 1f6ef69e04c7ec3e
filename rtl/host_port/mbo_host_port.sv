// Host port arbiter

module mbo_host_port
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Read clients
  input  logic                   fetch_hport_ar_valid,
  output logic                   hport_fetch_ar_ready,
  input  mbo_ax_t                fetch_hport_ar,
  output logic                   hport_fetch_r_valid,
  output mbo_r_t                 hport_fetch_r,
  input  logic                   walk_hport_ar_valid,
  output logic                   hport_walk_ar_ready,
  input  mbo_ax_t                walk_hport_ar,
  output logic                   hport_walk_r_valid,
  output mbo_r_t                 hport_walk_r,
  input  logic                   rd_hport_ar_valid,
  output logic                   hport_rd_ar_ready,
  input  mbo_ax_t                rd_hport_ar,
  output logic                   hport_rd_r_valid,
  output mbo_r_t                 hport_rd_r,

  // Write clients
  input  logic                   wr_hport_aw_valid,
  output logic                   hport_wr_aw_ready,
  input  mbo_ax_t                wr_hport_aw,
  input  logic                   wr_hport_w_valid,
  output logic                   hport_wr_w_ready,
  input  mbo_w_t                 wr_hport_w,
  output logic                   hport_wr_b_valid,
  output mbo_b_t                 hport_wr_b,
  input  logic                   cpl_hport_aw_valid,
  output logic                   hport_cpl_aw_ready,
  input  mbo_ax_t                cpl_hport_aw,
  input  logic                   cpl_hport_w_valid,
  output logic                   hport_cpl_w_ready,
  input  mbo_w_t                 cpl_hport_w,
  output logic                   hport_cpl_b_valid,
  output mbo_b_t                 hport_cpl_b,
  input  logic                   intr_hport_aw_valid,
  output logic                   hport_intr_aw_ready,
  input  mbo_ax_t                intr_hport_aw,
  input  logic                   intr_hport_w_valid,
  output logic                   hport_intr_w_ready,
  input  mbo_w_t                 intr_hport_w,
  output logic                   hport_intr_b_valid,
  output mbo_b_t                 hport_intr_b,

  // Host AXI4 manager
  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [HID_W-1:0]       m_axi_awid,
  output logic [HADDR_W-1:0]     m_axi_awaddr,
  output logic [HLEN_W-1:0]      m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic [FN_W-1:0]        m_axi_awuser,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  output logic [HDATA_W-1:0]     m_axi_wdata,
  output logic [HSTRB_W-1:0]     m_axi_wstrb,
  output logic                   m_axi_wlast,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  input  logic [HID_W-1:0]       m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [HID_W-1:0]       m_axi_arid,
  output logic [HADDR_W-1:0]     m_axi_araddr,
  output logic [HLEN_W-1:0]      m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  output logic [FN_W-1:0]        m_axi_aruser,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [HID_W-1:0]       m_axi_rid,
  input  logic [HDATA_W-1:0]     m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,

  // Bus master gating and drain
  input  logic [MAX_FUNCS-1:0]   cfg_bus_master_en,
  output logic [MAX_FUNCS-1:0]   hport_ctrl_fn_idle,

  // Error records
  output logic                   hport_err_valid,
  input  logic                   err_hport_ready,
  output mbo_err_rec_t           hport_err_record
);

endmodule
