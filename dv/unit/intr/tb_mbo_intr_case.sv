// Interrupt block test case

module tb_mbo_intr_case
  import mbo_pkg::*;
#(
    parameter int    NUM_FUNCS    = PF_FUNCS,
    parameter int    IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter string NAME         = "pf"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int QPF = IOQ_PER_FUNC + 1;
  localparam int FN = (NUM_FUNCS > 1) ? 3 : 0;
  localparam int OTHER_FN = (NUM_FUNCS > 1) ? 5 : 0;
  localparam int LOCAL = 2;
  localparam int HIGH_LOCAL = QPF - 1;
  localparam int QUIET_CYCLES = 60;
  localparam int W_LEAD_LIMIT = 8;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    logic [31:0]        data;
    logic [FN_W-1:0]    fn;
  } message_t;

  typedef struct {
    logic [HID_W-1:0]   id;
    logic [HADDR_W-1:0] addr;
    logic [HLEN_W-1:0]  len;
  } read_t;

  // Interrupt block ports
  logic                           bar_valid;
  logic                           bar_ready;
  mbo_bar_req_t                   bar_req;
  logic                           bar_rsp_valid;
  logic          [BAR_DATA_W-1:0] bar_rdata;
  logic                           cqe_valid;
  logic                           cqe_ready;
  mbo_cqe_done_t                  cqe;
  logic                           intr_aw_valid;
  logic                           intr_aw_ready;
  mbo_ax_t                        intr_aw;
  logic                           intr_w_valid;
  logic                           intr_w_ready;
  mbo_w_t                         intr_w;
  logic                           intr_b_valid;
  mbo_b_t                         intr_b;
  logic          [ MAX_FUNCS-1:0] msix_en;
  logic          [ MAX_FUNCS-1:0] msix_fn_mask;
  logic          [ MAX_FUNCS-1:0] intr_idle;
  mbo_fn_state_t [ MAX_FUNCS-1:0] fn_state;
  logic                           cfg_wr_valid;
  mbo_cfg_wr_t                    cfg_wr;
  logic                           intr_err_valid;
  mbo_err_rec_t                   intr_err_record;

  // Host port ports
  logic                           rd_ar_valid;
  logic                           rd_ar_ready;
  mbo_ax_t                        rd_ar;
  logic                           rd_r_valid;
  mbo_r_t                         rd_r;
  logic                           fetch_r_valid;
  mbo_r_t                         fetch_r;
  logic                           walk_r_valid;
  mbo_r_t                         walk_r;
  logic                           wr_b_valid;
  mbo_b_t                         wr_b;
  logic                           cpl_b_valid;
  mbo_b_t                         cpl_b;
  logic                           unused_ready;
  logic          [           4:0] unused_readies;
  logic                           m_axi_awvalid;
  logic          [     HID_W-1:0] m_axi_awid;
  logic          [   HADDR_W-1:0] m_axi_awaddr;
  logic          [    HLEN_W-1:0] m_axi_awlen;
  logic          [           2:0] m_axi_awsize;
  logic          [           1:0] m_axi_awburst;
  logic          [      FN_W-1:0] m_axi_awuser;
  logic                           m_axi_wvalid;
  logic          [   HDATA_W-1:0] m_axi_wdata;
  logic          [   HSTRB_W-1:0] m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_bvalid;
  logic                           m_axi_bready;
  logic          [     HID_W-1:0] m_axi_bid;
  logic          [           1:0] m_axi_bresp;
  logic                           m_axi_arvalid;
  logic          [     HID_W-1:0] m_axi_arid;
  logic          [   HADDR_W-1:0] m_axi_araddr;
  logic          [    HLEN_W-1:0] m_axi_arlen;
  logic          [           2:0] m_axi_arsize;
  logic          [           1:0] m_axi_arburst;
  logic          [      FN_W-1:0] m_axi_aruser;
  logic                           m_axi_rvalid;
  logic                           m_axi_rready;
  logic          [     HID_W-1:0] m_axi_rid;
  logic          [   HDATA_W-1:0] m_axi_rdata;
  logic          [           1:0] m_axi_rresp;
  logic                           m_axi_rlast;
  logic          [ MAX_FUNCS-1:0] bus_master_en;
  logic          [ MAX_FUNCS-1:0] hport_idle;
  logic                           hport_err_valid;
  mbo_err_rec_t                   hport_err_record;

  // Message seen at the host with the cycle it arrived
  typedef struct {
    logic [31:0] data;
    longint      cycle;
  } arrival_t;

  // Bench state
  message_t                 messages      [$];
  arrival_t                 arrivals      [$];
  longint                   cycle;
  read_t                    host_reads    [$];
  mbo_r_t                   client_beats  [$];
  mbo_err_rec_t             records       [$];
  logic         [      1:0] next_bresp;
  logic         [HID_W-1:0] aw_ids        [$];
  message_t                 aw_pending    [$];
  mbo_w_t                   w_early       [$];
  int                       w_lead_max;
  logic                     host_aw_ready;
  bit                       aw_stall;
  int                       aw_stall_rate;

  mbo_intr #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_intr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_intr_bar_valid    (bar_valid),
      .intr_regs_bar_ready    (bar_ready),
      .regs_intr_bar          (bar_req),
      .intr_regs_bar_rsp_valid(bar_rsp_valid),
      .intr_regs_bar_rdata    (bar_rdata),
      .cpl_intr_cqe_valid     (cqe_valid),
      .intr_cpl_cqe_ready     (cqe_ready),
      .cpl_intr_cqe           (cqe),
      .intr_hport_aw_valid    (intr_aw_valid),
      .hport_intr_aw_ready    (intr_aw_ready),
      .intr_hport_aw          (intr_aw),
      .intr_hport_w_valid     (intr_w_valid),
      .hport_intr_w_ready     (intr_w_ready),
      .intr_hport_w           (intr_w),
      .hport_intr_b_valid     (intr_b_valid),
      .hport_intr_b           (intr_b),
      .cfg_msix_en            (msix_en),
      .cfg_msix_fn_mask       (msix_fn_mask),
      .ctrl_all_fn_state      (fn_state),
      .ctrl_all_cfg_wr_valid  (cfg_wr_valid),
      .ctrl_all_cfg_wr        (cfg_wr),
      .intr_ctrl_fn_idle      (intr_idle),
      .intr_err_valid         (intr_err_valid),
      .err_intr_ready         (1'b1),
      .intr_err_record        (intr_err_record)
  );

  mbo_host_port #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_host_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_hport_ar_valid(1'b0),
      .hport_fetch_ar_ready(unused_readies[0]),
      .fetch_hport_ar      ('0),
      .hport_fetch_r_valid (fetch_r_valid),
      .hport_fetch_r       (fetch_r),
      .walk_hport_ar_valid (1'b0),
      .hport_walk_ar_ready (unused_readies[1]),
      .walk_hport_ar       ('0),
      .hport_walk_r_valid  (walk_r_valid),
      .hport_walk_r        (walk_r),
      .rd_hport_ar_valid   (rd_ar_valid),
      .hport_rd_ar_ready   (rd_ar_ready),
      .rd_hport_ar         (rd_ar),
      .hport_rd_r_valid    (rd_r_valid),
      .hport_rd_r          (rd_r),
      .rd_hport_id_stopped ('0),
      .wr_hport_aw_valid   (1'b0),
      .hport_wr_aw_ready   (unused_readies[2]),
      .wr_hport_aw         ('0),
      .wr_hport_w_valid    (1'b0),
      .hport_wr_w_ready    (unused_readies[3]),
      .wr_hport_w          ('0),
      .hport_wr_b_valid    (wr_b_valid),
      .hport_wr_b          (wr_b),
      .cpl_hport_aw_valid  (1'b0),
      .hport_cpl_aw_ready  (unused_readies[4]),
      .cpl_hport_aw        ('0),
      .cpl_hport_w_valid   (1'b0),
      .hport_cpl_w_ready   (unused_ready),
      .cpl_hport_w         ('0),
      .hport_cpl_b_valid   (cpl_b_valid),
      .hport_cpl_b         (cpl_b),
      .intr_hport_aw_valid (intr_aw_valid),
      .hport_intr_aw_ready (intr_aw_ready),
      .intr_hport_aw       (intr_aw),
      .intr_hport_w_valid  (intr_w_valid),
      .hport_intr_w_ready  (intr_w_ready),
      .intr_hport_w        (intr_w),
      .hport_intr_b_valid  (intr_b_valid),
      .hport_intr_b        (intr_b),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (host_aw_ready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awuser        (m_axi_awuser),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (1'b1),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (1'b1),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_aruser        (m_axi_aruser),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .cfg_bus_master_en   (bus_master_en),
      .hport_ctrl_fn_idle  (hport_idle),
      .hport_err_valid     (hport_err_valid),
      .err_hport_ready     (1'b1),
      .hport_err_record    (hport_err_record)
  );

  function automatic logic [HDATA_W-1:0] line_data(input logic [HADDR_W-1:0] addr);
    logic [HDATA_W-1:0] data;
    for (int k = 0; k < HDATA_W / 32; k++) begin
      data[32*k+:32] = addr[31:0] ^ (32'h0101_0101 * 32'(k + 1));
    end
    return data;
  endfunction

  task automatic fail(input string message);
    $fatal(1, "FAIL tb_mbo_intr: %s: %s", NAME, message);
  endtask

  task automatic expect_equal(input string what, input logic [63:0] seen, input logic [63:0] want);
    if (seen !== want) begin
      fail($sformatf("%s: got %0h, expected %0h", what, seen, want));
    end
  endtask

  // Host: take writes, answer them, serve reads
  always @(negedge clk) begin
    if (rst_n) begin
      m_axi_bvalid <= 1'b0;
      m_axi_rvalid <= 1'b0;
      // Pair W beats with their AWs from earlier cycles
      // A beat can be taken before its AW is accepted, and the B follows both.
      if (aw_pending.size() > 0 && w_early.size() > 0) begin
        message_t message;
        mbo_w_t beat;
        int lane;
        message = aw_pending.pop_front();
        beat = w_early.pop_front();
        lane = int'(message.addr[4:2]);
        if (!beat.last || beat.strb != (HSTRB_W'(4'hF) << (4 * lane))) begin
          fail($sformatf("message strobes %08h for address %0h", beat.strb, message.addr));
        end
        message.data = beat.data[32*lane+:32];
        messages.push_back(message);
        arrivals.push_back('{data: message.data, cycle: cycle});
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= aw_ids.pop_front();
        m_axi_bresp <= next_bresp;
      end
      if (m_axi_awvalid && host_aw_ready) begin
        if (m_axi_awlen != 0 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) begin
          fail("message AW is not a single 32-byte INCR beat");
        end
        aw_ids.push_back(m_axi_awid);
        aw_pending.push_back('{addr: m_axi_awaddr, data: '0, fn: m_axi_awuser});
      end
      // Each message is one beat, so a beat is a burst
      if (m_axi_wvalid) begin
        int lead;
        lead = w_early.size() + 1 - aw_pending.size() - int'(m_axi_awvalid && !host_aw_ready);
        if (lead > w_lead_max) w_lead_max <= lead;
        if (lead > W_LEAD_LIMIT) begin
          fail($sformatf("W beat %0d bursts ahead of the AW offers, at most %0d allowed", lead,
                         W_LEAD_LIMIT));
        end
        w_early.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
      end
      if (m_axi_arvalid) begin
        host_reads.push_back('{id: m_axi_arid, addr: m_axi_araddr, len: m_axi_arlen});
      end else if (host_reads.size() > 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= host_reads[0].id;
        m_axi_rdata <= line_data(host_reads[0].addr);
        m_axi_rresp <= RESP_OKAY;
        m_axi_rlast <= host_reads[0].len == 0;
        if (host_reads[0].len == 0) begin
          void'(host_reads.pop_front());
        end else begin
          host_reads[0].len--;
          host_reads[0].addr += 32;
        end
      end
    end
  end

  // Collect client beats and records
  always @(negedge clk) begin
    if (rst_n) begin
      if (rd_r_valid) begin
        client_beats.push_back(rd_r);
      end
      if (intr_err_valid) begin
        records.push_back(intr_err_record);
      end
      if (hport_err_valid) begin
        records.push_back(hport_err_record);
      end
      if (fetch_r_valid || walk_r_valid || wr_b_valid || cpl_b_valid) begin
        fail("response routed to an idle client");
      end
    end
  end

  // Window access through the register block handshake
  task automatic bar_access(input logic write, input int fn, input int addr,
                            input logic [31:0] wdata, input logic [3:0] wstrb,
                            output logic [31:0] rdata);
    @(negedge clk);
    bar_valid = 1'b1;
    bar_req   = '{write: write, fn: FN_W'(fn), addr: BAR_ADDR_W'(addr), wdata: wdata, wstrb: wstrb};
    #1;
    while (!bar_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    bar_valid = 1'b0;
    while (!bar_rsp_valid) begin
      @(negedge clk);
    end
    rdata = bar_rdata;
  endtask

  task automatic bar_write(input int fn, input int addr, input logic [31:0] wdata,
                           input logic [3:0] wstrb);
    logic [31:0] ignored;
    bar_access(1'b1, fn, addr, wdata, wstrb, ignored);
  endtask

  task automatic bar_expect(input string what, input int fn, input int addr,
                            input logic [31:0] want);
    logic [31:0] rdata;
    bar_access(1'b0, fn, addr, '0, '0, rdata);
    expect_equal(what, 64'(rdata), 64'(want));
  endtask

  task automatic send_cqe(input int fn, input int local_vector, input logic ien);
    longint accepted;
    send_cqe_of(fn, 1, local_vector, ien, accepted);
  endtask

  // Send one acknowledged CQE of a CQ and return the cycle it was taken
  task automatic send_cqe_of(input int fn, input int cq, input int local_vector, input logic ien,
                             output longint accepted);
    @(negedge clk);
    cqe_valid = 1'b1;
    cqe = '{
        fn: FN_W'(fn),
        cq_gq: GQ_W'(fn * QPF + cq),
        vector: VEC_W'(fn * QPF + local_vector),
        ien: ien
    };
    #1;
    while (!cqe_ready) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    @(negedge clk);
    cqe_valid = 1'b0;
  endtask

  // Wait a while and check the messages that arrived
  task automatic expect_messages(input string what, input int count, input logic [63:0] addr,
                                 input logic [31:0] data, input int fn);
    repeat (QUIET_CYCLES) @(negedge clk);
    if (messages.size() != count) begin
      fail($sformatf("%s: %0d messages, expected %0d", what, messages.size(), count));
    end
    while (messages.size() > 0) begin
      message_t message;
      message = messages.pop_front();
      expect_equal({what, " address"}, message.addr, addr);
      expect_equal({what, " data"}, 64'(message.data), 64'(data));
      expect_equal({what, " function"}, 64'(message.fn), 64'(fn));
    end
  endtask

  task automatic expect_record(input string what, input logic [7:0] code, input int fn,
                               input logic [31:0] info);
    int hit;
    hit = -1;
    foreach (records[i]) begin
      if (hit < 0 && records[i].code == code && int'(records[i].fn) == fn
          && records[i].info == info && !records[i].tag_valid) begin
        hit = i;
      end
    end
    if (hit < 0) begin
      fail($sformatf("%s: no record code %0h fn %0d info %0h", what, code, fn, info));
    end
    records.delete(hit);
  endtask

  function automatic int entry(input int local_vector, input int dword);
    return 'h2000 + 16 * local_vector + 4 * dword;
  endfunction

  // Coalescing model: settings as firmware wrote them and the open window of each vector
  localparam int TICK = 600;
  localparam longint SLACK = 40;
  localparam int NV = NUM_FUNCS * QPF;
  localparam int THR_VECTOR = 3;
  localparam int SHARED_VECTOR = 4;
  localparam int TIME_VECTOR = 5;
  localparam int CD_VECTOR = 6;
  localparam int SCAN_GROUP_TB = 32;
  localparam int FAIRNESS_CYCLES = 20000;

  int     model_threshold[NUM_FUNCS];
  int     model_time     [NUM_FUNCS];
  bit     model_cd       [       NV];
  int     model_count    [       NV];
  longint model_first    [       NV];
  longint window_low     [       NV];
  longint window_high    [       NV];
  bit     window_open    [       NV];
  int     model_messages;

  function automatic logic [31:0] vector_data(input int v);
    return 32'hC0A1_0000 + 32'(v);
  endfunction

  function automatic logic [63:0] vector_address(input int v);
    return 64'h0000_0010_0000_0000 + 64'(16 * v);
  endfunction

  task automatic set_cfg(input logic [3:0] target, input int fn, input int index,
                         input logic [31:0] data);
    @(negedge clk);
    cfg_wr_valid = 1'b1;
    cfg_wr = '{target: target, fn: FN_W'(fn), index: 9'(index), data: data};
    @(negedge clk);
    cfg_wr_valid = 1'b0;
  endtask

  task automatic set_coalesce(input int fn, input int threshold, input int time_units);
    set_cfg(CFG_COALESCE_FN, fn, 0, {16'd0, 8'(time_units), 8'(threshold)});
    model_threshold[fn] = threshold;
    model_time[fn] = time_units;
  endtask

  task automatic set_cd(input int fn, input int local_vector, input bit cd);
    set_cfg(CFG_COALESCE, fn, local_vector, {15'd0, cd, 16'd0});
    model_cd[fn*QPF+local_vector] = cd;
  endtask

  // Point a vector at its own address and data, then unmask it
  task automatic program_vector(input int fn, input int local_vector);
    int v;
    v = fn * QPF + local_vector;
    bar_write(fn, entry(local_vector, 0), vector_address(v) [31:0], 4'b1111);
    bar_write(fn, entry(local_vector, 1), vector_address(v) [63:32], 4'b1111);
    bar_write(fn, entry(local_vector, 2), vector_data(v), 4'b1111);
    bar_write(fn, entry(local_vector, 3), 32'h0, 4'b1111);
  endtask

  // Predict when a counted CQE makes its vector due
  // The spec's rule: due at THR + 1 CQEs, or between TIME and TIME + 1 ticks after the first
  // uncounted one, and at once with THR and TIME zero, with CD, or on vector 0.
  function automatic void model_cqe(input int fn, input int local_vector, input longint at);
    int v;
    v = fn * QPF + local_vector;
    if ((model_threshold[fn] == 0 && model_time[fn] == 0) || model_cd[v] || local_vector == 0
        || model_count[v] == model_threshold[fn]) begin
      model_count[v] = 0;
      window_open[v] = 1;
      window_low[v]  = at;
      window_high[v] = at + SLACK;
      return;
    end
    if (model_count[v] == 0) begin
      model_first[v] = at;
      window_open[v] = 1;
      window_low[v]  = at + longint'(model_time[fn]) * TICK;
      window_high[v] = at + longint'(model_time[fn] + 1) * TICK + SLACK;
    end
    model_count[v]++;
  endfunction

  function automatic void model_drop(input int fn);
    for (int l = 0; l < QPF; l++) begin
      model_count[fn*QPF+l] = 0;
      window_open[fn*QPF+l] = 0;
    end
  endfunction

  task automatic counted_cqe(input int fn, input int cq, input int local_vector);
    longint accepted;
    send_cqe_of(fn, cq, local_vector, 1'b1, accepted);
    model_cqe(fn, local_vector, accepted);
  endtask

  // Match every message against the open window of its vector
  task automatic check_arrivals(input string what);
    while (arrivals.size() > 0) begin
      arrival_t arrival;
      int       v;
      arrival = arrivals.pop_front();
      v = int'(arrival.data - 32'hC0A1_0000);
      if (v < 0 || v >= NV) fail($sformatf("%s: message with data %08h", what, arrival.data));
      if (!window_open[v]) begin
        fail($sformatf(
             "%s: vector %0d message at cycle %0d with no due window", what, v, arrival.cycle));
      end
      if (arrival.cycle < window_low[v] || arrival.cycle > window_high[v]) begin
        fail($sformatf(
             "%s: vector %0d message at cycle %0d outside %0d to %0d",
             what,
             v,
             arrival.cycle,
             window_low[v],
             window_high[v]
             ));
      end
      window_open[v] = 0;
      model_count[v] = 0;
      model_messages++;
    end
    for (int v = 0; v < NV; v++) begin
      if (window_open[v] && cycle > window_high[v]) begin
        fail($sformatf("%s: vector %0d not sent by cycle %0d", what, v, window_high[v]));
      end
    end
  endtask

  // Wait while checking messages as they arrive
  task automatic watch(input string what, input longint cycles);
    for (longint i = 0; i < cycles; i++) begin
      @(negedge clk);
      check_arrivals(what);
    end
  endtask

  task automatic expect_pba(input string what, input int fn, input int local_vector, input bit set);
    logic [31:0] rdata;
    bar_access(1'b0, fn, 'h3000 + 4 * (local_vector / 32), '0, '0, rdata);
    if (rdata[local_vector%32] != set) begin
      fail($sformatf("%s: PBA bit of vector %0d is %0d", what, local_vector, !set));
    end
  endtask

  task automatic set_fn_state(input int fn, input bit disabling, input bit resetting);
    @(negedge clk);
    fn_state[fn].disabling = disabling;
    fn_state[fn].resetting = resetting;
    fn_state[fn].ready = !disabling && !resetting;
  endtask

  task automatic run_coalescing();
    int v;
    messages.delete();
    arrivals.delete();
    model_messages = 0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      model_threshold[f] = 0;
      model_time[f] = 0;
    end
    for (int i = 0; i < NV; i++) begin
      model_cd[i] = 0;
      model_count[i] = 0;
      window_open[i] = 0;
    end
    msix_en[FN] = 1'b1;
    set_cfg(CFG_TICK, 0, 0, 32'(TICK));
    for (int l = 0; l <= CD_VECTOR; l++) program_vector(FN, l);

    // Threshold on one vector fed by two CQs, and on two vectors fed in turn
    $display("tb_mbo_intr: %s: threshold of 4 CQEs with CQs sharing and not sharing vectors", NAME);
    set_coalesce(FN, 3, 40);
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 4; k++) counted_cqe(FN, 1 + k % 2, THR_VECTOR);
      watch("threshold shared", 3 * SLACK);
      for (int k = 0; k < 8; k++) counted_cqe(FN, 1 + k % 2, SHARED_VECTOR - k % 2);
      watch("threshold apart", 3 * SLACK);
    end
    if (model_messages != 9) fail($sformatf("%0d threshold messages, expected 9", model_messages));
    for (int k = 0; k < 3; k++) counted_cqe(FN, 1, THR_VECTOR);
    watch("three of four", 10 * SLACK);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("fourth", 3 * SLACK);

    // Time limit with the threshold out of reach
    $display("tb_mbo_intr: %s: time limit of 3 ticks of %0d cycles", NAME, TICK);
    set_coalesce(FN, 200, 3);
    counted_cqe(FN, 1, TIME_VECTOR);
    watch("time first", TICK / 2 + 17);
    counted_cqe(FN, 2, THR_VECTOR);
    watch("time second", TICK + 5);
    counted_cqe(FN, 1, TIME_VECTOR);
    watch("time window", 5 * TICK);
    if (model_messages != 12) fail($sformatf("%0d messages after the time test", model_messages));
    set_coalesce(FN, 200, 0);
    counted_cqe(FN, 1, TIME_VECTOR);
    watch("time zero", 2 * TICK);

    // CD and vector 0 skip coalescing
    $display("tb_mbo_intr: %s: CD bit and vector 0", NAME);
    set_coalesce(FN, 200, 30);
    set_cd(FN, CD_VECTOR, 1);
    for (int k = 0; k < 3; k++) begin
      counted_cqe(FN, 1, CD_VECTOR);
      watch("CD", 2 * SLACK);
      counted_cqe(FN, 1, 0);
      watch("vector 0", 2 * SLACK);
    end
    set_cd(FN, CD_VECTOR, 0);
    counted_cqe(FN, 1, CD_VECTOR);
    watch("CD cleared", 4 * SLACK);
    if (!window_open[FN*QPF+CD_VECTOR]) fail("CQE after CD cleared was not held");
    set_coalesce(FN, 1, 30);
    counted_cqe(FN, 1, CD_VECTOR);
    watch("CD cleared, second", 3 * SLACK);

    // A vector due while masked keeps its PBA bit and sends once when unmasked
    $display("tb_mbo_intr: %s: masking with pending state", NAME);
    v = FN * QPF + THR_VECTOR;
    for (int kind = 0; kind < 3; kind++) begin
      string what;
      what = (kind == 0) ? "vector mask" : (kind == 1) ? "function mask" : "INTMS";
      if (kind == 0) bar_write(FN, entry(THR_VECTOR, 3), 32'h1, 4'b1111);
      if (kind == 1) msix_fn_mask[FN] = 1'b1;
      if (kind == 2) bar_write(FN, 'h0C, 32'(1 << THR_VECTOR), 4'b1111);
      counted_cqe(FN, 1, THR_VECTOR);
      counted_cqe(FN, 1, THR_VECTOR);
      repeat (SLACK) @(negedge clk);
      if (arrivals.size() != 0) fail({what, ": message sent while masked"});
      expect_pba(what, FN, THR_VECTOR, 1);
      window_low[v]  = cycle;
      window_high[v] = cycle + 2 * SLACK;
      if (kind == 0) bar_write(FN, entry(THR_VECTOR, 3), 32'h0, 4'b1111);
      if (kind == 1) msix_fn_mask[FN] = 1'b0;
      if (kind == 2) bar_write(FN, 'h10, 32'(1 << THR_VECTOR), 4'b1111);
      watch(what, 3 * SLACK);
      expect_pba({what, " after unmask"}, FN, THR_VECTOR, 0);
    end
    if (model_messages != 23) fail($sformatf("%0d messages after masking", model_messages));

    // MSI-X disabled counts nothing
    $display("tb_mbo_intr: %s: MSI-X disabled", NAME);
    msix_en[FN] = 1'b0;
    for (int k = 0; k < 4; k++) begin
      longint accepted;
      send_cqe_of(FN, 1, THR_VECTOR, 1'b1, accepted);
    end
    msix_en[FN] = 1'b1;
    watch("MSI-X disabled", 2 * SLACK);
    expect_pba("MSI-X disabled", FN, THR_VECTOR, 0);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("count restarted", 4 * SLACK);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("count restarted, second", 3 * SLACK);

    // A disable drops counts, timers and pending bits
    $display("tb_mbo_intr: %s: disable drops pending aggregation", NAME);
    set_coalesce(FN, 3, 2);
    counted_cqe(FN, 1, THR_VECTOR);
    counted_cqe(FN, 1, THR_VECTOR);
    bar_write(FN, entry(SHARED_VECTOR, 3), 32'h1, 4'b1111);
    for (int k = 0; k < 4; k++) counted_cqe(FN, 1, SHARED_VECTOR);
    repeat (SLACK) @(negedge clk);
    expect_pba("masked before disable", FN, SHARED_VECTOR, 1);
    set_fn_state(FN, 1, 0);
    model_drop(FN);
    repeat (20) @(negedge clk);
    set_fn_state(FN, 0, 0);
    expect_pba("masked after disable", FN, SHARED_VECTOR, 0);
    bar_write(FN, entry(SHARED_VECTOR, 3), 32'h0, 4'b1111);
    watch("after disable", 4 * TICK);
    counted_cqe(FN, 1, THR_VECTOR);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("two after disable", 2 * SLACK);
    if (!window_open[FN*QPF+THR_VECTOR] || model_count[FN*QPF+THR_VECTOR] != 2) begin
      fail("model lost the count after disable");
    end
    counted_cqe(FN, 1, THR_VECTOR);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("four after disable", 3 * SLACK);

    // A function-level reset returns the table, PBA and settings
    $display("tb_mbo_intr: %s: function-level reset", NAME);
    set_coalesce(FN, 3, 40);
    bar_write(FN, entry(THR_VECTOR, 3), 32'h1, 4'b1111);
    for (int k = 0; k < 4; k++) counted_cqe(FN, 1, THR_VECTOR);
    repeat (SLACK) @(negedge clk);
    expect_pba("masked before reset", FN, THR_VECTOR, 1);
    bar_write(FN, 'h0C, 32'h6, 4'b0001);
    bar_expect("INTMS before reset", FN, 'h0C, 32'h6);
    set_fn_state(FN, 1, 1);
    repeat (20) @(negedge clk);
    set_fn_state(FN, 0, 0);
    model_drop(FN);
    for (int f = 0; f < NUM_FUNCS; f++) model_threshold[f] = (f == FN) ? 0 : model_threshold[f];
    model_time[FN] = 0;
    for (int l = 0; l < QPF; l++) model_cd[FN*QPF+l] = 0;
    bar_expect("mask after reset", FN, entry(THR_VECTOR, 3), 32'h1);
    bar_expect("address after reset", FN, entry(THR_VECTOR, 0), 32'h0);
    bar_expect("data after reset", FN, entry(THR_VECTOR, 2), 32'h0);
    bar_expect("INTMS after reset", FN, 'h0C, 32'h0);
    expect_pba("PBA after reset", FN, THR_VECTOR, 0);
    program_vector(FN, THR_VECTOR);
    counted_cqe(FN, 1, THR_VECTOR);
    watch("settings after reset", 3 * SLACK);
    if (arrivals.size() != 0 || window_open[FN*QPF+THR_VECTOR])
      fail("reset settings not immediate");
    $display("tb_mbo_intr: %s: %0d coalesced messages inside their windows", NAME, model_messages);
    messages.delete();
  endtask


  // Merge rule: CQEs of one vector against the messages of that vector
  // Every event must be followed by a message whose AW handshake at the host comes strictly
  // later, and a vector never has more messages than events taken before them. A message that
  // finds every earlier event already followed by a message is counted as a repeat. The design
  // sends one when an event becomes due after the message before it has left the PBA but
  // before that message's AW, which the rule allows.
  int     merge_events    [NV];
  int     merge_messages  [NV];
  int     merge_uncovered [NV];
  longint merge_first_open[NV];
  longint merge_last_event[NV];
  longint merge_last_aw   [NV];
  int     merge_after_aw;
  int     merge_repeats;
  bit     merge_watch;

  // Stall the host AW channel at random while the merge steps run
  always @(posedge clk) begin
    host_aw_ready <= !aw_stall || ($urandom_range(0, 99) >= aw_stall_rate);
  end

  // Close the open events of a vector at each message AW
  always @(negedge clk) begin
    if (rst_n && merge_watch && m_axi_awvalid && host_aw_ready) begin
      longint offset;
      int     v;
      offset = longint'(m_axi_awaddr - vector_address(0));
      v = int'(offset / 16);
      if (offset < 0 || offset % 16 != 0 || v >= NV) begin
        fail($sformatf("merge: message AW at %0h matches no vector", m_axi_awaddr));
      end
      if (merge_messages[v] + 1 > merge_events[v]) begin
        fail($sformatf(
             "merge: vector %0d message %0d at cycle %0d with only %0d events before it",
             v,
             merge_messages[v] + 1,
             cycle,
             merge_events[v]
             ));
      end
      if (merge_uncovered[v] == 0) begin
        if (merge_repeats == 0) begin
          $display(
              "tb_mbo_intr: %s: first repeat, vector %0d, event at %0d, message AWs at %0d and %0d",
              NAME, v, merge_last_event[v], merge_last_aw[v], cycle);
        end
        merge_repeats++;
      end
      merge_messages[v]++;
      merge_uncovered[v] = 0;
      merge_last_aw[v]   = cycle;
    end
  end

  // Offer one CQE a cycle at random to a set of vectors
  task automatic merge_stream(input string what, input int vectors[], input int cycles,
                              input int percent);
    $display("tb_mbo_intr: %s: merge rule, %s, %0d cycles", NAME, what, cycles);
    for (int i = 0; i < cycles; i++) begin
      int local_vector;
      int v;
      @(negedge clk);
      local_vector = vectors[$urandom_range(0, vectors.size()-1)];
      v = FN * QPF + local_vector;
      cqe_valid = $urandom_range(0, 99) < percent;
      cqe = '{fn: FN_W'(FN), cq_gq: GQ_W'(FN * QPF + 1), vector: VEC_W'(v), ien: 1'b1};
      #1;
      if (cqe_valid && cqe_ready) begin
        if (merge_uncovered[v] == 0) merge_first_open[v] = cycle;
        if (merge_messages[v] > 0 && cycle - merge_last_aw[v] < 4) merge_after_aw++;
        merge_events[v]++;
        merge_uncovered[v]++;
        merge_last_event[v] = cycle;
      end
    end
    @(negedge clk);
    cqe_valid = 1'b0;
    repeat (20 * SLACK) @(negedge clk);
    for (int v = 0; v < NV; v++) begin
      if (merge_uncovered[v] != 0) begin
        fail($sformatf(
             "%s: vector %0d has %0d events from cycle %0d with no later message",
             what,
             v,
             merge_uncovered[v],
             merge_first_open[v]
             ));
      end
    end
  endtask

  task automatic run_merge();
    int total_events;
    int total_messages;
    for (int v = 0; v < NV; v++) begin
      merge_events[v]    = 0;
      merge_messages[v]  = 0;
      merge_uncovered[v] = 0;
      merge_last_aw[v]   = 0;
    end
    merge_after_aw = 0;
    merge_repeats  = 0;
    program_vector(FN, 0);
    program_vector(FN, THR_VECTOR);
    program_vector(FN, SHARED_VECTOR);
    program_vector(FN, CD_VECTOR);
    repeat (SLACK) @(negedge clk);
    merge_watch = 1'b1;
    aw_stall    = 1'b1;

    set_coalesce(FN, 3, 40);
    set_cd(FN, CD_VECTOR, 1);
    merge_stream("vector 0 and CD", '{0, CD_VECTOR}, 3000, 70);
    set_coalesce(FN, 0, 0);
    set_cd(FN, CD_VECTOR, 0);
    merge_stream("THR and TIME zero", '{0, THR_VECTOR, SHARED_VECTOR}, 3000, 70);
    merge_stream("one vector", '{THR_VECTOR}, 2000, 50);

    aw_stall    = 1'b0;
    merge_watch = 1'b0;
    total_events   = 0;
    total_messages = 0;
    for (int v = 0; v < NV; v++) begin
      total_events += merge_events[v];
      total_messages += merge_messages[v];
    end
    $display(
        "tb_mbo_intr: %s: %0d events, %0d messages, %0d repeats, %0d events 0 to 3 cycles after an AW",
        NAME, total_events, total_messages, merge_repeats, merge_after_aw);
    if (total_messages >= total_events) fail("merge steps never merged two events");
    if (merge_after_aw == 0) fail("merge steps placed no event next to a message AW");
    repeat (SLACK) @(negedge clk);
    messages.delete();
    arrivals.delete();
  endtask

  // Disable against a message about to start
  // The disable is moved one cycle at a time across the start of the message. The bound
  // checker fails a start in a stopped cycle, and a message may only come from a start before.
  task automatic run_disable_race();
    int sent;
    int held;
    sent = 0;
    held = 0;
    $display("tb_mbo_intr: %s: disable moved across a message start", NAME);
    set_coalesce(FN, 0, 0);
    program_vector(FN, THR_VECTOR);
    for (int delay = 0; delay < 12; delay++) begin
      int earlier;
      repeat (SLACK) @(negedge clk);
      earlier = arrivals.size();
      @(negedge clk);
      cqe_valid = 1'b1;
      cqe = '{
          fn: FN_W'(FN),
          cq_gq: GQ_W'(FN * QPF + 1),
          vector: VEC_W'(FN * QPF + THR_VECTOR),
          ien: 1'b1
      };
      @(negedge clk);
      cqe_valid = 1'b0;
      repeat (delay) @(negedge clk);
      fn_state[FN].disabling = 1'b1;
      fn_state[FN].ready = 1'b0;
      repeat (SLACK) @(negedge clk);
      expect_pba("PBA during disable", FN, THR_VECTOR, 0);
      fn_state[FN].disabling = 1'b0;
      fn_state[FN].ready = 1'b1;
      repeat (SLACK) @(negedge clk);
      if (arrivals.size() - earlier > 1) fail($sformatf("disable at %0d: two messages", delay));
      if (arrivals.size() - earlier == 1) sent++;
      else held++;
      if (intr_idle != '1) fail($sformatf("disable at %0d: function not idle", delay));
    end
    $display("tb_mbo_intr: %s: %0d messages sent before the disable, %0d dropped", NAME, sent,
             held);
    if (sent == 0 || held == 0) fail("disable steps did not cross the message start");
    messages.delete();
    arrivals.delete();
  endtask

  // Tick below the floor of twice the vector count
  task automatic run_tick_floor();
    longint accepted;
    longint low;
    longint high;
    $display("tb_mbo_intr: %s: tick of 3 cycles raised to %0d", NAME, 2 * NV);
    program_vector(FN, TIME_VECTOR);
    set_coalesce(FN, 200, 2);
    set_cfg(CFG_TICK, 0, 0, 32'd3);
    repeat (4 * NV) @(negedge clk);
    arrivals.delete();
    send_cqe_of(FN, 1, TIME_VECTOR, 1'b1, accepted);
    low  = accepted + 2 * 2 * NV;
    high = accepted + 3 * 2 * NV + SLACK;
    while (arrivals.size() == 0 && cycle <= high) @(negedge clk);
    if (arrivals.size() != 1) fail($sformatf("tick floor: no message by cycle %0d", high));
    if (arrivals[0].cycle < low) begin
      fail($sformatf("tick floor: message at cycle %0d, before %0d", arrivals[0].cycle, low));
    end
    $display("tb_mbo_intr: %s: timer of 2 units fired %0d cycles after its CQE", NAME,
             arrivals[0].cycle - accepted);
    set_cfg(CFG_TICK, 0, 0, 32'(TICK));
    set_coalesce(FN, 0, 0);
    messages.delete();
    arrivals.delete();
  endtask

  // Scan fairness with every vector of two groups kept pending
  // Host AW is held most of the time, so messages wait for IDs while events keep every fed
  // vector pending. Each fed vector must still send within the stream.
  task automatic run_scan_fairness();
    int fed[$];
    int served[NV];
    int stream_end;
    int least;
    int least_vector;
    if (NUM_FUNCS > 1) begin
      for (int l = 0; l < QPF; l++) fed.push_back(FN * QPF + l);
      for (int l = 0; l < QPF; l++) fed.push_back(OTHER_FN * QPF + l);
    end else begin
      for (int v = 0; v < 2 * SCAN_GROUP_TB; v++) fed.push_back(v);
    end
    $display("tb_mbo_intr: %s: scan fairness over %0d vectors kept pending", NAME, fed.size());
    msix_en[OTHER_FN] = 1'b1;
    set_coalesce(FN, 0, 0);
    set_coalesce(OTHER_FN, 0, 0);
    foreach (fed[i]) program_vector(fed[i] / QPF, fed[i] % QPF);
    repeat (SLACK) @(negedge clk);
    arrivals.delete();
    foreach (served[v]) served[v] = 0;
    aw_stall_rate = 90;
    aw_stall = 1'b1;
    stream_end = int'(cycle) + FAIRNESS_CYCLES;
    for (int i = 0; cycle < stream_end; i++) begin
      int v;
      v = fed[i%fed.size()];
      @(negedge clk);
      cqe_valid = 1'b1;
      cqe = '{fn: FN_W'(v / QPF), cq_gq: GQ_W'(v), vector: VEC_W'(v), ien: 1'b1};
      #1;
      while (!cqe_ready) begin
        @(negedge clk);
        #1;
      end
      while (arrivals.size() > 0) begin
        int data_vector;
        data_vector = int'(arrivals.pop_front().data - 32'hC0A1_0000);
        if (data_vector >= 0 && data_vector < NV) served[data_vector]++;
      end
    end
    @(negedge clk);
    cqe_valid = 1'b0;
    least = FAIRNESS_CYCLES;
    least_vector = 0;
    foreach (fed[i]) begin
      if (served[fed[i]] < least) begin
        least = served[fed[i]];
        least_vector = fed[i];
      end
    end
    $display("tb_mbo_intr: %s: fewest messages in the stream: %0d, vector %0d", NAME, least,
             least_vector);
    if (least == 0) fail($sformatf("vector %0d kept pending but never sent", least_vector));
    aw_stall = 1'b0;
    aw_stall_rate = 40;
    repeat (20 * SLACK) @(negedge clk);
    messages.delete();
    arrivals.delete();
    if (intr_idle != '1) fail("not idle after the fairness stream");
  endtask

  // Count cycles for the coalescing windows
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Run the directed steps
  initial begin
    logic [63:0] vector_addr;
    logic [63:0] high_addr;
    done          = 1'b0;
    bar_valid     = 1'b0;
    bar_req       = '0;
    cqe_valid     = 1'b0;
    cqe           = '0;
    rd_ar_valid   = 1'b0;
    rd_ar         = '0;
    msix_en       = '0;
    msix_fn_mask  = '0;
    next_bresp    = RESP_OKAY;
    bus_master_en = '1;
    fn_state      = '0;
    cfg_wr_valid  = 1'b0;
    cfg_wr        = '0;
    aw_stall      = 1'b0;
    aw_stall_rate = 40;
    merge_watch   = 1'b0;
    vector_addr   = 64'h0000_00AB_1234_5678;
    high_addr     = 64'h0000_0001_FEE0_0004;
    @(posedge rst_n);

    $display("tb_mbo_intr: %s: table reset values and byte writes", NAME);
    bar_expect("reset address", FN, entry(LOCAL, 0), 32'h0);
    bar_expect("reset mask", FN, entry(LOCAL, 3), 32'h1);
    bar_expect("reset PBA", FN, 'h3000, 32'h0);
    bar_write(FN, entry(LOCAL, 0), 32'h1234_567B, 4'b0011);
    bar_write(FN, entry(LOCAL, 0), 32'h1234_0000, 4'b1100);
    bar_expect("address low with RO bits", FN, entry(LOCAL, 0), 32'h1234_5678);
    bar_write(FN, entry(LOCAL, 1), 32'h0000_00AB, 4'b1111);
    bar_write(FN, entry(LOCAL, 2), 32'hCAFE_0003, 4'b1111);
    bar_write(FN, entry(LOCAL, 2), 32'h0000_BE00, 4'b0010);
    bar_expect("address high", FN, entry(LOCAL, 1), 32'h0000_00AB);
    bar_expect("data with byte strobe", FN, entry(LOCAL, 2), 32'hCAFE_BE03);
    bar_write(FN, entry(QPF, 2), 32'hFFFF_FFFF, 4'b1111);
    bar_write(FN, entry(QPF, 3), 32'h0, 4'b1111);
    bar_expect("entry past the vector count", FN, entry(QPF, 2), 32'h0);
    bar_expect("mask past the vector count", FN, entry(QPF, 3), 32'h0);
    if (NUM_FUNCS > 1) begin
      bar_expect("other function untouched", OTHER_FN, entry(LOCAL, 2), 32'h0);
    end

    $display("tb_mbo_intr: %s: events on a masked and on an unmasked vector", NAME);
    msix_en[FN] = 1'b1;
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("masked vector", 0, '0, '0, 0);
    bar_expect("PBA after masked event", FN, 'h3000, 32'(1 << LOCAL));
    bar_write(FN, entry(LOCAL, 3), 32'h0, 4'b0001);
    expect_messages("unmask sends", 1, vector_addr, 32'hCAFE_BE03, FN);
    bar_expect("PBA after unmask", FN, 'h3000, 32'h0);
    bar_expect("mask after unmask", FN, entry(LOCAL, 3), 32'h0);
    send_cqe(FN, LOCAL, 1'b1);
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("one message per CQE", 2, vector_addr, 32'hCAFE_BE03, FN);

    $display("tb_mbo_intr: %s: ien, MSI-X enable, INTMS/INTMC and function mask", NAME);
    send_cqe(FN, LOCAL, 1'b0);
    msix_en[FN] = 1'b0;
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("ien clear or MSI-X off", 0, '0, '0, 0);
    bar_expect("PBA with MSI-X off", FN, 'h3000, 32'h0);
    msix_en[FN] = 1'b1;
    bar_write(FN, 'h0C, 32'(1 << LOCAL), 4'b0001);
    bar_expect("INTMS reads the mask", FN, 'h0C, 32'(1 << LOCAL));
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("INTMS masks", 0, '0, '0, 0);
    bar_expect("PBA under INTMS", FN, 'h3000, 32'(1 << LOCAL));
    bar_write(FN, 'h10, 32'(1 << LOCAL), 4'b0001);
    expect_messages("INTMC sends", 1, vector_addr, 32'hCAFE_BE03, FN);
    bar_expect("INTMC reads the mask", FN, 'h10, 32'h0);
    msix_fn_mask[FN] = 1'b1;
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("function mask", 0, '0, '0, 0);
    msix_fn_mask[FN] = 1'b0;
    expect_messages("function unmask sends", 1, vector_addr, 32'hCAFE_BE03, FN);

    $display("tb_mbo_intr: %s: highest vector of the function", NAME);
    bar_write(FN, entry(HIGH_LOCAL, 0), high_addr[31:0], 4'b1111);
    bar_write(FN, entry(HIGH_LOCAL, 1), high_addr[63:32], 4'b1111);
    bar_write(FN, entry(HIGH_LOCAL, 2), 32'h0000_0042, 4'b1111);
    send_cqe(FN, HIGH_LOCAL, 1'b1);
    repeat (10) @(negedge clk);
    bar_expect("PBA of the highest vector", FN, 'h3000 + 4 * (HIGH_LOCAL / 32),
               32'(1 << (HIGH_LOCAL % 32)));
    bar_write(FN, entry(HIGH_LOCAL, 3), 32'h0, 4'b1111);
    expect_messages("highest vector", 1, high_addr, 32'h42, FN);

    $display("tb_mbo_intr: %s: write errors and bus master gating", NAME);
    next_bresp = RESP_SLVERR;
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("message with SLVERR", 1, vector_addr, 32'hCAFE_BE03, FN);
    expect_record("host SLVERR", ERR_MSIX_WRITE, FN, 32'(FN * QPF + LOCAL));
    next_bresp = RESP_OKAY;
    bus_master_en[FN] = 1'b0;
    send_cqe(FN, LOCAL, 1'b1);
    expect_messages("blocked message", 0, '0, '0, 0);
    expect_record("blocked message write", ERR_MSIX_WRITE, FN, 32'(FN * QPF + LOCAL));
    expect_record("blocked message access", ERR_BME_BLOCKED, FN, vector_addr[31:0]);
    bus_master_en[FN] = 1'b1;

    $display("tb_mbo_intr: %s: host port read round trip", NAME);
    for (int blocked = 0; blocked < 2; blocked++) begin
      mbo_r_t beat;
      bus_master_en[OTHER_FN] = !blocked;
      @(negedge clk);
      rd_ar_valid = 1'b1;
      rd_ar = '{id: HID_W'(7), addr: 64'h0000_0002_0000_1000, len: 8'd2, fn: FN_W'(OTHER_FN)};
      #1;
      while (!rd_ar_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      rd_ar_valid = 1'b0;
      repeat (QUIET_CYCLES) @(negedge clk);
      if (client_beats.size() != 3) begin
        fail($sformatf("read returned %0d beats, expected 3", client_beats.size()));
      end
      for (int i = 0; i < 3; i++) begin
        beat = client_beats.pop_front();
        expect_equal("read ID", 64'(beat.id), 64'd7);
        expect_equal("read last", 64'(beat.last), 64'(i == 2));
        expect_equal("read resp", 64'(beat.resp), blocked ? 64'(RESP_SLVERR) : 64'(RESP_OKAY));
        if (beat.data != (blocked ? '0 : line_data(64'h0000_0002_0000_1000 + 64'(32 * i)))) begin
          fail($sformatf("read beat %0d data wrong (blocked %0d)", i, blocked));
        end
      end
    end
    expect_record("blocked read", ERR_BME_BLOCKED, OTHER_FN, 32'h0000_1000);
    bus_master_en = '1;

    run_coalescing();
    run_merge();
    run_disable_race();
    run_tick_floor();
    run_scan_fairness();

    repeat (QUIET_CYCLES) @(negedge clk);
    if (records.size() != 0) begin
      fail($sformatf("%0d unexpected records, first code %0h", records.size(), records[0].code));
    end
    if (intr_idle != '1 || hport_idle != '1) begin
      fail($sformatf("not idle at the end: intr %08h host port %08h", intr_idle, hport_idle));
    end
    $display("tb_mbo_intr: %s: W up to %0d bursts ahead of the AW offers", NAME, w_lead_max);
    $display("tb_mbo_intr: %s: done", NAME);
    done = 1'b1;
  end

endmodule
