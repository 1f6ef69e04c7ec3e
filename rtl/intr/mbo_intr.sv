// Interrupt coalescer and MSI-X

module mbo_intr
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_VECTORS = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Register window
  input  logic                          regs_intr_bar_valid,
  output logic                          intr_regs_bar_ready,
  input  mbo_bar_req_t                  regs_intr_bar,
  output logic                          intr_regs_bar_rsp_valid,
  output logic          [BAR_DATA_W-1:0] intr_regs_bar_rdata,

  // Acknowledged CQEs
  input  logic                          cpl_intr_cqe_valid,
  output logic                          intr_cpl_cqe_ready,
  input  mbo_cqe_done_t                 cpl_intr_cqe,

  // Host port message writes
  output logic                          intr_hport_aw_valid,
  input  logic                          hport_intr_aw_ready,
  output mbo_ax_t                       intr_hport_aw,
  output logic                          intr_hport_w_valid,
  input  logic                          hport_intr_w_ready,
  output mbo_w_t                        intr_hport_w,
  input  logic                          hport_intr_b_valid,
  input  mbo_b_t                        hport_intr_b,

  // PCIe function config
  input  logic          [MAX_FUNCS-1:0] cfg_msix_en,
  input  logic          [MAX_FUNCS-1:0] cfg_msix_fn_mask,

  // Controller
  input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
  input  logic                          ctrl_all_cfg_wr_valid,
  input  mbo_cfg_wr_t                   ctrl_all_cfg_wr,
  output logic          [MAX_FUNCS-1:0] intr_ctrl_fn_idle,

  // Error records
  output logic                          intr_err_valid,
  input  logic                          err_intr_ready,
  output mbo_err_rec_t                  intr_err_record
);

endmodule
