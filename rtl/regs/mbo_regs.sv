// Register and doorbell block

module mbo_regs
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // BAR0 AXI4-Lite subordinate
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  input  logic [BAR_ADDR_W-1:0] s_axil_awaddr,
  input  logic [FN_W-1:0]       s_axil_awuser,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  input  logic [BAR_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]            s_axil_wstrb,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  output logic [1:0]            s_axil_bresp,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  input  logic [BAR_ADDR_W-1:0] s_axil_araddr,
  input  logic [FN_W-1:0]       s_axil_aruser,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,
  output logic [BAR_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]            s_axil_rresp,

  // Controller
  output logic                          regs_ctrl_cc_evt_valid,
  input  logic                          ctrl_regs_cc_evt_ready,
  output mbo_cc_evt_t                   regs_ctrl_cc_evt,
  input  mbo_csts_t     [MAX_FUNCS-1:0] ctrl_regs_csts,
  output mbo_cc_t       [MAX_FUNCS-1:0] regs_all_cc,

  // Queue context store
  output logic                  regs_qctx_commit_valid,
  input  logic                  qctx_regs_commit_ready,
  output mbo_db_commit_t        regs_qctx_commit,
  input  logic                  qctx_regs_qinfo_valid,
  input  mbo_qinfo_t            qctx_regs_qinfo,

  // Interrupt register window (INTMS, INTMC, MSI-X table, PBA)
  output logic                  regs_intr_bar_valid,
  input  logic                  intr_regs_bar_ready,
  output mbo_bar_req_t          regs_intr_bar,
  input  logic                  intr_regs_bar_rsp_valid,
  input  logic [BAR_DATA_W-1:0] intr_regs_bar_rdata,

  // Error records
  output logic                  regs_err_valid,
  input  logic                  err_regs_ready,
  output mbo_err_rec_t          regs_err_record
);

endmodule
