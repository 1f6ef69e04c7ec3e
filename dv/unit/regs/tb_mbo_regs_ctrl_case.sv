// Register and controller test case

`timescale 1ps / 1ps

module tb_mbo_regs_ctrl_case
  import mbo_pkg::*;
#(
    parameter int    NUM_FUNCS    = PF_FUNCS,
    parameter int    IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter string NAME         = "tb_mbo_regs_ctrl"
);

  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1;
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC;
  localparam int OP_LATENCY = 4;
  localparam int WAIT_LIMIT = 400;
  localparam int MERGE_DOORBELLS = 16;
  localparam int BURST_WRITES = 24;
  localparam int BURST_READS = 16;
  localparam int TIMEOUT_CYCLES = 200000;

  // BAR0 offsets and values from the register map
  localparam logic [13:0] CAP_LO = 14'h0000;
  localparam logic [13:0] CAP_HI = 14'h0004;
  localparam logic [13:0] VS = 14'h0008;
  localparam logic [13:0] INTMS = 14'h000C;
  localparam logic [13:0] CC = 14'h0014;
  localparam logic [13:0] RESERVED_18 = 14'h0018;
  localparam logic [13:0] CSTS = 14'h001C;
  localparam logic [13:0] NSSR = 14'h0020;
  localparam logic [13:0] AQA = 14'h0024;
  localparam logic [13:0] ASQ_LO = 14'h0028;
  localparam logic [13:0] ASQ_HI = 14'h002C;
  localparam logic [13:0] ACQ_LO = 14'h0030;
  localparam logic [13:0] ACQ_HI = 14'h0034;
  localparam logic [13:0] MSIX_ENTRY_1 = 14'h2010;
  localparam logic [31:0] EXPECT_CAP_LO = 32'h1E03_FFFF;
  localparam logic [31:0] EXPECT_CAP_HI = 32'h0040_0020;
  localparam logic [31:0] EXPECT_VS = 32'h0001_0400;
  localparam logic [31:0] INTR_READ_MARK = 32'hC0DE_0000;

  // CC values: EN, MPS, SHN and the entry sizes IOSQES=6, IOCQES=4
  localparam logic [31:0] CC_ENTRY_SIZES = 32'h0046_0000;
  localparam logic [31:0] CC_ENABLE = CC_ENTRY_SIZES | 32'h1;
  localparam logic [31:0] CC_ENABLE_MPS3 = CC_ENABLE | (32'd3 << 7);
  localparam logic [31:0] CC_ENABLE_MPS5 = CC_ENABLE | (32'd5 << 7);
  localparam logic [31:0] CC_SHUTDOWN = CC_ENABLE | (32'd1 << 14);
  localparam logic [31:0] CC_ABRUPT = CC_ENABLE | (32'd2 << 14);
  localparam logic [31:0] NSSR_RESET_VALUE = 32'h4E56_4D65;
  localparam logic [13:0] MSIX_ENTRY_0 = 14'h2000;
  localparam logic [13:0] MSIX_CONTROL_0 = 14'h200C;
  localparam logic [13:0] MSIX_PBA_0 = 14'h3000;
  localparam int IDLE_INPUTS = 5;
  localparam int DROP_WRITES = 12;
  localparam int EVENT_ROUNDS = 4;
  localparam int QINFO_SWEEP = 40;
  localparam int DELETE_SWEEP_FIRST = -4;
  localparam int DELETE_SWEEP_LAST = 16;
  localparam int DELETE_SWEEP_PASSES = 8;

  // CSTS values
  localparam logic [31:0] CSTS_RDY = 32'h1;
  localparam logic [31:0] CSTS_CFS = 32'h2;
  localparam logic [31:0] CSTS_SHST_BUSY = 32'h4;
  localparam logic [31:0] CSTS_SHST_DONE = 32'h8;

  // Function state word bits of FWC_READ_STATUS
  localparam int STATE_DISABLING = 1;
  localparam int STATE_QUIESCE = 2;
  localparam int STATE_RESETTING = 3;

  // Admin queue setup
  localparam logic [11:0] ADMIN_ASQS = 12'd31;
  localparam logic [11:0] ADMIN_ACQS = 12'd15;
  localparam logic [63:0] ADMIN_ASQ = 64'h0000_0001_1234_5000;
  localparam logic [63:0] ADMIN_ACQ = 64'h0000_0002_0ABC_D000;

  logic                                 clk;
  logic                                 rst_n;
  int                                   cycle;
  int                                   errors;

  logic                                 s_axil_awvalid;
  logic                                 s_axil_awready;
  logic           [BAR_ADDR_W-1:0]      s_axil_awaddr;
  logic           [      FN_W-1:0]      s_axil_awuser;
  logic                                 s_axil_wvalid;
  logic                                 s_axil_wready;
  logic           [BAR_DATA_W-1:0]      s_axil_wdata;
  logic           [           3:0]      s_axil_wstrb;
  logic                                 s_axil_bvalid;
  logic                                 s_axil_bready;
  logic           [           1:0]      s_axil_bresp;
  logic                                 s_axil_arvalid;
  logic                                 s_axil_arready;
  logic           [BAR_ADDR_W-1:0]      s_axil_araddr;
  logic           [      FN_W-1:0]      s_axil_aruser;
  logic                                 s_axil_rvalid;
  logic                                 s_axil_rready;
  logic           [BAR_DATA_W-1:0]      s_axil_rdata;
  logic           [           1:0]      s_axil_rresp;

  logic                                 cc_evt_valid;
  logic                                 cc_evt_ready;
  mbo_cc_evt_t                          cc_evt;
  mbo_csts_t      [ MAX_FUNCS-1:0]      csts;
  mbo_cc_t        [ MAX_FUNCS-1:0]      all_cc;
  logic                                 commit_valid;
  logic                                 commit_ready;
  mbo_db_commit_t                       commit;
  logic                                 qinfo_valid;
  mbo_qinfo_t                           qinfo;
  logic                                 bar_valid;
  logic                                 bar_ready;
  mbo_bar_req_t                         bar;
  logic                                 bar_rsp_valid;
  logic           [BAR_DATA_W-1:0]      bar_rdata;
  logic                                 regs_err_valid;
  logic                                 regs_err_ready;
  mbo_err_rec_t                         regs_err_record;
  logic                                 regs_err_drop;

  logic                                 fwc_req_valid;
  logic                                 fwc_req_ready;
  mbo_fwc_req_t                         fwc_req;
  logic                                 fwc_rsp_valid;
  mbo_fwc_rsp_t                         fwc_rsp;
  mbo_fn_state_t  [ MAX_FUNCS-1:0]      fn_state;
  logic                                 cfg_wr_valid;
  mbo_cfg_wr_t                          cfg_wr;
  logic                                 op_valid;
  logic                                 op_ready;
  mbo_qop_t                             op;
  logic                                 op_done_valid;
  logic           [           3:0]      op_status;
  logic           [ MAX_FUNCS-1:0]      cpl_idle;
  logic           [ MAX_FUNCS-1:0]      hport_idle;
  logic           [ MAX_FUNCS-1:0]      parse_idle;
  logic           [ MAX_FUNCS-1:0]      walk_idle;
  logic           [ MAX_FUNCS-1:0]      intr_idle;
  logic           [ MAX_FUNCS-1:0]      flr_req;
  logic           [ MAX_FUNCS-1:0]      flr_done;
  logic           [     TAG_W-1:0]      io_free;
  logic           [ MAX_FUNCS-1:0][6:0] admin_free;
  logic                                 ctrl_err_valid;
  logic                                 ctrl_err_ready;
  mbo_err_rec_t                         ctrl_err_record;

  // Testbench knobs and logs
  bit                                   commit_hold;
  mbo_qop_t                             op_log          [$];
  mbo_db_commit_t                       commit_log      [$];
  mbo_err_rec_t                         regs_rec_log    [$];
  mbo_err_rec_t                         ctrl_rec_log    [$];
  mbo_cfg_wr_t                          cfg_log         [$];
  mbo_bar_req_t                         bar_write_log   [$];
  logic           [           1:0]      b_log           [$];
  int                                   race_hits;
  int                                   wiped_drains;
  int                                   flr_done_log    [$];
  int                                   regs_drops;
  logic           [      FN_W-1:0]      bar_fn;
  logic           [      FN_W-1:0]      fwc_fn;

  mbo_regs #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) dut_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awuser          (s_axil_awuser),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_aruser          (s_axil_aruser),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .regs_ctrl_cc_evt_valid (cc_evt_valid),
      .ctrl_regs_cc_evt_ready (cc_evt_ready),
      .regs_ctrl_cc_evt       (cc_evt),
      .ctrl_regs_csts         (csts),
      .regs_all_cc            (all_cc),
      .ctrl_all_fn_state      (fn_state),
      .regs_qctx_commit_valid (commit_valid),
      .qctx_regs_commit_ready (commit_ready),
      .regs_qctx_commit       (commit),
      .qctx_regs_qinfo_valid  (qinfo_valid),
      .qctx_regs_qinfo        (qinfo),
      .regs_intr_bar_valid    (bar_valid),
      .intr_regs_bar_ready    (bar_ready),
      .regs_intr_bar          (bar),
      .intr_regs_bar_rsp_valid(bar_rsp_valid),
      .intr_regs_bar_rdata    (bar_rdata),
      .regs_err_valid         (regs_err_valid),
      .err_regs_ready         (regs_err_ready),
      .regs_err_record        (regs_err_record),
      .regs_err_drop          (regs_err_drop)
  );

  mbo_ctrl #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) dut_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fwc_req_valid          (fwc_req_valid),
      .fwc_req_ready          (fwc_req_ready),
      .fwc_req                (fwc_req),
      .fwc_rsp_valid          (fwc_rsp_valid),
      .fwc_rsp_ready          (1'b1),
      .fwc_rsp                (fwc_rsp),
      .regs_ctrl_cc_evt_valid (cc_evt_valid),
      .ctrl_regs_cc_evt_ready (cc_evt_ready),
      .regs_ctrl_cc_evt       (cc_evt),
      .ctrl_regs_csts         (csts),
      .ctrl_all_fn_state      (fn_state),
      .ctrl_all_cfg_wr_valid  (cfg_wr_valid),
      .ctrl_all_cfg_wr        (cfg_wr),
      .ctrl_qctx_op_valid     (op_valid),
      .qctx_ctrl_op_ready     (op_ready),
      .ctrl_qctx_op           (op),
      .qctx_ctrl_op_done_valid(op_done_valid),
      .qctx_ctrl_op_status    (op_status),
      .cfg_flr_req            (flr_req),
      .cfg_flr_done           (flr_done),
      .hport_ctrl_fn_idle     (hport_idle),
      .parse_ctrl_fn_idle     (parse_idle),
      .walk_ctrl_fn_idle      (walk_idle),
      .cpl_ctrl_fn_idle       (cpl_idle),
      .intr_ctrl_fn_idle      (intr_idle),
      .err_ctrl_overflow      (16'd0),
      .parse_all_io_free      (io_free),
      .parse_all_admin_free   (admin_free),
      .ctrl_err_valid         (ctrl_err_valid),
      .err_ctrl_ready         (ctrl_err_ready),
      .ctrl_err_record        (ctrl_err_record)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever begin
      #869 clk = 1'b1;
      #870 clk = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Report a failed check
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("[%0d] ERROR %s", cycle, message);
    end
  endtask

  // Behavioural queue context store
  // Create and delete follow the queue rules of the specification, and every change of a
  // queue's existence is announced with a qinfo pulse.
  bit               model_sq_valid[2**GQ_W];
  bit               model_cq_valid[2**GQ_W];
  int               done_due      [      $];
  logic       [3:0] done_status   [      $];
  mbo_qinfo_t       qinfo_pending [      $];

  function automatic logic [3:0] model_apply(input mbo_qop_t request);
    mbo_qinfo_t info;
    info         = '0;
    info.gq      = request.gq;
    info.size_m1 = request.size_m1;
    case (request.op)
      QOP_CREATE_SQ: begin
        if (model_sq_valid[request.gq]) return FWS_QUEUE_EXISTS;
        if (!model_cq_valid[request.cq_gq]) return FWS_CQ_ABSENT;
        model_sq_valid[request.gq] = 1'b1;
        info.exists = 1'b1;
      end
      QOP_CREATE_CQ: begin
        if (model_cq_valid[request.gq]) return FWS_QUEUE_EXISTS;
        model_cq_valid[request.gq] = 1'b1;
        info.is_cq = 1'b1;
        info.exists = 1'b1;
      end
      QOP_DELETE_SQ: begin
        if (!model_sq_valid[request.gq]) return FWS_QUEUE_ABSENT;
        model_sq_valid[request.gq] = 1'b0;
        info.size_m1 = '0;
      end
      default: begin
        if (!model_cq_valid[request.gq]) return FWS_QUEUE_ABSENT;
        model_cq_valid[request.gq] = 1'b0;
        info.is_cq = 1'b1;
        info.size_m1 = '0;
      end
    endcase
    qinfo_pending.push_back(info);
    return FWS_OK;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready      <= 1'b0;
      op_done_valid <= 1'b0;
      op_status     <= '0;
      qinfo_valid   <= 1'b0;
      qinfo         <= '0;
      commit_ready  <= 1'b0;
    end else begin
      if (op_valid && op_ready) begin
        op_log.push_back(op);
        done_status.push_back(model_apply(op));
        done_due.push_back(cycle + OP_LATENCY);
      end
      op_ready      <= ($urandom_range(3) != 0);
      op_done_valid <= 1'b0;
      if ((done_due.size() > 0) && (done_due[0] <= cycle)) begin
        op_done_valid <= 1'b1;
        op_status     <= done_status.pop_front();
        void'(done_due.pop_front());
      end
      qinfo_valid <= 1'b0;
      if (qinfo_pending.size() > 0) begin
        qinfo_valid <= 1'b1;
        qinfo       <= qinfo_pending.pop_front();
      end
      if (commit_valid && commit_ready) begin
        commit_log.push_back(commit);
      end
      commit_ready <= !commit_hold;
    end
  end

  // Behavioural interrupt window answering one cycle after each request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_ready     <= 1'b0;
      bar_rsp_valid <= 1'b0;
      bar_rdata     <= '0;
    end else begin
      bar_ready     <= ($urandom_range(1) != 0);
      bar_rsp_valid <= 1'b0;
      if (bar_valid && bar_ready) begin
        bar_rsp_valid <= 1'b1;
        bar_rdata     <= bar.write ? '0 : (INTR_READ_MARK | 32'(bar.addr));
        if (bar.write) begin
          bar_write_log.push_back(bar);
        end
      end
    end
  end

  // Record sinks and monitors
  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      if (regs_err_valid && regs_err_ready) regs_rec_log.push_back(regs_err_record);
      if (ctrl_err_valid && ctrl_err_ready) ctrl_rec_log.push_back(ctrl_err_record);
      if (regs_err_drop) regs_drops <= regs_drops + 1;
      for (int f = 0; f < MAX_FUNCS; f++) begin
        if (flr_done[f]) flr_done_log.push_back(f);
      end
      if (cfg_wr_valid) cfg_log.push_back(cfg_wr);
      if (s_axil_bvalid && s_axil_bready) b_log.push_back(s_axil_bresp);
      if (dut_regs.u_doorbell.u_db.update_fire_s4 && dut_regs.u_doorbell.u_db.drain_valid_s2
          && (dut_regs.u_doorbell.u_db.update_entry_s4 ==
              dut_regs.u_doorbell.u_db.drain_entry_s2)) begin
        race_hits <= race_hits + 1;
      end
      if (dut_regs.u_doorbell.u_db.drain_valid_s2 && !dut_regs.u_doorbell.u_db.pending[
          dut_regs.u_doorbell.u_db.drain_entry_s2]) begin
        wiped_drains <= wiped_drains + 1;
      end
    end
  end

  // Wait a number of cycles
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Issue one BAR write without waiting for its response
  // AW and W go out together, or one of them a cycle ahead of the other.
  task automatic bar_post(input logic [13:0] addr, input logic [31:0] data, input logic [3:0] strb);
    int skew;
    bit aw_done;
    bit w_done;
    bit late_sent;
    skew      = int'($urandom_range(2)) - 1;
    aw_done   = 1'b0;
    w_done    = 1'b0;
    late_sent = skew == 0;
    s_axil_awaddr <= addr;
    s_axil_awuser <= bar_fn;
    s_axil_wdata  <= data;
    s_axil_wstrb  <= strb;
    if (skew >= 0) s_axil_awvalid <= 1'b1;
    if (skew <= 0) s_axil_wvalid <= 1'b1;
    while (!aw_done || !w_done) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (!late_sent) begin
        late_sent = 1'b1;
        if (skew > 0) s_axil_wvalid <= 1'b1;
        if (skew < 0) s_axil_awvalid <= 1'b1;
      end
    end
  endtask

  // Issue a back-to-back write with AW and W together, one handshake per cycle
  task automatic bar_post_aligned(input logic [13:0] addr, input logic [31:0] data);
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_awuser  <= bar_fn;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
  endtask

  // Wait for a number of write responses
  task automatic wait_responses(input int count);
    int waited;
    waited = 0;
    while ((b_log.size() < count) && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    check(b_log.size() >= count, $sformatf(
          "%0d write responses expected, %0d seen", count, b_log.size()));
  endtask

  task automatic bar_write(input logic [13:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic [1:0] expect_resp);
    logic [1:0] resp;
    b_log.delete();
    bar_post(addr, data, strb);
    wait_responses(1);
    resp = (b_log.size() > 0) ? b_log.pop_front() : 2'bxx;
    check(resp === expect_resp, $sformatf(
          "write 0x%04h: BRESP %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic bar_read(input logic [13:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int waited;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    s_axil_aruser  <= bar_fn;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_rvalid && (waited < WAIT_LIMIT));
    data = s_axil_rdata;
    resp = s_axil_rresp;
    check(s_axil_rvalid, $sformatf("read 0x%04h: no response", addr));
  endtask

  task automatic expect_read(input logic [13:0] addr, input logic [31:0] expect_data,
                             input logic [1:0] expect_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    bar_read(addr, data, resp);
    check((data === expect_data) && (resp === expect_resp), $sformatf(
          "read 0x%04h: 0x%08h resp %0d, expected 0x%08h resp %0d",
          addr,
          data,
          resp,
          expect_data,
          expect_resp
          ));
  endtask

  // Poll CSTS until it shows a value
  task automatic wait_csts(input logic [31:0] expect_value);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          polls;
    polls = 0;
    do begin
      bar_read(CSTS, data, resp);
      polls++;
    end while ((data !== expect_value) && (polls < WAIT_LIMIT / 8));
    check(data === expect_value, $sformatf("CSTS 0x%08h, expected 0x%08h", data, expect_value));
  endtask

  // Wait for and compare the next record of a log
  task automatic expect_regs_record(input mbo_err_code_e code, input logic [QID_W-1:0] qid,
                                    input logic [31:0] info, input bit check_info);
    int           waited;
    mbo_err_rec_t record;
    waited = 0;
    while ((regs_rec_log.size() == 0) && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (regs_rec_log.size() == 0) begin
      check(1'b0, $sformatf("no record for %s", code.name()));
      return;
    end
    record = regs_rec_log.pop_front();
    check(
        (record.code == code) && (record.fn == '0) && (record.qid == qid)
          && (!check_info || (record.info == info)) && !record.tag_valid,
        $sformatf(
        "record code 0x%02h qid %0d info 0x%08h, expected %s qid %0d info 0x%08h",
        record.code,
        record.qid,
        record.info,
        code.name(),
        qid,
        info
        ));
  endtask

  task automatic expect_ctrl_record(input mbo_err_code_e code, input int fn = 0,
                                    input int info = 0);
    int           waited;
    mbo_err_rec_t record;
    waited = 0;
    while ((ctrl_rec_log.size() == 0) && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (ctrl_rec_log.size() == 0) begin
      check(1'b0, $sformatf("no controller event %s", code.name()));
      return;
    end
    record = ctrl_rec_log.pop_front();
    check(
        (record.code == code) && (record.fn == FN_W'(fn)) && (record.info == 32'(info))
            && !record.tag_valid,
        $sformatf(
        "controller event 0x%02h fn %0d info %0d, expected %s fn %0d info %0d",
        record.code,
        record.fn,
        record.info,
        code.name(),
        fn,
        info
        ));
  endtask

  // Compare the next logged queue op
  task automatic expect_op(input mbo_qop_e kind, input logic [GQ_W-1:0] gq,
                           input logic [HADDR_W-1:0] base, input logic [QPTR_W-1:0] size_m1,
                           input logic [GQ_W-1:0] cq_gq, input logic [VEC_W-1:0] vector,
                           input logic ien, input logic [1:0] prio);
    mbo_qop_t seen;
    if (op_log.size() == 0) begin
      check(1'b0, $sformatf("no queue op, expected %s gq %0d", kind.name(), gq));
      return;
    end
    seen = op_log.pop_front();
    if ((kind == QOP_DELETE_SQ) || (kind == QOP_DELETE_CQ)) begin
      check((seen.op == kind) && (seen.gq == gq), $sformatf(
            "queue op %0d gq %0d, expected %s gq %0d", seen.op, seen.gq, kind.name(), gq));
    end else begin
      check(
          (seen.op == kind) && (seen.gq == gq) && (seen.base == base)
            && (seen.size_m1 == size_m1) && ((kind == QOP_CREATE_CQ) || (seen.cq_gq == cq_gq))
            && ((kind == QOP_CREATE_SQ) || ((seen.vector == vector) && (seen.ien == ien)))
            && ((kind == QOP_CREATE_CQ) || (seen.prio == prio)),
          $sformatf(
          {
            "queue op %0d gq %0d base 0x%0h size %0d cq %0d vector %0d ien %0d",
            " prio %0d, expected %s gq %0d"
          },
          seen.op,
          seen.gq,
          seen.base,
          seen.size_m1,
          seen.cq_gq,
          seen.vector,
          seen.ien,
          seen.prio,
          kind.name(),
          gq
          ));
    end
  endtask

  // Compare the logged commits with a list
  task automatic expect_commits(input mbo_db_commit_t expected[$]);
    string text;
    bit    same;
    same = commit_log.size() == expected.size();
    foreach (expected[i]) begin
      if (same && (commit_log[i] != expected[i])) same = 1'b0;
    end
    text = "";
    foreach (commit_log[i]) begin
      text = {
        text,
        $sformatf(
            " {cq %0d gq %0d value %0d}", commit_log[i].is_cq, commit_log[i].gq, commit_log[i].value
        )
      };
    end
    check(same, $sformatf("commits%s, expected %0d", text, expected.size()));
    commit_log.delete();
  endtask

  function automatic mbo_db_commit_t db_commit(input bit is_cq, input int gq, input int value);
    mbo_db_commit_t entry;
    entry.is_cq = is_cq;
    entry.gq    = GQ_W'(gq);
    entry.value = QPTR_W'(value);
    return entry;
  endfunction

  // Send one firmware request and check its status
  task automatic fwc_call(input mbo_fwc_op_e kind, input int qid, input logic [63:0] addr,
                          input int size, input int aux, input logic [7:0] flags,
                          input logic [31:0] data, input mbo_fwc_status_e expect_status,
                          output logic [31:0] rsp_data);
    int waited;
    fwc_req_valid <= 1'b1;
    fwc_req.op    <= kind;
    fwc_req.fn    <= fwc_fn;
    fwc_req.qid   <= QID_W'(qid);
    fwc_req.addr  <= addr;
    fwc_req.size  <= 16'(size);
    fwc_req.aux   <= 16'(aux);
    fwc_req.flags <= flags;
    fwc_req.data  <= data;
    do @(posedge clk); while (!fwc_req_ready);
    fwc_req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!fwc_rsp_valid && (waited < WAIT_LIMIT));
    rsp_data = fwc_rsp.data;
    check(fwc_rsp_valid && (fwc_rsp.status == expect_status), $sformatf(
          "fwc %s qid %0d: status %0d, expected %s",
          kind.name(),
          qid,
          fwc_rsp.status,
          expect_status.name()
          ));
  endtask

  function automatic logic [13:0] sq_doorbell(input int qid);
    return 14'(BAR_DB_BASE + 8 * qid);
  endfunction

  function automatic logic [13:0] cq_doorbell(input int qid);
    return 14'(BAR_DB_BASE + 8 * qid + 4);
  endfunction

  // Drive one idle input of a function: host port, parser, walker, completion or interrupt
  task automatic set_idle(input int which, input int fn, input bit value);
    case (which)
      0: hport_idle[fn] <= value;
      1: parse_idle[fn] <= value;
      2: walk_idle[fn] <= value;
      3: cpl_idle[fn] <= value;
      default: intr_idle[fn] <= value;
    endcase
  endtask

  task automatic set_all_idle(input int fn, input bit value);
    for (int i = 0; i < IDLE_INPUTS; i++) set_idle(i, fn, value);
  endtask

  // Pulse the reset request of one function
  task automatic pulse_flr(input int fn);
    flr_req[fn] <= 1'b1;
    @(posedge clk);
    flr_req[fn] <= 1'b0;
  endtask

  // Program the admin queues of a function and enable it
  task automatic enable_function(input int fn);
    bar_fn = FN_W'(fn);
    op_log.delete();
    bar_write(AQA, {4'd0, ADMIN_ACQS, 4'd0, ADMIN_ASQS}, 4'hF, RESP_OKAY);
    bar_write(ASQ_LO, ADMIN_ASQ[31:0], 4'hF, RESP_OKAY);
    bar_write(ASQ_HI, ADMIN_ASQ[63:32], 4'hF, RESP_OKAY);
    bar_write(ACQ_LO, ADMIN_ACQ[31:0], 4'hF, RESP_OKAY);
    bar_write(ACQ_HI, ADMIN_ACQ[63:32], 4'hF, RESP_OKAY);
    bar_write(CC, CC_ENABLE, 4'hF, RESP_OKAY);
    wait_csts(CSTS_RDY);
    expect_ctrl_record(EVT_ENABLED, fn);
    expect_op(QOP_CREATE_CQ, GQ_W'(fn * QUEUES_PER_FUNC), ADMIN_ACQ, QPTR_W'(ADMIN_ACQS), 0,
              VEC_W'(fn * QUEUES_PER_FUNC), 1'b1, 0);
    expect_op(QOP_CREATE_SQ, GQ_W'(fn * QUEUES_PER_FUNC), ADMIN_ASQ, QPTR_W'(ADMIN_ASQS),
              GQ_W'(fn * QUEUES_PER_FUNC), 0, 1'b0, CLASS_URGENT);
  endtask

  // Create I/O queue pair 1 of a function through firmware
  task automatic create_io_pair(input int fn);
    logic [31:0] data;
    fwc_fn = FN_W'(fn);
    fwc_call(FWC_CREATE_CQ, 1, 64'h3000_0000, 63, 1, 8'h03, 0, FWS_OK, data);
    fwc_call(FWC_CREATE_SQ, 1, 64'h4000_0000, 63, 1, 8'h01, 0, FWS_OK, data);
    op_log.delete();
    fwc_fn = '0;
  endtask

  // Check that the logged ops delete the queues of one function, every SQ before any CQ and
  // each kind in rising queue order
  task automatic expect_deletes(input int fn, input int sq_expected, input int cq_expected);
    mbo_qop_t deleted;
    int       sq_count;
    int       cq_count;
    bit       cq_seen;
    int       last_gq;
    sq_count = 0;
    cq_count = 0;
    cq_seen  = 1'b0;
    last_gq  = -1;
    while (op_log.size() > 0) begin
      deleted = op_log.pop_front();
      check(
          (deleted.gq >= GQ_W'(fn * QUEUES_PER_FUNC))
              && (deleted.gq < GQ_W'((fn + 1) * QUEUES_PER_FUNC)),
          $sformatf("queue op on gq %0d outside function %0d", deleted.gq, fn));
      if (deleted.op == QOP_DELETE_CQ && !cq_seen) last_gq = -1;
      check(int'(deleted.gq) > last_gq, $sformatf(
            "delete op %0d of gq %0d after gq %0d", deleted.op, deleted.gq, last_gq));
      last_gq = int'(deleted.gq);
      if (deleted.op == QOP_DELETE_SQ) begin
        sq_count++;
        check(!cq_seen, "SQ deleted after a CQ");
      end else if (deleted.op == QOP_DELETE_CQ) begin
        cq_count++;
        cq_seen = 1'b1;
      end else begin
        check(1'b0, "queue create during disable");
      end
    end
    check((sq_count == sq_expected) && (cq_count == cq_expected), $sformatf(
          "%0d SQ and %0d CQ deletes, expected %0d and %0d",
          sq_count,
          cq_count,
          sq_expected,
          cq_expected
          ));
  endtask

  // Wait for a number of reset completions
  task automatic wait_flr_done(input int count);
    int waited;
    waited = 0;
    while ((flr_done_log.size() < count) && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    check(flr_done_log.size() >= count, $sformatf(
          "%0d reset completions expected, %0d seen", count, flr_done_log.size()));
  endtask

  // Tests
  initial begin
    int unsigned           seed;
    logic           [31:0] data;
    logic           [31:0] value_a;
    logic           [31:0] value_b;
    int                    spread_qid   [$];
    int                    hits_before;
    mbo_db_commit_t        expected     [$];
    int                    first_cycle;
    int                    last_cycle;
    int                    read_count;
    int                    order        [$];
    logic           [ 3:0] epoch_before;
    int                    target;
    int                    drops_before;
    int                    delivered;
    int                    dropped;
    mbo_err_rec_t          record;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %0d functions of %0d I/O queues", NAME, seed, NUM_FUNCS, IOQ_PER_FUNC);

    errors         = 0;
    cycle          = 0;
    race_hits      = 0;
    wiped_drains   = 0;
    commit_hold    = 1'b0;
    rst_n          = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awuser  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_aruser  = '0;
    s_axil_rready  = 1'b1;
    fwc_req_valid  = 1'b0;
    fwc_req        = '0;
    cpl_idle       = '1;
    hport_idle     = '1;
    parse_idle     = '1;
    walk_idle      = '1;
    intr_idle      = '1;
    flr_req        = '0;
    ctrl_err_ready = 1'b1;
    regs_err_ready = 1'b1;
    regs_drops     = 0;
    bar_fn         = '0;
    fwc_fn         = '0;
    io_free        = TAG_W'(IO_TAGS);
    admin_free     = '0;
    admin_free[0]  = 7'(admin_tags_of(NUM_FUNCS) / NUM_FUNCS);
    idle(20);
    rst_n <= 1'b1;
    idle(5);

    $display("[%0d] reset values", cycle);
    expect_read(CAP_LO, EXPECT_CAP_LO, RESP_OKAY);
    expect_read(CAP_HI, EXPECT_CAP_HI, RESP_OKAY);
    expect_read(VS, EXPECT_VS, RESP_OKAY);
    expect_read(CC, 32'h0, RESP_OKAY);
    expect_read(CSTS, 32'h0, RESP_OKAY);
    expect_read(NSSR, 32'h0, RESP_OKAY);
    expect_read(AQA, 32'h0, RESP_OKAY);
    expect_read(ASQ_LO, 32'h0, RESP_OKAY);
    expect_read(ASQ_HI, 32'h0, RESP_OKAY);
    expect_read(ACQ_LO, 32'h0, RESP_OKAY);
    expect_read(ACQ_HI, 32'h0, RESP_OKAY);
    expect_read(RESERVED_18, 32'h0, RESP_OKAY);
    expect_read(sq_doorbell(0), 32'h0, RESP_OKAY);
    expect_read(14'h0002, 32'h0, RESP_SLVERR);
    expect_read(INTMS, INTR_READ_MARK | 32'(INTMS), RESP_OKAY);
    expect_read(MSIX_ENTRY_1, INTR_READ_MARK | 32'(MSIX_ENTRY_1), RESP_OKAY);
    bar_write(INTMS, 32'h0000_0003, 4'hF, RESP_OKAY);
    check(
        (bar_write_log.size() == 1) && (bar_write_log[0].addr == INTMS)
          && (bar_write_log[0].wdata == 32'h3),
        "INTMS write not forwarded");
    bar_write(NSSR, 32'h4E56_4D65, 4'hF, RESP_OKAY);
    expect_read(NSSR, 32'h0, RESP_OKAY);
    check(fn_state[0] == '0, "function state not idle after reset");

    $display("[%0d] enable with admin queue creation", cycle);
    bar_write(AQA, {4'd0, ADMIN_ACQS, 4'd0, ADMIN_ASQS}, 4'hF, RESP_OKAY);
    bar_write(ASQ_LO, ADMIN_ASQ[31:0] | 32'h678, 4'hF, RESP_OKAY);
    bar_write(ASQ_HI, ADMIN_ASQ[63:32], 4'hF, RESP_OKAY);
    bar_write(ACQ_HI, ADMIN_ACQ[63:32], 4'hF, RESP_OKAY);
    bar_write(ACQ_LO, ADMIN_ACQ[31:0], 4'hF, RESP_OKAY);
    expect_read(AQA, {4'd0, ADMIN_ACQS, 4'd0, ADMIN_ASQS}, RESP_OKAY);
    expect_read(ASQ_LO, ADMIN_ASQ[31:0], RESP_OKAY);
    expect_read(ACQ_HI, ADMIN_ACQ[63:32], RESP_OKAY);
    bar_write(CC, CC_ENABLE, 4'hF, RESP_OKAY);
    wait_csts(CSTS_RDY);
    expect_op(QOP_CREATE_CQ, 0, ADMIN_ACQ, QPTR_W'(ADMIN_ACQS), 0, 0, 1'b1, 0);
    expect_op(QOP_CREATE_SQ, 0, ADMIN_ASQ, QPTR_W'(ADMIN_ASQS), 0, 0, 1'b0, CLASS_URGENT);
    expect_ctrl_record(EVT_ENABLED);
    check(fn_state[0].ready && !fn_state[0].disabling && !fn_state[0].quiesce,
          "function not ready after enable");
    check(
        all_cc[0].en && (all_cc[0].iosqes == 4'd6) && (all_cc[0].iocqes == 4'd4)
          && (all_cc[0].mps == '0) && (all_cc[0].shn == '0),
        "regs_all_cc does not follow CC");
    bar_write(CC, CC_ENABLE_MPS3, 4'hF, RESP_OKAY);
    expect_read(CC, CC_ENABLE, RESP_OKAY);

    // Ring one queue while the context store takes no commits. The block can buffer only a
    // few drained commits, so the last two doorbells find the entry pending and must merge.
    $display("[%0d] doorbells merged while the context store stalls", cycle);
    commit_hold = 1'b1;
    idle(2);
    for (int value = 1; value <= MERGE_DOORBELLS; value++) begin
      bar_write(sq_doorbell(0), 32'(value), 4'hF, RESP_OKAY);
    end
    idle(10);
    check(commit_log.size() == 0, "commit sent while the context store was not ready");
    commit_hold = 1'b0;
    idle(20);
    check(
        (commit_log.size() > 0) && (commit_log.size() < MERGE_DOORBELLS)
          && (commit_log[commit_log.size()-1] == db_commit(
        0, 0, MERGE_DOORBELLS)), $sformatf(
        "%0d commits for %0d doorbells, newest not last", commit_log.size(), MERGE_DOORBELLS));
    foreach (commit_log[i]) begin
      check(
          (commit_log[i].gq == 0) && !commit_log[i].is_cq
            && (commit_log[i].value != QPTR_W'(MERGE_DOORBELLS - 1))
            && ((i == 0) || (commit_log[i].value > commit_log[i-1].value)),
          $sformatf("commit %0d value %0d out of order or not merged", i, commit_log[i].value));
    end
    commit_log.delete();
    bar_write(cq_doorbell(0), 32'd3, 4'hF, RESP_OKAY);
    idle(10);
    expected = '{db_commit(1, 0, 3)};
    expect_commits(expected);

    $display("[%0d] one doorbell write and one read accepted per cycle", cycle);
    b_log.delete();
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_awaddr  <= sq_doorbell(0);
    s_axil_wstrb   <= 4'hF;
    first_cycle = -1;
    for (int value = 1; value <= BURST_WRITES; value++) begin
      s_axil_wdata <= 32'(value);
      do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
      if (first_cycle < 0) first_cycle = cycle;
    end
    last_cycle = cycle;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    check(last_cycle - first_cycle == BURST_WRITES - 1, $sformatf(
          "%0d writes took %0d cycles", BURST_WRITES, last_cycle - first_cycle + 1));
    wait_responses(BURST_WRITES);
    idle(10);
    check((commit_log.size() > 0) && (commit_log[commit_log.size()-1] == db_commit(
          0, 0, BURST_WRITES)), "newest value of the write burst is not the last commit");
    commit_log.delete();
    read_count = 0;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= VS;
    for (int sent = 0; sent < BURST_READS; sent++) begin
      do begin
        @(posedge clk);
        if (s_axil_rvalid) begin
          read_count++;
          check(s_axil_rdata == EXPECT_VS, "burst read returned the wrong data");
        end
      end while (!s_axil_arready);
      if (sent == 0) first_cycle = cycle;
    end
    last_cycle = cycle;
    s_axil_arvalid <= 1'b0;
    check(last_cycle - first_cycle == BURST_READS - 1, $sformatf(
          "%0d reads took %0d cycles", BURST_READS, last_cycle - first_cycle + 1));
    while (read_count < BURST_READS) begin
      @(posedge clk);
      if (s_axil_rvalid) read_count++;
      check(cycle - last_cycle < WAIT_LIMIT, "burst read responses missing");
      if (cycle - last_cycle >= WAIT_LIMIT) break;
    end

    $display("[%0d] doorbell written in the drain cycle of its entry", cycle);
    for (int gap = 0; gap <= 8; gap++) begin
      value_a = 32'(1 + gap);
      value_b = 32'(20 + gap);
      hits_before = race_hits;
      b_log.delete();
      bar_post_aligned(sq_doorbell(0), value_a);
      idle(gap);
      bar_post_aligned(sq_doorbell(0), value_b);
      wait_responses(2);
      idle(20);
      if (race_hits != hits_before) begin
        expected = '{db_commit(0, 0, value_a), db_commit(0, 0, value_b)};
        expect_commits(expected);
      end else begin
        check(
            (commit_log.size() >= 1) && (commit_log.size() <= 2)
              && (commit_log[commit_log.size()-1] == db_commit(
            0, 0, value_b)) && ((commit_log.size() == 1) || (commit_log[0] == db_commit(
            0, 0, value_a))), $sformatf("gap %0d: the newest value is not the last commit", gap));
        commit_log.delete();
      end
    end
    check(race_hits > 0, "no doorbell landed in the drain cycle of its entry");

    $display("[%0d] doorbell errors", cycle);
    bar_write(sq_doorbell(200), 32'd1, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_RANGE, QID_W'(200), 32'd1, 1'b1);
    bar_write(sq_doorbell(IOQ_PER_FUNC + 1), 32'd1, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_RANGE, QID_W'(IOQ_PER_FUNC + 1), 32'd1, 1'b1);
    bar_write(sq_doorbell(3), 32'd1, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_DELETED, 3, 32'd1, 1'b1);
    bar_write(cq_doorbell(0), 32'(ADMIN_ACQS) + 1, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_VALUE, 0, 32'h8000_0000 | (32'(ADMIN_ACQS) + 1), 1'b1);
    bar_write(sq_doorbell(0), 32'h0001_0001, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_VALUE, 0, 32'h0001_0001, 1'b1);
    bar_write(sq_doorbell(0), 32'd2, 4'h3, RESP_SLVERR);
    expect_regs_record(ERR_BAR_ACCESS, 0, 32'h0, 1'b0);
    bar_write(14'h1002, 32'd2, 4'hF, RESP_SLVERR);
    idle(10);
    check(regs_rec_log.size() == 0, "misaligned write produced a record");
    expected = {};
    expect_commits(expected);

    $display("[%0d] firmware queue creation", cycle);
    fwc_call(FWC_CREATE_CQ, 1, 64'h3000_0000, 63, 1, 8'h03, 0, FWS_OK, data);
    expect_op(QOP_CREATE_CQ, 1, 64'h3000_0000, 63, 0, 1, 1'b1, 0);
    fwc_call(FWC_CREATE_SQ, 1, 64'h4000_0000, 63, 1, 8'h09, 0, FWS_OK, data);
    expect_op(QOP_CREATE_SQ, 1, 64'h4000_0000, 63, 1, 0, 1'b0, CLASS_MEDIUM);
    fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0800, 63, 2, 8'h03, 0, FWS_BAD_PARAM, data);
    fwc_call(FWC_CREATE_CQ, 0, 64'h3000_0000, 63, 0, 8'h03, 0, FWS_BAD_QID, data);
    fwc_call(FWC_CREATE_CQ, IOQ_PER_FUNC + 1, 64'h3000_0000, 63, 0, 8'h03, 0, FWS_BAD_QID, data);
    fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0000, 0, 2, 8'h03, 0, FWS_BAD_SIZE, data);
    fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0000, 63, QUEUES_PER_FUNC, 8'h03, 0, FWS_BAD_VECTOR, data);
    fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0000, 63, 2, 8'h02, 0, FWS_BAD_PARAM, data);
    fwc_call(FWC_CREATE_CQ, 1, 64'h3100_0000, 63, 1, 8'h03, 0, FWS_QUEUE_EXISTS, data);
    expect_op(QOP_CREATE_CQ, 1, 64'h3100_0000, 63, 0, 1, 1'b1, 0);
    fwc_call(FWC_CREATE_SQ, 2, 64'h4100_0000, 63, 5, 8'h01, 0, FWS_CQ_ABSENT, data);
    expect_op(QOP_CREATE_SQ, 2, 64'h4100_0000, 63, 5, 0, 1'b0, 0);
    check(op_log.size() == 0, "rejected firmware request reached the context store");
    fwc_call(mbo_fwc_op_e'(4'd15), 0, 0, 0, 0, 0, 0, FWS_BAD_OP, data);
    cfg_log.delete();
    fwc_call(FWC_SET_OPCODE, 0, 0, 0, 32'h0101, 0, 32'h0000_0005, FWS_OK, data);
    idle(1);
    check(
        (cfg_log.size() == 1) && (cfg_log[0].target == CFG_OPCODE_ADMIN)
          && (cfg_log[0].index == 9'd1) && (cfg_log[0].data == 32'h5),
        "SET_OPCODE broadcast missing or wrong");
    fwc_call(FWC_READ_STATUS, 0, 0, 0, 32'(STAT_IO_TAGS_FREE), 0, 0, FWS_OK, data);
    check(data == 32'(IO_TAGS), $sformatf("free I/O tags %0d", data));
    fwc_call(FWC_READ_STATUS, 0, 0, 0, 32'(STAT_ADMIN_TAGS_FREE), 0, 0, FWS_OK, data);
    check(data == 32'(admin_tags_of(NUM_FUNCS) / NUM_FUNCS), $sformatf("free admin tags %0d", data
          ));
    bar_write(sq_doorbell(1), 32'd9, 4'hF, RESP_OKAY);
    idle(10);
    expected = '{db_commit(0, 1, 9)};
    expect_commits(expected);

    $display("[%0d] disable deletes every queue", cycle);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    expect_deletes(0, 2, 2);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      check(!model_sq_valid[q] && !model_cq_valid[q], $sformatf("queue %0d left after disable", q));
    end
    check((fn_state[0].epoch == 4'd1) && !fn_state[0].ready && !fn_state[0].disabling,
          "function state after disable");
    bar_write(sq_doorbell(0), 32'd1, 4'hF, RESP_OKAY);
    expect_regs_record(ERR_DB_DELETED, 0, 32'd1, 1'b1);
    fwc_call(FWC_CREATE_CQ, 1, 64'h3000_0000, 63, 1, 8'h03, 0, FWS_NOT_READY, data);
    check(op_log.size() == 0, "create for a disabled function reached the context store");

    $display("[%0d] failed enable with MPS=5", cycle);
    bar_write(CC, CC_ENABLE_MPS5, 4'hF, RESP_OKAY);
    wait_csts(CSTS_CFS);
    expect_ctrl_record(EVT_ENABLE_FAILED);
    check(op_log.size() == 0, "failed enable created a queue");
    check(!fn_state[0].ready, "function ready after a failed enable");
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);

    $display("[%0d] disable deletes queues spread over the search groups, lowest first", cycle);
    if (IOQ_PER_FUNC > 16) spread_qid = {IOQ_PER_FUNC, 16, 2, 15, 65};
    else spread_qid = {IOQ_PER_FUNC, 2, 5};
    enable_function(0);
    op_log.delete();
    foreach (spread_qid[i]) begin
      fwc_call(FWC_CREATE_CQ, spread_qid[i], 64'h3000_0000 + 64'(i * 4096), 63, 1, 8'h03, 0, FWS_OK,
               data);
      fwc_call(FWC_CREATE_SQ, spread_qid[i], 64'h4000_0000 + 64'(i * 4096), 63, spread_qid[i],
               8'h01, 0, FWS_OK, data);
    end
    op_log.delete();
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    expect_deletes(0, spread_qid.size() + 1, spread_qid.size() + 1);

    $display("[%0d] disable waits for every idle input, released in different orders", cycle);
    // Release the inputs in a different order every round, each input last in one round
    for (int round = 0; round < IDLE_INPUTS; round++) begin
      order.delete();
      for (int i = 0; i < IDLE_INPUTS; i++) begin
        if (i != round) order.push_back(i);
      end
      if (round % 2 == 1) order.reverse();
      else if (round > 0) order.shuffle();
      order.push_back(round);
      enable_function(0);
      create_io_pair(0);
      epoch_before = fn_state[0].epoch;
      set_all_idle(0, 1'b0);
      bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
      idle(4);
      check(
          fn_state[0].disabling && !fn_state[0].ready && (fn_state[0].epoch == epoch_before + 4'd1),
          $sformatf("round %0d: disable did not start with one epoch step", round));
      fwc_call(FWC_READ_STATUS, 0, 0, 0, 32'(STAT_FN_STATE), 0, 0, FWS_OK, data);
      check(data[STATE_DISABLING] && !data[0] && (data[7:4] == epoch_before + 4'd1), $sformatf(
            "round %0d: function state word 0x%08h during disable", round, data));
      foreach (order[i]) begin
        idle(30);
        check((op_log.size() == 0) && (ctrl_rec_log.size() == 0), $sformatf(
              "round %0d: disable went on with %0d idle inputs still low", round, IDLE_INPUTS - i));
        expect_read(CSTS, CSTS_RDY, RESP_OKAY);
        set_idle(order[i], 0, 1'b1);
      end
      wait_csts(32'h0);
      expect_ctrl_record(EVT_DISABLED);
      expect_deletes(0, 2, 2);
      check(!fn_state[0].disabling && (fn_state[0].epoch == epoch_before + 4'd1), $sformatf(
            "round %0d: function state after the disable", round));
    end

    $display("[%0d] enable written during a disable takes effect after it", cycle);
    enable_function(0);
    set_all_idle(0, 1'b0);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    idle(10);
    bar_write(CC, CC_ENABLE, 4'hF, RESP_OKAY);
    idle(60);
    check((op_log.size() == 0) && (ctrl_rec_log.size() == 0),
          "enable acted before the disable finished");
    expect_read(CSTS, CSTS_RDY, RESP_OKAY);
    set_all_idle(0, 1'b1);
    expect_ctrl_record(EVT_DISABLED);
    expect_ctrl_record(EVT_ENABLED);
    wait_csts(CSTS_RDY);
    expect_op(QOP_DELETE_SQ, 0, 0, 0, 0, 0, 1'b0, 0);
    expect_op(QOP_DELETE_CQ, 0, 0, 0, 0, 0, 1'b0, 0);
    expect_op(QOP_CREATE_CQ, 0, ADMIN_ACQ, QPTR_W'(ADMIN_ACQS), 0, 0, 1'b1, 0);
    expect_op(QOP_CREATE_SQ, 0, ADMIN_ASQ, QPTR_W'(ADMIN_ASQS), 0, 0, 1'b0, CLASS_URGENT);
    check(fn_state[0].ready && !fn_state[0].disabling, "function not ready after the late enable");

    $display("[%0d] shutdown waits for the firmware acknowledgement", cycle);
    fwc_call(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, 0, FWS_NOT_READY, data);
    for (int i = 0; i < 3; i++) set_idle(i, 0, 1'b0);
    bar_write(CC, CC_SHUTDOWN, 4'hF, RESP_OKAY);
    wait_csts(CSTS_RDY | CSTS_SHST_BUSY);
    expect_ctrl_record(EVT_SHUTDOWN_REQ, 0, 1);
    check(fn_state[0].quiesce && fn_state[0].ready, "function not quiesced during shutdown");
    idle(60);
    expect_read(CSTS, CSTS_RDY | CSTS_SHST_BUSY, RESP_OKAY);
    cpl_idle[0] <= 1'b0;
    fwc_call(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, 0, FWS_OK, data);
    idle(60);
    expect_read(CSTS, CSTS_RDY | CSTS_SHST_BUSY, RESP_OKAY);
    cpl_idle[0]  <= 1'b1;
    intr_idle[0] <= 1'b0;
    idle(60);
    expect_read(CSTS, CSTS_RDY | CSTS_SHST_BUSY, RESP_OKAY);
    check(ctrl_rec_log.size() == 0, "shutdown finished with an interrupt write in progress");
    intr_idle[0] <= 1'b1;
    wait_csts(CSTS_RDY | CSTS_SHST_DONE);
    expect_ctrl_record(EVT_SHUTDOWN_DONE);
    fwc_call(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, 0, FWS_NOT_READY, data);
    check(op_log.size() == 0, "shutdown deleted a queue");
    set_all_idle(0, 1'b1);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    expect_deletes(0, 1, 1);

    $display("[%0d] abrupt shutdown", cycle);
    enable_function(0);
    bar_write(CC, CC_ABRUPT, 4'hF, RESP_OKAY);
    wait_csts(CSTS_RDY | CSTS_SHST_BUSY);
    expect_ctrl_record(EVT_SHUTDOWN_REQ, 0, 2);
    idle(40);
    expect_read(CSTS, CSTS_RDY | CSTS_SHST_BUSY, RESP_OKAY);
    fwc_call(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, 0, FWS_OK, data);
    wait_csts(CSTS_RDY | CSTS_SHST_DONE);
    expect_ctrl_record(EVT_SHUTDOWN_DONE);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    expect_deletes(0, 1, 1);

    $display("[%0d] disable before the shutdown acknowledgement", cycle);
    enable_function(0);
    bar_write(CC, CC_SHUTDOWN, 4'hF, RESP_OKAY);
    wait_csts(CSTS_RDY | CSTS_SHST_BUSY);
    expect_ctrl_record(EVT_SHUTDOWN_REQ, 0, 1);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    expect_deletes(0, 1, 1);
    fwc_call(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, 0, FWS_NOT_READY, data);

    $display("[%0d] coalescing and tick decode", cycle);
    fwc_fn = FN_W'(NUM_FUNCS - 1);
    cfg_log.delete();
    fwc_call(FWC_SET_COALESCE, 0, 0, 0, 32'h0000, 0, 32'h0000_5A3C, FWS_OK, data);
    fwc_call(FWC_SET_COALESCE, 0, 0, 0, 32'h8000 | QUEUES_PER_FUNC - 1, 0, 32'h0001_0000, FWS_OK,
             data);
    fwc_call(FWC_SET_COALESCE, 0, 0, 0, 32'h8000 | QUEUES_PER_FUNC, 0, 32'h0001_0000,
             FWS_BAD_VECTOR, data);
    fwc_call(FWC_SET_COALESCE, 0, 0, 0, QUEUES_PER_FUNC, 0, 32'h0000_0102, FWS_OK, data);
    fwc_call(FWC_SET_TICK, 0, 0, 0, 0, 0, 32'hAB12_3456, FWS_OK, data);
    idle(1);
    check(cfg_log.size() == 4, $sformatf("%0d configuration writes, expected 4", cfg_log.size()));
    if (cfg_log.size() == 4) begin
      check(
          (cfg_log[0].target == CFG_COALESCE_FN) && (cfg_log[0].fn == fwc_fn)
              && (cfg_log[0].data[15:0] == 16'h5A3C),
          "function coalescing write wrong");
      check(
          (cfg_log[1].target == CFG_COALESCE) && (cfg_log[1].fn == fwc_fn)
              && (cfg_log[1].index == 9'(QUEUES_PER_FUNC - 1)) && cfg_log[1].data[16],
          "vector coalescing write wrong");
      check((cfg_log[2].target == CFG_COALESCE_FN) && (cfg_log[2].data[15:0] == 16'h0102),
            "function coalescing write with a large aux wrong");
      check((cfg_log[3].target == CFG_TICK) && (cfg_log[3].data[23:0] == 24'h12_3456),
            "tick write wrong");
    end
    fwc_fn = '0;

    $display("[%0d] NSSR is not supported", cycle);
    enable_function(0);
    epoch_before = fn_state[0].epoch;
    expect_read(CAP_HI, EXPECT_CAP_HI, RESP_OKAY);
    bar_write(NSSR, NSSR_RESET_VALUE, 4'hF, RESP_OKAY);
    bar_write(NSSR, 32'hFFFF_FFFF, 4'hF, RESP_OKAY);
    expect_read(NSSR, 32'h0, RESP_OKAY);
    idle(40);
    expect_read(CSTS, CSTS_RDY, RESP_OKAY);
    expect_read(CC, CC_ENABLE, RESP_OKAY);
    check(
        (op_log.size() == 0) && (ctrl_rec_log.size() == 0) && fn_state[0].ready
            && (fn_state[0].epoch == epoch_before),
        "NSSR write reset the controller");

    $display("[%0d] controller events held while the stream stalls", cycle);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED);
    op_log.delete();
    ctrl_err_ready <= 1'b0;
    for (int n = 0; n < EVENT_ROUNDS; n++) begin
      bar_write(CC, CC_ENABLE_MPS5, 4'hF, RESP_OKAY);
      bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    end
    idle(600);
    check(ctrl_rec_log.size() == 0, "controller event delivered while the stream stalled");
    ctrl_err_ready <= 1'b1;
    for (int n = 0; n < EVENT_ROUNDS; n++) begin
      expect_ctrl_record(EVT_ENABLE_FAILED);
      expect_ctrl_record(EVT_DISABLED);
    end
    wait_csts(32'h0);
    check(op_log.size() == 0, "failed enable created a queue");

    $display("[%0d] register block drops reach the overflow count", cycle);
    regs_rec_log.delete();
    regs_err_ready <= 1'b0;
    drops_before = regs_drops;
    for (int n = 0; n < DROP_WRITES; n++) begin
      bar_write(sq_doorbell(200), 32'(n), 4'hF, RESP_OKAY);
    end
    idle(20);
    check(regs_rec_log.size() == 0, "record delivered while the stream stalled");
    regs_err_ready <= 1'b1;
    idle(40);
    delivered = regs_rec_log.size();
    dropped   = regs_drops - drops_before;
    check((delivered + dropped == DROP_WRITES) && (dropped > 0) && (delivered > 0), $sformatf(
          "%0d records delivered and %0d drops reported for %0d errors",
          delivered,
          dropped,
          DROP_WRITES
          ));
    for (int n = 0; n < delivered; n++) begin
      expect_regs_record(ERR_DB_RANGE, QID_W'(200), 32'(n), 1'b1);
    end

    $display("[%0d] function-level reset", cycle);
    target = NUM_FUNCS - 1;
    if (target != 0) enable_function(0);
    enable_function(target);
    create_io_pair(target);
    bar_write(INTMS, 32'h0000_0001, 4'hF, RESP_OKAY);
    bar_write_log.delete();
    flr_done_log.delete();
    set_all_idle(target, 1'b0);
    pulse_flr(target);
    idle(4);
    check(fn_state[target].resetting && fn_state[target].disabling && !fn_state[target].ready,
          "reset did not start");
    fwc_fn = FN_W'(target);
    fwc_call(FWC_READ_STATUS, 0, 0, 0, 32'(STAT_FN_STATE), 0, 0, FWS_OK, data);
    check(data[STATE_RESETTING] && data[STATE_DISABLING], $sformatf(
          "function state word 0x%08h during reset", data));
    fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0000, 63, 1, 8'h03, 0, FWS_NOT_READY, data);
    fwc_fn = '0;
    pulse_flr(target);
    expect_read(CAP_LO, EXPECT_CAP_LO, RESP_OKAY);
    expect_read(CAP_HI, EXPECT_CAP_HI, RESP_OKAY);
    expect_read(VS, EXPECT_VS, RESP_OKAY);
    expect_read(CC, 32'h0, RESP_OKAY);
    expect_read(CSTS, 32'h0, RESP_OKAY);
    expect_read(AQA, 32'h0, RESP_OKAY);
    expect_read(ASQ_LO, 32'h0, RESP_OKAY);
    expect_read(ASQ_HI, 32'h0, RESP_OKAY);
    expect_read(ACQ_LO, 32'h0, RESP_OKAY);
    expect_read(ACQ_HI, 32'h0, RESP_OKAY);
    expect_read(INTMS, 32'h0, RESP_OKAY);
    expect_read(MSIX_ENTRY_0, 32'h0, RESP_OKAY);
    expect_read(MSIX_CONTROL_0, 32'h1, RESP_OKAY);
    expect_read(MSIX_PBA_0, 32'h0, RESP_OKAY);
    bar_write(AQA, 32'h0007_0007, 4'hF, RESP_OKAY);
    bar_write(CC, CC_ENABLE, 4'hF, RESP_OKAY);
    bar_write(INTMS, 32'h0000_0001, 4'hF, RESP_OKAY);
    bar_write(sq_doorbell(1), 32'd1, 4'hF, RESP_OKAY);
    bar_write(sq_doorbell(200), 32'd1, 4'hF, RESP_OKAY);
    expect_read(AQA, 32'h0, RESP_OKAY);
    expect_read(CC, 32'h0, RESP_OKAY);
    idle(40);
    check(bar_write_log.size() == 0, "write to a resetting function reached the interrupt block");
    check(commit_log.size() == 0, "doorbell of a resetting function committed");
    check(regs_rec_log.size() == 0, "write to a resetting function produced a record");
    check((op_log.size() == 0) && (ctrl_rec_log.size() == 0) && (flr_done_log.size() == 0),
          "reset finished before its function was idle");
    if (target != 0) begin
      bar_fn = '0;
      expect_read(CSTS, CSTS_RDY, RESP_OKAY);
      expect_read(AQA, {4'd0, ADMIN_ACQS, 4'd0, ADMIN_ASQS}, RESP_OKAY);
      check(fn_state[0].ready && !fn_state[0].disabling, "reset reached another function");
      bar_fn = FN_W'(target);
    end
    set_all_idle(target, 1'b1);
    wait_flr_done(1);
    if ((ctrl_rec_log.size() > 0) && (ctrl_rec_log[0].code == EVT_DISABLED)) begin
      expect_ctrl_record(EVT_DISABLED, target);
    end
    expect_ctrl_record(EVT_FLR_DONE, target);
    idle(20);
    check((flr_done_log.size() == 1) && (flr_done_log[0] == target), $sformatf(
          "%0d reset completions, expected one for function %0d", flr_done_log.size(), target));
    expect_deletes(target, 2, 2);
    check(!fn_state[target].resetting && !fn_state[target].disabling && !fn_state[target].ready,
          "function state after the reset");
    expect_read(CSTS, 32'h0, RESP_OKAY);
    expect_read(CC, 32'h0, RESP_OKAY);
    bar_write(AQA, 32'h0007_0007, 4'hF, RESP_OKAY);
    expect_read(AQA, 32'h0007_0007, RESP_OKAY);
    if (target != 0) begin
      check(fn_state[0].ready, "function 0 lost its ready state");
    end

    $display("[%0d] reset of a disabled function", cycle);
    flr_done_log.delete();
    pulse_flr(target);
    wait_flr_done(1);
    expect_ctrl_record(EVT_FLR_DONE, target);
    check(op_log.size() == 0, "reset of a disabled function issued a queue op");
    expect_read(AQA, 32'h0, RESP_OKAY);
    enable_function(target);
    bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
    wait_csts(32'h0);
    expect_ctrl_record(EVT_DISABLED, target);
    expect_deletes(target, 1, 1);
    if (target != 0) begin
      bar_fn = '0;
      bar_write(CC, CC_ENTRY_SIZES, 4'hF, RESP_OKAY);
      wait_csts(32'h0);
      expect_ctrl_record(EVT_DISABLED);
      expect_deletes(0, 1, 1);
    end
    bar_fn = '0;

    $display("[%0d] reset requested during an enable", cycle);
    for (int delay = 0; delay < 12; delay += 3) begin
      int    creates;
      int    deletes;
      string outcome;
      bar_fn = FN_W'(target);
      op_log.delete();
      flr_done_log.delete();
      bar_write(AQA, {4'd0, ADMIN_ACQS, 4'd0, ADMIN_ASQS}, 4'hF, RESP_OKAY);
      bar_write(CC, CC_ENABLE, 4'hF, RESP_OKAY);
      idle(delay);
      pulse_flr(target);
      wait_flr_done(1);
      outcome = ((ctrl_rec_log.size() > 0) && (ctrl_rec_log[0].code == EVT_ENABLED)) ? "finished"
          : "was cut short";
      $display("[%0d] delay %0d: enable %s before the reset", cycle, delay, outcome);
      if ((ctrl_rec_log.size() > 0) && (ctrl_rec_log[0].code == EVT_ENABLED)) begin
        expect_ctrl_record(EVT_ENABLED, target);
      end
      if ((ctrl_rec_log.size() > 0) && (ctrl_rec_log[0].code == EVT_DISABLED)) begin
        expect_ctrl_record(EVT_DISABLED, target);
      end
      expect_ctrl_record(EVT_FLR_DONE, target);
      creates = 0;
      deletes = 0;
      foreach (op_log[i]) begin
        if ((op_log[i].op == QOP_CREATE_SQ) || (op_log[i].op == QOP_CREATE_CQ)) creates++;
        else deletes++;
      end
      op_log.delete();
      check(creates == deletes, $sformatf(
            "delay %0d: %0d creates and %0d deletes around the reset", delay, creates, deletes));
      for (int q = target * QUEUES_PER_FUNC; q < (target + 1) * QUEUES_PER_FUNC; q++) begin
        check(!model_sq_valid[q] && !model_cq_valid[q], $sformatf(
              "delay %0d: queue %0d left after the reset", delay, q));
      end
      expect_read(CSTS, 32'h0, RESP_OKAY);
      expect_read(CC, 32'h0, RESP_OKAY);
      check(!fn_state[target].ready && !fn_state[target].resetting, $sformatf(
            "delay %0d: function state after the reset", delay));
    end
    // Sweep the doorbell across the queue change so that one lookup meets the qinfo pulse of
    // another queue. A valid doorbell to a live queue must still give exactly one commit.
    $display("[%0d] doorbells while another queue is created and deleted", cycle);
    bar_fn = '0;
    fwc_fn = '0;
    enable_function(0);
    idle(10);
    commit_log.delete();
    for (int step = 0; step < QINFO_SWEEP; step++) begin
      int value;
      value = 1 + step % int'(ADMIN_ASQS);
      fork
        if (step % 2 == 0) begin
          fwc_call(FWC_CREATE_CQ, 2, 64'h3000_0000, 63, 2, 8'h03, 0, FWS_OK, data);
        end else begin
          fwc_call(FWC_DELETE_CQ, 2, 64'h0, 0, 0, 8'h00, 0, FWS_OK, data);
        end
        begin
          idle(step / 2);
          bar_write(sq_doorbell(0), 32'(value), 4'hF, RESP_OKAY);
        end
      join
      idle(20);
      expected.delete();
      expected.push_back(db_commit(0, 0, value));
      expect_commits(expected);
    end
    op_log.delete();

    // Sweep an unchanged tail doorbell across the delete of an empty SQ
    // At one spacing the delete clears the entry in the cycle its drain is picked. Either the
    // doorbell is dropped with ERR_DB_DELETED, or it was taken before the delete and at most
    // commits the unchanged tail. The bus timing is random, so the sweep is repeated until that
    // spacing is met.
    $display("[%0d] unchanged tail doorbells across the delete of an empty SQ", cycle);
    for (int pass = 0; pass < DELETE_SWEEP_PASSES && wiped_drains == 0; pass++) begin
      for (int spacing = DELETE_SWEEP_FIRST; spacing <= DELETE_SWEEP_LAST; spacing++) begin
        int deleted_records;
        int wiped_before;
        create_io_pair(0);
        idle(10);
        commit_log.delete();
        regs_rec_log.delete();
        wiped_before = wiped_drains;
        fork
          begin
            if (spacing < 0) idle(-spacing);
            fwc_call(FWC_DELETE_SQ, 1, 64'h0, 0, 0, 8'h00, 0, FWS_OK, data);
          end
          begin
            if (spacing > 0) idle(spacing);
            bar_write(sq_doorbell(1), 32'd0, 4'hF, RESP_OKAY);
          end
        join
        idle(20);
        deleted_records = 0;
        foreach (regs_rec_log[i]) begin
          check(regs_rec_log[i].code == ERR_DB_DELETED && regs_rec_log[i].qid == QID_W'(1),
                $sformatf("spacing %0d: record code 0x%02h qid %0d", spacing, regs_rec_log[i].code,
                          regs_rec_log[i].qid));
          deleted_records++;
        end
        foreach (commit_log[i]) begin
          check(commit_log[i] == db_commit(0, 1, 0), $sformatf(
                "spacing %0d: commit cq %0d gq %0d value %0d", spacing, commit_log[i].is_cq,
                commit_log[i].gq, commit_log[i].value));
        end
        if (wiped_drains != wiped_before) begin
          $display("[%0d] spacing %0d: drain met the delete, %0d records and %0d commits", cycle,
                   spacing, deleted_records, commit_log.size());
        end
        check(deleted_records + commit_log.size() <= 1, $sformatf(
              "spacing %0d: %0d records and %0d commits for one doorbell", spacing, deleted_records,
              commit_log.size()));
        commit_log.delete();
        regs_rec_log.delete();
        fwc_call(FWC_DELETE_CQ, 1, 64'h0, 0, 0, 8'h00, 0, FWS_OK, data);
        idle(10);
        op_log.delete();
      end
    end
    $display("[%0d] %0d drains met a delete of their entry", cycle, wiped_drains);
    check(wiped_drains > 0, "no delete cleared an entry whose drain was picked");

    bar_fn = '0;
    idle(10);
    check(regs_rec_log.size() == 0, $sformatf("%0d unexpected doorbell records", regs_rec_log.size()
          ));
    check(ctrl_rec_log.size() == 0, $sformatf(
          "%0d unexpected controller events", ctrl_rec_log.size()));
    $display("[%0d] drain-cycle doorbells seen %0d times", cycle, race_hits);
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", NAME, errors);
    end
    $display("PASS %s", NAME);
    $finish;
  end

  tb_mbo_watchdog #(
      .BENCH (NAME),
      .CYCLES(TIMEOUT_CYCLES)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
