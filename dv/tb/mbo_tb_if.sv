// Testbench signal bundle

interface mbo_tb_if
  import mbo_pkg::*;
(
  input logic clk
);

  logic rst_n;

  // Host AXI4 manager
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [HID_W-1:0]      m_axi_awid;
  logic [HADDR_W-1:0]    m_axi_awaddr;
  logic [HLEN_W-1:0]     m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic [FN_W-1:0]       m_axi_awuser;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [HDATA_W-1:0]    m_axi_wdata;
  logic [HSTRB_W-1:0]    m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [HID_W-1:0]      m_axi_bid;
  logic [1:0]            m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [HID_W-1:0]      m_axi_arid;
  logic [HADDR_W-1:0]    m_axi_araddr;
  logic [HLEN_W-1:0]     m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic [FN_W-1:0]       m_axi_aruser;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [HID_W-1:0]      m_axi_rid;
  logic [HDATA_W-1:0]    m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;

  // BAR0 AXI4-Lite subordinate
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [BAR_ADDR_W-1:0] s_axil_awaddr;
  logic [FN_W-1:0]       s_axil_awuser;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [BAR_DATA_W-1:0] s_axil_wdata;
  logic [3:0]            s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [1:0]            s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [BAR_ADDR_W-1:0] s_axil_araddr;
  logic [FN_W-1:0]       s_axil_aruser;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [BAR_DATA_W-1:0] s_axil_rdata;
  logic [1:0]            s_axil_rresp;

  // Command stream
  logic                  cmd_valid;
  logic                  cmd_ready;
  mbo_cmd_t              cmd;

  // H2D data stream
  logic                  h2d_tvalid;
  logic                  h2d_tready;
  logic [HDATA_W-1:0]    h2d_tdata;
  logic [HSTRB_W-1:0]    h2d_tkeep;
  logic                  h2d_tlast;
  logic [TAG_W-1:0]      h2d_tid;
  logic                  h2d_tuser;

  // D2H data stream
  logic                  d2h_tvalid;
  logic                  d2h_tready;
  logic [HDATA_W-1:0]    d2h_tdata;
  logic                  d2h_tlast;
  logic [TAG_W-1:0]      d2h_tid;

  // Admin mailbox
  logic                  mbx_valid;
  logic                  mbx_ready;
  mbo_mbx_t              mbx;

  // Completion port
  logic                  cpl_req_valid;
  logic                  cpl_req_ready;
  mbo_cpl_req_t          cpl_req;

  // Firmware control port
  logic                  fwc_req_valid;
  logic                  fwc_req_ready;
  mbo_fwc_req_t          fwc_req;
  logic                  fwc_rsp_valid;
  logic                  fwc_rsp_ready;
  mbo_fwc_rsp_t          fwc_rsp;

  // Error and event stream
  logic                  err_valid;
  logic                  err_ready;
  mbo_err_rec_t          err_record;

  // PCIe function config
  logic [MAX_FUNCS-1:0]  cfg_bus_master_en;
  logic [MAX_FUNCS-1:0]  cfg_msix_en;
  logic [MAX_FUNCS-1:0]  cfg_msix_fn_mask;
  logic [MAX_FUNCS-1:0]  cfg_flr_req;
  logic [MAX_FUNCS-1:0]  cfg_flr_done;

  // Parser intake, probed inside the DUT
  logic                  parse_take;
  logic                  parse_take_admin;

  // Measurement window of the load probe
  logic                  probe_window = 1'b0;

endinterface
