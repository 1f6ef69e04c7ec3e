// Maribo-NVMe front end

module mbo_nvme
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Host AXI4 manager
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [HID_W-1:0]      m_axi_awid,
  output logic [HADDR_W-1:0]    m_axi_awaddr,
  output logic [HLEN_W-1:0]     m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic [FN_W-1:0]       m_axi_awuser,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [HDATA_W-1:0]    m_axi_wdata,
  output logic [HSTRB_W-1:0]    m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [HID_W-1:0]      m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [HID_W-1:0]      m_axi_arid,
  output logic [HADDR_W-1:0]    m_axi_araddr,
  output logic [HLEN_W-1:0]     m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic [FN_W-1:0]       m_axi_aruser,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [HID_W-1:0]      m_axi_rid,
  input  logic [HDATA_W-1:0]    m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,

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

  // Command stream
  output logic                  cmd_valid,
  input  logic                  cmd_ready,
  output mbo_cmd_t              cmd,

  // H2D data stream
  output logic                  h2d_tvalid,
  input  logic                  h2d_tready,
  output logic [HDATA_W-1:0]    h2d_tdata,
  output logic [HSTRB_W-1:0]    h2d_tkeep,
  output logic                  h2d_tlast,
  output logic [TAG_W-1:0]      h2d_tid,
  output logic                  h2d_tuser,

  // D2H data stream
  input  logic                  d2h_tvalid,
  output logic                  d2h_tready,
  input  logic [HDATA_W-1:0]    d2h_tdata,
  input  logic                  d2h_tlast,
  input  logic [TAG_W-1:0]      d2h_tid,

  // Admin mailbox
  output logic                  mbx_valid,
  input  logic                  mbx_ready,
  output mbo_mbx_t              mbx,

  // Completion port
  input  logic                  cpl_req_valid,
  output logic                  cpl_req_ready,
  input  mbo_cpl_req_t          cpl_req,

  // Firmware control port
  input  logic                  fwc_req_valid,
  output logic                  fwc_req_ready,
  input  mbo_fwc_req_t          fwc_req,
  output logic                  fwc_rsp_valid,
  input  logic                  fwc_rsp_ready,
  output mbo_fwc_rsp_t          fwc_rsp,

  // Error and event stream
  output logic                  err_valid,
  input  logic                  err_ready,
  output mbo_err_rec_t          err_record,

  // PCIe function config
  input  logic [MAX_FUNCS-1:0]  cfg_bus_master_en,
  input  logic [MAX_FUNCS-1:0]  cfg_msix_en,
  input  logic [MAX_FUNCS-1:0]  cfg_msix_fn_mask,
  input  logic [MAX_FUNCS-1:0]  cfg_flr_req,
  output logic [MAX_FUNCS-1:0]  cfg_flr_done
);

  // Error record sources
  localparam int ERR_SRC_REGS = 0;
  localparam int ERR_SRC_QCTX = 1;
  localparam int ERR_SRC_FETCH = 2;
  localparam int ERR_SRC_PARSE = 3;
  localparam int ERR_SRC_WALK = 4;
  localparam int ERR_SRC_RD = 5;
  localparam int ERR_SRC_WR = 6;
  localparam int ERR_SRC_CPL = 7;
  localparam int ERR_SRC_INTR = 8;
  localparam int ERR_SRC_HPORT = 9;
  localparam int ERR_SRC_CTRL = 10;
  localparam int ERR_SOURCES = 11;
  localparam int ERR_FIFO_DEPTH = 32;

  logic rst_n_sync;

  logic regs_ctrl_cc_evt_valid;
  mbo_cc_evt_t regs_ctrl_cc_evt;
  mbo_cc_t [MAX_FUNCS-1:0] regs_all_cc;
  logic regs_qctx_commit_valid;
  mbo_db_commit_t regs_qctx_commit;
  logic regs_intr_bar_valid;
  mbo_bar_req_t regs_intr_bar;
  logic regs_err_valid;
  mbo_err_rec_t regs_err_record;
  logic qctx_ctrl_op_ready;
  logic qctx_ctrl_op_done_valid;
  logic [3:0] qctx_ctrl_op_status;
  logic qctx_regs_commit_ready;
  logic qctx_regs_qinfo_valid;
  mbo_qinfo_t qctx_regs_qinfo;
  logic qctx_arb_claim_ready;
  logic qctx_arb_claim_done_valid;
  mbo_claim_done_t qctx_arb_claim_done;
  logic [NUM_QUEUES-1:0] qctx_arb_sq_ready;
  logic [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio;
  logic qctx_fetch_claim_valid;
  mbo_claim_t qctx_fetch_claim;
  logic qctx_fetch_retire_ready;
  logic [NUM_QUEUES-1:0] qctx_parse_sq_valid;
  logic [NUM_QUEUES-1:0] qctx_parse_sq_deleting;
  logic [NUM_QUEUES-1:0][GQ_W-1:0] qctx_parse_sq_cq;
  logic [NUM_QUEUES-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen;
  logic parse_qctx_checked_valid;
  logic [GQ_W-1:0] parse_qctx_checked_gq;
  logic qctx_cpl_head_ready;
  logic qctx_cpl_head_rsp_valid;
  mbo_head_rsp_t qctx_cpl_head_rsp;
  logic qctx_cpl_post_ready;
  logic qctx_cpl_post_rsp_valid;
  mbo_post_rsp_t qctx_cpl_post_rsp;
  logic qctx_cpl_cq_head_valid;
  logic [GQ_W-1:0] qctx_cpl_cq_head_gq;
  logic qctx_cpl_cq_deleted_valid;
  logic [GQ_W-1:0] qctx_cpl_cq_deleted_gq;
  logic qctx_err_valid;
  mbo_err_rec_t qctx_err_record;
  logic arb_qctx_claim_valid;
  mbo_claim_req_t arb_qctx_claim;
  logic [1:0] fetch_arb_slot_free;
  logic fetch_arb_admin_held;
  logic fetch_qctx_retire_valid;
  mbo_retire_t fetch_qctx_retire;
  logic fetch_hport_ar_valid;
  mbo_ax_t fetch_hport_ar;
  logic fetch_parse_sqe_valid;
  mbo_sqe_t fetch_parse_sqe;
  logic fetch_err_valid;
  mbo_err_rec_t fetch_err_record;
  logic parse_fetch_sqe_ready;
  logic parse_fetch_io_ready;
  logic parse_fetch_admin_ready;
  logic parse_arb_entry_done_valid;
  mbo_entry_done_t parse_arb_entry_done;
  logic parse_arb_free_stale;
  logic [TAG_W-1:0] parse_all_io_free;
  logic [MAX_FUNCS-1:0][6:0] parse_all_admin_free;
  logic [MAX_FUNCS-1:0] parse_ctrl_fn_idle;
  logic parse_walk_reg_valid;
  mbo_prp_reg_t parse_walk_reg;
  logic parse_rd_release_valid;
  mbo_h2d_release_t parse_rd_release;
  logic parse_cpl_claim_ready;
  logic parse_cpl_claim_rsp_valid;
  mbo_cpl_claim_rsp_t parse_cpl_claim_rsp;
  logic parse_cpl_free_ready;
  logic parse_err_valid;
  mbo_err_rec_t parse_err_record;
  logic walk_parse_reg_ready;
  logic walk_parse_release_valid;
  logic [LIST_SLOT_W-1:0] walk_parse_release_slot;
  logic walk_parse_release_error;
  logic [7:0] walk_parse_release_code;
  logic [MAX_FUNCS-1:0] walk_ctrl_fn_idle;
  logic walk_parse_slot_free_valid;
  logic [LIST_SLOT_W-1:0] walk_parse_slot_free_slot;
  logic parse_walk_cmd_hand_valid;
  logic [TAG_W-1:0] parse_walk_cmd_hand_tag;
  logic parse_walk_mbx_hand_valid;
  logic [TAG_W-1:0] parse_walk_mbx_hand_tag;
  logic walk_rd_req_ready;
  logic walk_rd_rsp_valid;
  mbo_chunk_rsp_t walk_rd_rsp;
  logic walk_wr_req_ready;
  logic walk_wr_rsp_valid;
  mbo_chunk_rsp_t walk_wr_rsp;
  logic walk_cpl_close_ready;
  logic walk_cpl_derr_valid;
  mbo_data_err_t walk_cpl_derr;
  logic walk_hport_ar_valid;
  mbo_ax_t walk_hport_ar;
  logic walk_err_valid;
  mbo_err_rec_t walk_err_record;
  logic rd_parse_release_ready;
  logic rd_walk_req_valid;
  mbo_chunk_req_t rd_walk_req;
  logic rd_hport_ar_valid;
  mbo_ax_t rd_hport_ar;
  logic [ID_RD_NUM-1:0] rd_hport_id_stopped;
  logic rd_cpl_close_ready;
  logic rd_cpl_close_done_valid;
  mbo_tag_t rd_cpl_close_done;
  logic rd_cpl_derr_valid;
  mbo_data_err_t rd_cpl_derr;
  logic rd_err_valid;
  mbo_err_rec_t rd_err_record;
  logic wr_walk_req_valid;
  mbo_chunk_req_t wr_walk_req;
  logic wr_hport_aw_valid;
  mbo_ax_t wr_hport_aw;
  logic wr_hport_w_valid;
  mbo_w_t wr_hport_w;
  logic wr_cpl_drain_ready;
  logic wr_cpl_drain_done_valid;
  mbo_tag_t wr_cpl_drain_done;
  logic wr_cpl_derr_valid;
  mbo_data_err_t wr_cpl_derr;
  logic wr_err_valid;
  mbo_err_rec_t wr_err_record;
  logic cpl_parse_claim_valid;
  logic [TAG_W-1:0] cpl_parse_claim_tag;
  logic cpl_parse_free_valid;
  logic [TAG_W-1:0] cpl_parse_free_tag;
  logic cpl_arb_tag_free_valid;
  mbo_tag_free_t cpl_arb_tag_free;
  logic cpl_wr_drain_valid;
  mbo_tag_t cpl_wr_drain;
  logic cpl_walk_close_valid;
  mbo_tag_t cpl_walk_close;
  logic cpl_rd_close_valid;
  mbo_tag_t cpl_rd_close;
  logic cpl_walk_stop_valid;
  mbo_tag_t cpl_walk_stop;
  logic cpl_rd_stop_valid;
  mbo_tag_t cpl_rd_stop;
  logic cpl_walk_derr_ready;
  logic cpl_rd_derr_ready;
  logic cpl_wr_derr_ready;
  logic cpl_qctx_head_valid;
  logic [GQ_W-1:0] cpl_qctx_head_gq;
  logic cpl_qctx_post_valid;
  logic [GQ_W-1:0] cpl_qctx_post_gq;
  logic [CQ_GEN_W-1:0] cpl_qctx_post_gen;
  logic cpl_hport_aw_valid;
  mbo_ax_t cpl_hport_aw;
  logic cpl_hport_w_valid;
  mbo_w_t cpl_hport_w;
  logic cpl_intr_cqe_valid;
  mbo_cqe_done_t cpl_intr_cqe;
  logic [MAX_FUNCS-1:0] cpl_ctrl_fn_idle;
  logic cpl_err_valid;
  mbo_err_rec_t cpl_err_record;
  logic intr_regs_bar_ready;
  logic intr_regs_bar_rsp_valid;
  logic [BAR_DATA_W-1:0] intr_regs_bar_rdata;
  logic intr_cpl_cqe_ready;
  logic intr_hport_aw_valid;
  mbo_ax_t intr_hport_aw;
  logic intr_hport_w_valid;
  mbo_w_t intr_hport_w;
  logic [MAX_FUNCS-1:0] intr_ctrl_fn_idle;
  logic intr_err_valid;
  mbo_err_rec_t intr_err_record;
  logic hport_fetch_ar_ready;
  logic hport_fetch_r_valid;
  mbo_r_t hport_fetch_r;
  logic hport_walk_ar_ready;
  logic hport_walk_r_valid;
  mbo_r_t hport_walk_r;
  logic hport_rd_ar_ready;
  logic hport_rd_r_valid;
  mbo_r_t hport_rd_r;
  logic hport_wr_aw_ready;
  logic hport_wr_w_ready;
  logic hport_wr_b_valid;
  mbo_b_t hport_wr_b;
  logic hport_cpl_aw_ready;
  logic hport_cpl_w_ready;
  logic hport_cpl_b_valid;
  mbo_b_t hport_cpl_b;
  logic hport_intr_aw_ready;
  logic hport_intr_w_ready;
  logic hport_intr_b_valid;
  mbo_b_t hport_intr_b;
  logic [MAX_FUNCS-1:0] hport_ctrl_fn_idle;
  logic hport_err_valid;
  mbo_err_rec_t hport_err_record;
  logic ctrl_regs_cc_evt_ready;
  mbo_csts_t [MAX_FUNCS-1:0] ctrl_regs_csts;
  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state;
  logic ctrl_all_cfg_wr_valid;
  mbo_cfg_wr_t ctrl_all_cfg_wr;
  logic ctrl_qctx_op_valid;
  mbo_qop_t ctrl_qctx_op;
  logic ctrl_err_valid;
  mbo_err_rec_t ctrl_err_record;
  logic err_regs_ready;
  logic err_qctx_ready;
  logic err_fetch_ready;
  logic err_parse_ready;
  logic err_walk_ready;
  logic err_walk_taken_valid;
  mbo_tag_t err_walk_taken;
  logic err_rd_ready;
  mbo_tag_t err_rd_taken;
  logic err_wr_ready;
  logic err_cpl_ready;
  logic err_intr_ready;
  logic err_hport_ready;
  logic err_ctrl_ready;
  logic [15:0] err_ctrl_overflow;
  logic [ERR_SOURCES-1:0] err_src_valid;
  logic [ERR_SOURCES-1:0] err_src_ready;
  logic [ERR_REC_W-1:0] err_src_record[ERR_SOURCES];
  logic [ERR_SOURCES-1:0] err_src_drop;
  // verilator lint_off UNUSEDSIGNAL
  // Only the walker and the two movers wait for their records to leave the merge.
  logic [ERR_SOURCES-1:0] err_src_taken;
  mbo_err_rec_t err_taken_record;
  // verilator lint_on UNUSEDSIGNAL
  logic regs_err_drop;
  logic qctx_err_drop;

  // Reset synchronizer
  mbo_rst_sync u_rst_sync (
    .clk(clk),
    .rst_n_in(rst_n),
    .rst_n_out(rst_n_sync)
  );

  mbo_regs #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_regs (
    .clk(clk),
    .rst_n(rst_n_sync),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awuser(s_axil_awuser),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_aruser(s_axil_aruser),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .regs_ctrl_cc_evt_valid(regs_ctrl_cc_evt_valid),
    .ctrl_regs_cc_evt_ready(ctrl_regs_cc_evt_ready),
    .regs_ctrl_cc_evt(regs_ctrl_cc_evt),
    .ctrl_regs_csts(ctrl_regs_csts),
    .regs_all_cc(regs_all_cc),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .regs_qctx_commit_valid(regs_qctx_commit_valid),
    .qctx_regs_commit_ready(qctx_regs_commit_ready),
    .regs_qctx_commit(regs_qctx_commit),
    .qctx_regs_qinfo_valid(qctx_regs_qinfo_valid),
    .qctx_regs_qinfo(qctx_regs_qinfo),
    .regs_intr_bar_valid(regs_intr_bar_valid),
    .intr_regs_bar_ready(intr_regs_bar_ready),
    .regs_intr_bar(regs_intr_bar),
    .intr_regs_bar_rsp_valid(intr_regs_bar_rsp_valid),
    .intr_regs_bar_rdata(intr_regs_bar_rdata),
    .regs_err_valid(regs_err_valid),
    .err_regs_ready(err_regs_ready),
    .regs_err_record(regs_err_record),
    .regs_err_drop(regs_err_drop)
  );

  mbo_qctx #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_qctx (
    .clk(clk),
    .rst_n(rst_n_sync),
    .ctrl_qctx_op_valid(ctrl_qctx_op_valid),
    .qctx_ctrl_op_ready(qctx_ctrl_op_ready),
    .ctrl_qctx_op(ctrl_qctx_op),
    .qctx_ctrl_op_done_valid(qctx_ctrl_op_done_valid),
    .qctx_ctrl_op_status(qctx_ctrl_op_status),
    .regs_qctx_commit_valid(regs_qctx_commit_valid),
    .qctx_regs_commit_ready(qctx_regs_commit_ready),
    .regs_qctx_commit(regs_qctx_commit),
    .qctx_regs_qinfo_valid(qctx_regs_qinfo_valid),
    .qctx_regs_qinfo(qctx_regs_qinfo),
    .arb_qctx_claim_valid(arb_qctx_claim_valid),
    .qctx_arb_claim_ready(qctx_arb_claim_ready),
    .arb_qctx_claim(arb_qctx_claim),
    .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
    .qctx_arb_claim_done(qctx_arb_claim_done),
    .qctx_arb_sq_ready(qctx_arb_sq_ready),
    .qctx_arb_sq_prio(qctx_arb_sq_prio),
    .qctx_fetch_claim_valid(qctx_fetch_claim_valid),
    .qctx_fetch_claim(qctx_fetch_claim),
    .fetch_qctx_retire_valid(fetch_qctx_retire_valid),
    .qctx_fetch_retire_ready(qctx_fetch_retire_ready),
    .fetch_qctx_retire(fetch_qctx_retire),
    .qctx_parse_sq_valid(qctx_parse_sq_valid),
    .qctx_parse_sq_deleting(qctx_parse_sq_deleting),
    .qctx_parse_sq_cq(qctx_parse_sq_cq),
    .qctx_parse_cq_gen(qctx_parse_cq_gen),
    .parse_qctx_checked_valid(parse_qctx_checked_valid),
    .parse_qctx_checked_gq(parse_qctx_checked_gq),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .cpl_qctx_head_valid(cpl_qctx_head_valid),
    .qctx_cpl_head_ready(qctx_cpl_head_ready),
    .cpl_qctx_head_gq(cpl_qctx_head_gq),
    .qctx_cpl_head_rsp_valid(qctx_cpl_head_rsp_valid),
    .qctx_cpl_head_rsp(qctx_cpl_head_rsp),
    .cpl_qctx_post_valid(cpl_qctx_post_valid),
    .qctx_cpl_post_ready(qctx_cpl_post_ready),
    .cpl_qctx_post_gq(cpl_qctx_post_gq),
    .cpl_qctx_post_gen(cpl_qctx_post_gen),
    .qctx_cpl_post_rsp_valid(qctx_cpl_post_rsp_valid),
    .qctx_cpl_post_rsp(qctx_cpl_post_rsp),
    .qctx_cpl_cq_head_valid(qctx_cpl_cq_head_valid),
    .qctx_cpl_cq_head_gq(qctx_cpl_cq_head_gq),
    .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
    .qctx_cpl_cq_deleted_gq(qctx_cpl_cq_deleted_gq),
    .qctx_err_valid(qctx_err_valid),
    .err_qctx_ready(err_qctx_ready),
    .qctx_err_record(qctx_err_record),
    .qctx_err_drop(qctx_err_drop)
  );

  mbo_sq_arb #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_sq_arb (
    .clk(clk),
    .rst_n(rst_n_sync),
    .qctx_arb_sq_ready(qctx_arb_sq_ready),
    .qctx_arb_sq_prio(qctx_arb_sq_prio),
    .arb_qctx_claim_valid(arb_qctx_claim_valid),
    .qctx_arb_claim_ready(qctx_arb_claim_ready),
    .arb_qctx_claim(arb_qctx_claim),
    .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
    .qctx_arb_claim_done(qctx_arb_claim_done),
    .fetch_arb_slot_free(fetch_arb_slot_free),
    .fetch_arb_admin_held(fetch_arb_admin_held),
    .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
    .parse_arb_entry_done(parse_arb_entry_done),
    .parse_arb_free_stale(parse_arb_free_stale),
    .parse_all_io_free(parse_all_io_free),
    .parse_all_admin_free(parse_all_admin_free),
    .cpl_arb_tag_free_valid(cpl_arb_tag_free_valid),
    .cpl_arb_tag_free(cpl_arb_tag_free),
    .regs_all_cc(regs_all_cc),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
    .ctrl_all_cfg_wr(ctrl_all_cfg_wr)
  );

  mbo_sq_fetch #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_sq_fetch (
    .clk(clk),
    .rst_n(rst_n_sync),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .qctx_fetch_claim_valid(qctx_fetch_claim_valid),
    .qctx_fetch_claim(qctx_fetch_claim),
    .fetch_arb_slot_free(fetch_arb_slot_free),
    .fetch_arb_admin_held(fetch_arb_admin_held),
    .fetch_qctx_retire_valid(fetch_qctx_retire_valid),
    .qctx_fetch_retire_ready(qctx_fetch_retire_ready),
    .fetch_qctx_retire(fetch_qctx_retire),
    .fetch_hport_ar_valid(fetch_hport_ar_valid),
    .hport_fetch_ar_ready(hport_fetch_ar_ready),
    .fetch_hport_ar(fetch_hport_ar),
    .hport_fetch_r_valid(hport_fetch_r_valid),
    .hport_fetch_r(hport_fetch_r),
    .fetch_parse_sqe_valid(fetch_parse_sqe_valid),
    .parse_fetch_sqe_ready(parse_fetch_sqe_ready),
    .parse_fetch_io_ready(parse_fetch_io_ready),
    .parse_fetch_admin_ready(parse_fetch_admin_ready),
    .fetch_parse_sqe(fetch_parse_sqe),
    .fetch_err_valid(fetch_err_valid),
    .err_fetch_ready(err_fetch_ready),
    .fetch_err_record(fetch_err_record)
  );

  mbo_cmd_parse #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_cmd_parse (
    .clk(clk),
    .rst_n(rst_n_sync),
    .fetch_parse_sqe_valid(fetch_parse_sqe_valid),
    .parse_fetch_sqe_ready(parse_fetch_sqe_ready),
    .parse_fetch_io_ready(parse_fetch_io_ready),
    .parse_fetch_admin_ready(parse_fetch_admin_ready),
    .fetch_parse_sqe(fetch_parse_sqe),
    .qctx_parse_sq_valid(qctx_parse_sq_valid),
    .qctx_parse_sq_deleting(qctx_parse_sq_deleting),
    .qctx_parse_sq_cq(qctx_parse_sq_cq),
    .qctx_parse_cq_gen(qctx_parse_cq_gen),
    .parse_qctx_checked_valid(parse_qctx_checked_valid),
    .parse_qctx_checked_gq(parse_qctx_checked_gq),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
    .ctrl_all_cfg_wr(ctrl_all_cfg_wr),
    .regs_all_cc(regs_all_cc),
    .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
    .parse_arb_entry_done(parse_arb_entry_done),
    .parse_arb_free_stale(parse_arb_free_stale),
    .parse_all_io_free(parse_all_io_free),
    .parse_all_admin_free(parse_all_admin_free),
    .parse_ctrl_fn_idle(parse_ctrl_fn_idle),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .mbx_valid(mbx_valid),
    .mbx_ready(mbx_ready),
    .mbx(mbx),
    .parse_walk_reg_valid(parse_walk_reg_valid),
    .walk_parse_reg_ready(walk_parse_reg_ready),
    .parse_walk_reg(parse_walk_reg),
    .walk_parse_release_valid(walk_parse_release_valid),
    .walk_parse_release_slot(walk_parse_release_slot),
    .walk_parse_release_error(walk_parse_release_error),
    .walk_parse_release_code(walk_parse_release_code),
    .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
    .walk_parse_slot_free_slot(walk_parse_slot_free_slot),
    .parse_walk_cmd_hand_valid(parse_walk_cmd_hand_valid),
    .parse_walk_cmd_hand_tag(parse_walk_cmd_hand_tag),
    .parse_walk_mbx_hand_valid(parse_walk_mbx_hand_valid),
    .parse_walk_mbx_hand_tag(parse_walk_mbx_hand_tag),
    .parse_rd_release_valid(parse_rd_release_valid),
    .rd_parse_release_ready(rd_parse_release_ready),
    .parse_rd_release(parse_rd_release),
    .cpl_parse_claim_valid(cpl_parse_claim_valid),
    .parse_cpl_claim_ready(parse_cpl_claim_ready),
    .cpl_parse_claim_tag(cpl_parse_claim_tag),
    .parse_cpl_claim_rsp_valid(parse_cpl_claim_rsp_valid),
    .parse_cpl_claim_rsp(parse_cpl_claim_rsp),
    .cpl_parse_free_valid(cpl_parse_free_valid),
    .parse_cpl_free_ready(parse_cpl_free_ready),
    .cpl_parse_free_tag(cpl_parse_free_tag),
    .parse_err_valid(parse_err_valid),
    .err_parse_ready(err_parse_ready),
    .parse_err_record(parse_err_record)
  );

  mbo_prp_walk #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_prp_walk (
    .clk(clk),
    .rst_n(rst_n_sync),
    .parse_walk_reg_valid(parse_walk_reg_valid),
    .walk_parse_reg_ready(walk_parse_reg_ready),
    .parse_walk_reg(parse_walk_reg),
    .walk_parse_release_valid(walk_parse_release_valid),
    .walk_parse_release_slot(walk_parse_release_slot),
    .walk_parse_release_error(walk_parse_release_error),
    .walk_parse_release_code(walk_parse_release_code),
    .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
    .walk_parse_slot_free_slot(walk_parse_slot_free_slot),
    .parse_walk_cmd_hand_valid(parse_walk_cmd_hand_valid),
    .parse_walk_cmd_hand_tag(parse_walk_cmd_hand_tag),
    .parse_walk_mbx_hand_valid(parse_walk_mbx_hand_valid),
    .parse_walk_mbx_hand_tag(parse_walk_mbx_hand_tag),
    .rd_walk_req_valid(rd_walk_req_valid),
    .walk_rd_req_ready(walk_rd_req_ready),
    .rd_walk_req(rd_walk_req),
    .walk_rd_rsp_valid(walk_rd_rsp_valid),
    .walk_rd_rsp(walk_rd_rsp),
    .wr_walk_req_valid(wr_walk_req_valid),
    .walk_wr_req_ready(walk_wr_req_ready),
    .wr_walk_req(wr_walk_req),
    .walk_wr_rsp_valid(walk_wr_rsp_valid),
    .walk_wr_rsp(walk_wr_rsp),
    .cpl_walk_close_valid(cpl_walk_close_valid),
    .walk_cpl_close_ready(walk_cpl_close_ready),
    .cpl_walk_close(cpl_walk_close),
    .cpl_walk_stop_valid(cpl_walk_stop_valid),
    .cpl_walk_stop(cpl_walk_stop),
    .walk_cpl_derr_valid(walk_cpl_derr_valid),
    .cpl_walk_derr_ready(cpl_walk_derr_ready),
    .walk_cpl_derr(walk_cpl_derr),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .walk_ctrl_fn_idle(walk_ctrl_fn_idle),
    .walk_hport_ar_valid(walk_hport_ar_valid),
    .hport_walk_ar_ready(hport_walk_ar_ready),
    .walk_hport_ar(walk_hport_ar),
    .hport_walk_r_valid(hport_walk_r_valid),
    .hport_walk_r(hport_walk_r),
    .walk_err_valid(walk_err_valid),
    .err_walk_ready(err_walk_ready),
    .walk_err_record(walk_err_record),
    .err_walk_taken_valid(err_walk_taken_valid),
    .err_walk_taken(err_walk_taken)
  );

  mbo_rd_mover #(
    .NUM_FUNCS(NUM_FUNCS)
  ) u_rd_mover (
    .clk(clk),
    .rst_n(rst_n_sync),
    .parse_rd_release_valid(parse_rd_release_valid),
    .rd_parse_release_ready(rd_parse_release_ready),
    .parse_rd_release(parse_rd_release),
    .rd_walk_req_valid(rd_walk_req_valid),
    .walk_rd_req_ready(walk_rd_req_ready),
    .rd_walk_req(rd_walk_req),
    .walk_rd_rsp_valid(walk_rd_rsp_valid),
    .walk_rd_rsp(walk_rd_rsp),
    .rd_hport_ar_valid(rd_hport_ar_valid),
    .hport_rd_ar_ready(hport_rd_ar_ready),
    .rd_hport_ar(rd_hport_ar),
    .rd_hport_id_stopped(rd_hport_id_stopped),
    .hport_rd_r_valid(hport_rd_r_valid),
    .hport_rd_r(hport_rd_r),
    .h2d_tvalid(h2d_tvalid),
    .h2d_tready(h2d_tready),
    .h2d_tdata(h2d_tdata),
    .h2d_tkeep(h2d_tkeep),
    .h2d_tlast(h2d_tlast),
    .h2d_tid(h2d_tid),
    .h2d_tuser(h2d_tuser),
    .cpl_rd_close_valid(cpl_rd_close_valid),
    .rd_cpl_close_ready(rd_cpl_close_ready),
    .cpl_rd_close(cpl_rd_close),
    .rd_cpl_close_done_valid(rd_cpl_close_done_valid),
    .rd_cpl_close_done(rd_cpl_close_done),
    .cpl_rd_stop_valid(cpl_rd_stop_valid),
    .cpl_rd_stop(cpl_rd_stop),
    .rd_cpl_derr_valid(rd_cpl_derr_valid),
    .cpl_rd_derr_ready(cpl_rd_derr_ready),
    .rd_cpl_derr(rd_cpl_derr),
    .rd_err_valid(rd_err_valid),
    .err_rd_ready(err_rd_ready),
    .rd_err_record(rd_err_record),
    .err_rd_taken_valid(err_src_taken[ERR_SRC_RD]),
    .err_rd_taken(err_rd_taken)
  );

  mbo_wr_mover #(
    .NUM_FUNCS(NUM_FUNCS)
  ) u_wr_mover (
    .clk(clk),
    .rst_n(rst_n_sync),
    .d2h_tvalid(d2h_tvalid),
    .d2h_tready(d2h_tready),
    .d2h_tdata(d2h_tdata),
    .d2h_tlast(d2h_tlast),
    .d2h_tid(d2h_tid),
    .wr_walk_req_valid(wr_walk_req_valid),
    .walk_wr_req_ready(walk_wr_req_ready),
    .wr_walk_req(wr_walk_req),
    .walk_wr_rsp_valid(walk_wr_rsp_valid),
    .walk_wr_rsp(walk_wr_rsp),
    .wr_hport_aw_valid(wr_hport_aw_valid),
    .hport_wr_aw_ready(hport_wr_aw_ready),
    .wr_hport_aw(wr_hport_aw),
    .wr_hport_w_valid(wr_hport_w_valid),
    .hport_wr_w_ready(hport_wr_w_ready),
    .wr_hport_w(wr_hport_w),
    .hport_wr_b_valid(hport_wr_b_valid),
    .hport_wr_b(hport_wr_b),
    .cpl_wr_drain_valid(cpl_wr_drain_valid),
    .wr_cpl_drain_ready(wr_cpl_drain_ready),
    .cpl_wr_drain(cpl_wr_drain),
    .wr_cpl_drain_done_valid(wr_cpl_drain_done_valid),
    .wr_cpl_drain_done(wr_cpl_drain_done),
    .wr_cpl_derr_valid(wr_cpl_derr_valid),
    .cpl_wr_derr_ready(cpl_wr_derr_ready),
    .wr_cpl_derr(wr_cpl_derr),
    .wr_err_valid(wr_err_valid),
    .err_wr_ready(err_wr_ready),
    .wr_err_record(wr_err_record),
    .err_wr_taken_valid(err_src_taken[ERR_SRC_WR]),
    .err_wr_taken(err_taken_record)
  );

  mbo_cpl #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_cpl (
    .clk(clk),
    .rst_n(rst_n_sync),
    .cpl_req_valid(cpl_req_valid),
    .cpl_req_ready(cpl_req_ready),
    .cpl_req(cpl_req),
    .cpl_parse_claim_valid(cpl_parse_claim_valid),
    .parse_cpl_claim_ready(parse_cpl_claim_ready),
    .cpl_parse_claim_tag(cpl_parse_claim_tag),
    .parse_cpl_claim_rsp_valid(parse_cpl_claim_rsp_valid),
    .parse_cpl_claim_rsp(parse_cpl_claim_rsp),
    .cpl_parse_free_valid(cpl_parse_free_valid),
    .parse_cpl_free_ready(parse_cpl_free_ready),
    .cpl_parse_free_tag(cpl_parse_free_tag),
    .cpl_arb_tag_free_valid(cpl_arb_tag_free_valid),
    .cpl_arb_tag_free(cpl_arb_tag_free),
    .cpl_wr_drain_valid(cpl_wr_drain_valid),
    .wr_cpl_drain_ready(wr_cpl_drain_ready),
    .cpl_wr_drain(cpl_wr_drain),
    .wr_cpl_drain_done_valid(wr_cpl_drain_done_valid),
    .wr_cpl_drain_done(wr_cpl_drain_done),
    .cpl_walk_close_valid(cpl_walk_close_valid),
    .walk_cpl_close_ready(walk_cpl_close_ready),
    .cpl_walk_close(cpl_walk_close),
    .cpl_rd_close_valid(cpl_rd_close_valid),
    .rd_cpl_close_ready(rd_cpl_close_ready),
    .cpl_rd_close(cpl_rd_close),
    .rd_cpl_close_done_valid(rd_cpl_close_done_valid),
    .rd_cpl_close_done(rd_cpl_close_done),
    .cpl_walk_stop_valid(cpl_walk_stop_valid),
    .cpl_walk_stop(cpl_walk_stop),
    .cpl_rd_stop_valid(cpl_rd_stop_valid),
    .cpl_rd_stop(cpl_rd_stop),
    .walk_cpl_derr_valid(walk_cpl_derr_valid),
    .cpl_walk_derr_ready(cpl_walk_derr_ready),
    .walk_cpl_derr(walk_cpl_derr),
    .rd_cpl_derr_valid(rd_cpl_derr_valid),
    .cpl_rd_derr_ready(cpl_rd_derr_ready),
    .rd_cpl_derr(rd_cpl_derr),
    .wr_cpl_derr_valid(wr_cpl_derr_valid),
    .cpl_wr_derr_ready(cpl_wr_derr_ready),
    .wr_cpl_derr(wr_cpl_derr),
    .cpl_qctx_head_valid(cpl_qctx_head_valid),
    .qctx_cpl_head_ready(qctx_cpl_head_ready),
    .cpl_qctx_head_gq(cpl_qctx_head_gq),
    .qctx_cpl_head_rsp_valid(qctx_cpl_head_rsp_valid),
    .qctx_cpl_head_rsp(qctx_cpl_head_rsp),
    .cpl_qctx_post_valid(cpl_qctx_post_valid),
    .qctx_cpl_post_ready(qctx_cpl_post_ready),
    .cpl_qctx_post_gq(cpl_qctx_post_gq),
    .cpl_qctx_post_gen(cpl_qctx_post_gen),
    .qctx_cpl_post_rsp_valid(qctx_cpl_post_rsp_valid),
    .qctx_cpl_post_rsp(qctx_cpl_post_rsp),
    .qctx_cpl_cq_head_valid(qctx_cpl_cq_head_valid),
    .qctx_cpl_cq_head_gq(qctx_cpl_cq_head_gq),
    .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
    .qctx_cpl_cq_deleted_gq(qctx_cpl_cq_deleted_gq),
    .cpl_hport_aw_valid(cpl_hport_aw_valid),
    .hport_cpl_aw_ready(hport_cpl_aw_ready),
    .cpl_hport_aw(cpl_hport_aw),
    .cpl_hport_w_valid(cpl_hport_w_valid),
    .hport_cpl_w_ready(hport_cpl_w_ready),
    .cpl_hport_w(cpl_hport_w),
    .hport_cpl_b_valid(hport_cpl_b_valid),
    .hport_cpl_b(hport_cpl_b),
    .cpl_intr_cqe_valid(cpl_intr_cqe_valid),
    .intr_cpl_cqe_ready(intr_cpl_cqe_ready),
    .cpl_intr_cqe(cpl_intr_cqe),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .cpl_ctrl_fn_idle(cpl_ctrl_fn_idle),
    .cpl_err_valid(cpl_err_valid),
    .err_cpl_ready(err_cpl_ready),
    .cpl_err_record(cpl_err_record)
  );

  mbo_intr #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_intr (
    .clk(clk),
    .rst_n(rst_n_sync),
    .regs_intr_bar_valid(regs_intr_bar_valid),
    .intr_regs_bar_ready(intr_regs_bar_ready),
    .regs_intr_bar(regs_intr_bar),
    .intr_regs_bar_rsp_valid(intr_regs_bar_rsp_valid),
    .intr_regs_bar_rdata(intr_regs_bar_rdata),
    .cpl_intr_cqe_valid(cpl_intr_cqe_valid),
    .intr_cpl_cqe_ready(intr_cpl_cqe_ready),
    .cpl_intr_cqe(cpl_intr_cqe),
    .intr_hport_aw_valid(intr_hport_aw_valid),
    .hport_intr_aw_ready(hport_intr_aw_ready),
    .intr_hport_aw(intr_hport_aw),
    .intr_hport_w_valid(intr_hport_w_valid),
    .hport_intr_w_ready(hport_intr_w_ready),
    .intr_hport_w(intr_hport_w),
    .hport_intr_b_valid(hport_intr_b_valid),
    .hport_intr_b(hport_intr_b),
    .cfg_msix_en(cfg_msix_en),
    .cfg_msix_fn_mask(cfg_msix_fn_mask),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
    .ctrl_all_cfg_wr(ctrl_all_cfg_wr),
    .intr_ctrl_fn_idle(intr_ctrl_fn_idle),
    .intr_err_valid(intr_err_valid),
    .err_intr_ready(err_intr_ready),
    .intr_err_record(intr_err_record)
  );

  mbo_host_port #(
    .NUM_FUNCS(NUM_FUNCS)
  ) u_host_port (
    .clk(clk),
    .rst_n(rst_n_sync),
    .fetch_hport_ar_valid(fetch_hport_ar_valid),
    .hport_fetch_ar_ready(hport_fetch_ar_ready),
    .fetch_hport_ar(fetch_hport_ar),
    .hport_fetch_r_valid(hport_fetch_r_valid),
    .hport_fetch_r(hport_fetch_r),
    .walk_hport_ar_valid(walk_hport_ar_valid),
    .hport_walk_ar_ready(hport_walk_ar_ready),
    .walk_hport_ar(walk_hport_ar),
    .hport_walk_r_valid(hport_walk_r_valid),
    .hport_walk_r(hport_walk_r),
    .rd_hport_ar_valid(rd_hport_ar_valid),
    .hport_rd_ar_ready(hport_rd_ar_ready),
    .rd_hport_ar(rd_hport_ar),
    .rd_hport_id_stopped(rd_hport_id_stopped),
    .hport_rd_r_valid(hport_rd_r_valid),
    .hport_rd_r(hport_rd_r),
    .wr_hport_aw_valid(wr_hport_aw_valid),
    .hport_wr_aw_ready(hport_wr_aw_ready),
    .wr_hport_aw(wr_hport_aw),
    .wr_hport_w_valid(wr_hport_w_valid),
    .hport_wr_w_ready(hport_wr_w_ready),
    .wr_hport_w(wr_hport_w),
    .hport_wr_b_valid(hport_wr_b_valid),
    .hport_wr_b(hport_wr_b),
    .cpl_hport_aw_valid(cpl_hport_aw_valid),
    .hport_cpl_aw_ready(hport_cpl_aw_ready),
    .cpl_hport_aw(cpl_hport_aw),
    .cpl_hport_w_valid(cpl_hport_w_valid),
    .hport_cpl_w_ready(hport_cpl_w_ready),
    .cpl_hport_w(cpl_hport_w),
    .hport_cpl_b_valid(hport_cpl_b_valid),
    .hport_cpl_b(hport_cpl_b),
    .intr_hport_aw_valid(intr_hport_aw_valid),
    .hport_intr_aw_ready(hport_intr_aw_ready),
    .intr_hport_aw(intr_hport_aw),
    .intr_hport_w_valid(intr_hport_w_valid),
    .hport_intr_w_ready(hport_intr_w_ready),
    .intr_hport_w(intr_hport_w),
    .hport_intr_b_valid(hport_intr_b_valid),
    .hport_intr_b(hport_intr_b),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awuser(m_axi_awuser),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_aruser(m_axi_aruser),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .cfg_bus_master_en(cfg_bus_master_en),
    .hport_ctrl_fn_idle(hport_ctrl_fn_idle),
    .hport_err_valid(hport_err_valid),
    .err_hport_ready(err_hport_ready),
    .hport_err_record(hport_err_record)
  );

  mbo_ctrl #(
    .NUM_FUNCS(NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_ctrl (
    .clk(clk),
    .rst_n(rst_n_sync),
    .fwc_req_valid(fwc_req_valid),
    .fwc_req_ready(fwc_req_ready),
    .fwc_req(fwc_req),
    .fwc_rsp_valid(fwc_rsp_valid),
    .fwc_rsp_ready(fwc_rsp_ready),
    .fwc_rsp(fwc_rsp),
    .regs_ctrl_cc_evt_valid(regs_ctrl_cc_evt_valid),
    .ctrl_regs_cc_evt_ready(ctrl_regs_cc_evt_ready),
    .regs_ctrl_cc_evt(regs_ctrl_cc_evt),
    .ctrl_regs_csts(ctrl_regs_csts),
    .ctrl_all_fn_state(ctrl_all_fn_state),
    .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
    .ctrl_all_cfg_wr(ctrl_all_cfg_wr),
    .ctrl_qctx_op_valid(ctrl_qctx_op_valid),
    .qctx_ctrl_op_ready(qctx_ctrl_op_ready),
    .ctrl_qctx_op(ctrl_qctx_op),
    .qctx_ctrl_op_done_valid(qctx_ctrl_op_done_valid),
    .qctx_ctrl_op_status(qctx_ctrl_op_status),
    .cfg_flr_req(cfg_flr_req),
    .cfg_flr_done(cfg_flr_done),
    .hport_ctrl_fn_idle(hport_ctrl_fn_idle),
    .parse_ctrl_fn_idle(parse_ctrl_fn_idle),
    .walk_ctrl_fn_idle(walk_ctrl_fn_idle),
    .cpl_ctrl_fn_idle(cpl_ctrl_fn_idle),
    .intr_ctrl_fn_idle(intr_ctrl_fn_idle),
    .err_ctrl_overflow(err_ctrl_overflow),
    .parse_all_io_free(parse_all_io_free),
    .parse_all_admin_free(parse_all_admin_free),
    .ctrl_err_valid(ctrl_err_valid),
    .err_ctrl_ready(err_ctrl_ready),
    .ctrl_err_record(ctrl_err_record)
  );

  // Error record merge
  // Controller events wait for room instead of being dropped, and records that the register
  // block and the queue context store lose locally are added to the overflow count.
  always_comb begin
    err_src_drop = '0;
    err_src_drop[ERR_SRC_REGS] = regs_err_drop;
    err_src_drop[ERR_SRC_QCTX] = qctx_err_drop;
  end

  assign err_src_valid[ERR_SRC_REGS] = regs_err_valid;
  assign err_src_record[ERR_SRC_REGS] = regs_err_record;
  assign err_regs_ready = err_src_ready[ERR_SRC_REGS];

  assign err_src_valid[ERR_SRC_QCTX] = qctx_err_valid;
  assign err_src_record[ERR_SRC_QCTX] = qctx_err_record;
  assign err_qctx_ready = err_src_ready[ERR_SRC_QCTX];

  assign err_src_valid[ERR_SRC_FETCH] = fetch_err_valid;
  assign err_src_record[ERR_SRC_FETCH] = fetch_err_record;
  assign err_fetch_ready = err_src_ready[ERR_SRC_FETCH];

  assign err_src_valid[ERR_SRC_PARSE] = parse_err_valid;
  assign err_src_record[ERR_SRC_PARSE] = parse_err_record;
  assign err_parse_ready = err_src_ready[ERR_SRC_PARSE];

  assign err_src_valid[ERR_SRC_WALK] = walk_err_valid;
  assign err_src_record[ERR_SRC_WALK] = walk_err_record;
  assign err_walk_ready = err_src_ready[ERR_SRC_WALK];
  assign err_walk_taken_valid = err_src_taken[ERR_SRC_WALK];
  assign err_walk_taken.tag = err_taken_record.tag;

  assign err_src_valid[ERR_SRC_RD] = rd_err_valid;
  assign err_src_record[ERR_SRC_RD] = rd_err_record;
  assign err_rd_ready = err_src_ready[ERR_SRC_RD];
  assign err_rd_taken.tag = err_taken_record.tag;

  assign err_src_valid[ERR_SRC_WR] = wr_err_valid;
  assign err_src_record[ERR_SRC_WR] = wr_err_record;
  assign err_wr_ready = err_src_ready[ERR_SRC_WR];

  assign err_src_valid[ERR_SRC_CPL] = cpl_err_valid;
  assign err_src_record[ERR_SRC_CPL] = cpl_err_record;
  assign err_cpl_ready = err_src_ready[ERR_SRC_CPL];

  assign err_src_valid[ERR_SRC_INTR] = intr_err_valid;
  assign err_src_record[ERR_SRC_INTR] = intr_err_record;
  assign err_intr_ready = err_src_ready[ERR_SRC_INTR];

  assign err_src_valid[ERR_SRC_HPORT] = hport_err_valid;
  assign err_src_record[ERR_SRC_HPORT] = hport_err_record;
  assign err_hport_ready = err_src_ready[ERR_SRC_HPORT];

  assign err_src_valid[ERR_SRC_CTRL] = ctrl_err_valid;
  assign err_src_record[ERR_SRC_CTRL] = ctrl_err_record;
  assign err_ctrl_ready = err_src_ready[ERR_SRC_CTRL];

  mbo_err_merge #(
    .N_SRC(ERR_SOURCES),
    .REC_W(ERR_REC_W),
    .DEPTH(ERR_FIFO_DEPTH),
    .TAG_BIT(0),
    .NO_DROP_MASK(ERR_SOURCES'(1) << ERR_SRC_CTRL)
  ) u_err_merge (
    .clk(clk),
    .rst_n(rst_n_sync),
    .src_valid(err_src_valid),
    .src_ready(err_src_ready),
    .src_record(err_src_record),
    .src_drop(err_src_drop),
    .out_valid(err_valid),
    .out_ready(err_ready),
    .out_record(err_record),
    .taken_valid(err_src_taken),
    .taken_record(err_taken_record),
    .overflow_count(err_ctrl_overflow)
  );

endmodule
