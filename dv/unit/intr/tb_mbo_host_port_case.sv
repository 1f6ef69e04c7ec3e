// Host port test case

module tb_mbo_host_port_case
  import mbo_pkg::*;
#(
    parameter int    NUM_FUNCS = PF_FUNCS,
    parameter string NAME      = "pf"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int CLIENTS = 3;
  localparam int NUM_IDS = 64;
  localparam int READS_PER_CLIENT = 300;
  localparam int WRITES_PER_CLIENT = 300;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam int HOLD_CYCLES = 100;
  localparam int CLEAR_CYCLES = 20;
  localparam int HELD_ACCESSES = 4;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 fn;
    bit                 blocked;
    bit                 issued;
    bit                 quiet;
    int                 accept_cycle;
  } access_t;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 beat;
    int                 ready_cycle;
  } host_access_t;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 id;
    int                 beat;
    bit                 aw_done;
    bit                 w_done;
  } burst_t;

  typedef struct {
    int          fn;
    logic [31:0] info;
  } record_t;

  // DUT ports
  logic                         fetch_ar_valid;
  logic                         fetch_ar_ready;
  mbo_ax_t                      fetch_ar;
  logic                         fetch_r_valid;
  mbo_r_t                       fetch_r;
  logic                         walk_ar_valid;
  logic                         walk_ar_ready;
  mbo_ax_t                      walk_ar;
  logic                         walk_r_valid;
  mbo_r_t                       walk_r;
  logic                         rd_ar_valid;
  logic                         rd_ar_ready;
  mbo_ax_t                      rd_ar;
  logic                         rd_r_valid;
  mbo_r_t                       rd_r;
  logic         [ID_RD_NUM-1:0] rd_id_stopped;
  logic                         wr_aw_valid;
  logic                         wr_aw_ready;
  mbo_ax_t                      wr_aw;
  logic                         wr_w_valid;
  logic                         wr_w_ready;
  mbo_w_t                       wr_w;
  logic                         wr_b_valid;
  mbo_b_t                       wr_b;
  logic                         cpl_aw_valid;
  logic                         cpl_aw_ready;
  mbo_ax_t                      cpl_aw;
  logic                         cpl_w_valid;
  logic                         cpl_w_ready;
  mbo_w_t                       cpl_w;
  logic                         cpl_b_valid;
  mbo_b_t                       cpl_b;
  logic                         intr_aw_valid;
  logic                         intr_aw_ready;
  mbo_ax_t                      intr_aw;
  logic                         intr_w_valid;
  logic                         intr_w_ready;
  mbo_w_t                       intr_w;
  logic                         intr_b_valid;
  mbo_b_t                       intr_b;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic         [    HID_W-1:0] m_axi_awid;
  logic         [  HADDR_W-1:0] m_axi_awaddr;
  logic         [   HLEN_W-1:0] m_axi_awlen;
  logic         [          2:0] m_axi_awsize;
  logic         [          1:0] m_axi_awburst;
  logic         [     FN_W-1:0] m_axi_awuser;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic         [  HDATA_W-1:0] m_axi_wdata;
  logic         [  HSTRB_W-1:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic         [    HID_W-1:0] m_axi_bid;
  logic         [          1:0] m_axi_bresp;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic         [    HID_W-1:0] m_axi_arid;
  logic         [  HADDR_W-1:0] m_axi_araddr;
  logic         [   HLEN_W-1:0] m_axi_arlen;
  logic         [          2:0] m_axi_arsize;
  logic         [          1:0] m_axi_arburst;
  logic         [     FN_W-1:0] m_axi_aruser;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;
  logic         [    HID_W-1:0] m_axi_rid;
  logic         [  HDATA_W-1:0] m_axi_rdata;
  logic         [          1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic         [MAX_FUNCS-1:0] bus_master_en;
  logic         [MAX_FUNCS-1:0] bus_master_en_seen;
  logic         [MAX_FUNCS-1:0] fn_idle;
  logic                         err_valid;
  logic                         err_ready;
  mbo_err_rec_t                 err_record;

  // Client views indexed by ID range
  logic         [  CLIENTS-1:0] ar_valid_q;
  mbo_ax_t                      ar_q            [  CLIENTS];
  logic         [  CLIENTS-1:0] ar_ready;
  logic         [  CLIENTS-1:0] r_valid;
  mbo_r_t                       r               [  CLIENTS];
  logic         [  CLIENTS-1:0] aw_valid_q;
  mbo_ax_t                      aw_q            [  CLIENTS];
  logic         [  CLIENTS-1:0] aw_ready;
  logic         [  CLIENTS-1:0] w_valid_q;
  mbo_w_t                       w_q             [  CLIENTS];
  logic         [  CLIENTS-1:0] w_ready;
  logic         [  CLIENTS-1:0] b_valid;
  mbo_b_t                       b               [  CLIENTS];

  // Bench state
  access_t                      rd_expect       [  NUM_IDS] [$];
  access_t                      rd_host_expect  [  NUM_IDS] [$];
  host_access_t                 rd_host         [  NUM_IDS] [$];
  int                           rd_beat         [  NUM_IDS];
  access_t                      wr_expect       [  NUM_IDS] [$];
  access_t                      wr_host_expect  [  NUM_IDS] [$];
  burst_t                       aw_order        [        $];
  burst_t                       b_wait          [        $];
  host_access_t                 wr_host         [  NUM_IDS] [$];
  access_t                      w_todo          [  CLIENTS] [$];
  int                           w_beat          [  CLIENTS];
  record_t                      records         [        $];
  record_t                      maybe_records   [        $];
  record_t                      early_records   [        $];
  int                           disabled_cycle  [MAX_FUNCS];
  logic         [MAX_FUNCS-1:0] en_seen_last;
  logic         [ID_RD_NUM-1:0] stop_seen_last;
  logic         [ID_RD_NUM-1:0] stop_request;
  bit                           ar_offer_open;
  bit                           aw_offer_open;
  bit                           directed;
  bit                           hold_ready;
  bit                           release_ready;
  logic         [MAX_FUNCS-1:0] directed_en;
  int                           ar_issued;
  int                           aw_issued;
  int                           cancels;
  int                           quiet_answers;
  int                           outstanding     [MAX_FUNCS];
  int                           reads_left      [  CLIENTS];
  int                           writes_left     [  CLIENTS];
  int                           cycle;
  int                           r_real_beats;
  int                           r_blocked_beats;
  int                           b_real;
  int                           b_blocked;
  int                           records_seen;
  int                           stopped_releases;

  assign ar_ready = {walk_ar_ready, fetch_ar_ready, rd_ar_ready};
  assign r_valid = {walk_r_valid, fetch_r_valid, rd_r_valid};
  assign r[0] = rd_r;
  assign r[1] = fetch_r;
  assign r[2] = walk_r;
  assign aw_ready = {intr_aw_ready, cpl_aw_ready, wr_aw_ready};
  assign w_ready = {intr_w_ready, cpl_w_ready, wr_w_ready};
  assign b_valid = {intr_b_valid, cpl_b_valid, wr_b_valid};
  assign b[0] = wr_b;
  assign b[1] = cpl_b;
  assign b[2] = intr_b;
  assign {walk_ar_valid, fetch_ar_valid, rd_ar_valid} = ar_valid_q;
  assign {intr_aw_valid, cpl_aw_valid, wr_aw_valid} = aw_valid_q;
  assign {intr_w_valid, cpl_w_valid, wr_w_valid} = w_valid_q;
  assign rd_ar = ar_q[0];
  assign fetch_ar = ar_q[1];
  assign walk_ar = ar_q[2];
  assign wr_aw = aw_q[0];
  assign cpl_aw = aw_q[1];
  assign intr_aw = aw_q[2];
  assign wr_w = w_q[0];
  assign cpl_w = w_q[1];
  assign intr_w = w_q[2];

  mbo_host_port #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_hport_ar_valid(fetch_ar_valid),
      .hport_fetch_ar_ready(fetch_ar_ready),
      .fetch_hport_ar      (fetch_ar),
      .hport_fetch_r_valid (fetch_r_valid),
      .hport_fetch_r       (fetch_r),
      .walk_hport_ar_valid (walk_ar_valid),
      .hport_walk_ar_ready (walk_ar_ready),
      .walk_hport_ar       (walk_ar),
      .hport_walk_r_valid  (walk_r_valid),
      .hport_walk_r        (walk_r),
      .rd_hport_ar_valid   (rd_ar_valid),
      .hport_rd_ar_ready   (rd_ar_ready),
      .rd_hport_ar         (rd_ar),
      .hport_rd_r_valid    (rd_r_valid),
      .hport_rd_r          (rd_r),
      .rd_hport_id_stopped (rd_id_stopped),
      .wr_hport_aw_valid   (wr_aw_valid),
      .hport_wr_aw_ready   (wr_aw_ready),
      .wr_hport_aw         (wr_aw),
      .wr_hport_w_valid    (wr_w_valid),
      .hport_wr_w_ready    (wr_w_ready),
      .wr_hport_w          (wr_w),
      .hport_wr_b_valid    (wr_b_valid),
      .hport_wr_b          (wr_b),
      .cpl_hport_aw_valid  (cpl_aw_valid),
      .hport_cpl_aw_ready  (cpl_aw_ready),
      .cpl_hport_aw        (cpl_aw),
      .cpl_hport_w_valid   (cpl_w_valid),
      .hport_cpl_w_ready   (cpl_w_ready),
      .cpl_hport_w         (cpl_w),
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
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awuser        (m_axi_awuser),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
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
      .hport_ctrl_fn_idle  (fn_idle),
      .hport_err_valid     (err_valid),
      .err_hport_ready     (err_ready),
      .hport_err_record    (err_record)
  );

  // Host memory content of a 32-byte line
  function automatic logic [HDATA_W-1:0] line_data(input logic [HADDR_W-1:0] addr);
    logic [HDATA_W-1:0] data;
    for (int k = 0; k < HDATA_W / 32; k++) begin
      data[32*k+:32] = (addr[36:5] * 32'h9E37_79B1) ^ {addr[63:37], 5'b0} ^ 32'(k);
    end
    return data;
  endfunction

  function automatic int id_base(input int c);
    return (c == 0) ? 0 : (c == 1) ? 48 : 56;
  endfunction

  function automatic int id_count(input int c);
    return (c == 0) ? 48 : 8;
  endfunction

  function automatic int pick_fn();
    return (NUM_FUNCS > 1) ? int'($urandom_range(NUM_FUNCS - 1)) : 0;
  endfunction

  function automatic logic [HADDR_W-1:0] pick_addr();
    return {$urandom(), $urandom()} & ~64'h1F;
  endfunction

  task automatic fail(input string message);
    $fatal(1, "FAIL tb_mbo_host_port: %s: %s (cycle %0d)", NAME, message, cycle);
  endtask

  // Note an accepted request and the error record owed for a blocked function
  // An access taken while its function is enabled is expected on the bus, unless the enable
  // clears before the access goes on offer.
  function automatic void accept(input bit write, input mbo_ax_t request);
    access_t access;
    access.addr         = request.addr;
    access.len          = int'(request.len);
    access.fn           = int'(request.fn);
    access.blocked      = !bus_master_en_seen[(NUM_FUNCS>1)?request.fn : '0];
    access.issued       = 1'b0;
    access.quiet        = !write && !access.blocked && int'(request.id) < ID_RD_NUM &&
        rd_id_stopped[request.id];
    access.accept_cycle = cycle;
    if (access.quiet) access.blocked = 1'b1;
    if (write) wr_expect[request.id].push_back(access);
    else rd_expect[request.id].push_back(access);
    if (access.quiet) begin
      quiet_answers++;
    end else if (access.blocked) begin
      records.push_back('{fn: access.fn, info: access.addr[31:0]});
    end else begin
      maybe_records.push_back('{fn: access.fn, info: access.addr[31:0]});
      if (write) wr_host_expect[request.id].push_back(access);
      else rd_host_expect[request.id].push_back(access);
    end
    outstanding[access.fn]++;
  endfunction

  // Find a record in a list
  function automatic int find_record(ref record_t list[$], input int fn, input logic [31:0] info);
    foreach (list[i]) begin
      if (list[i].fn == fn && list[i].info == info) return i;
    end
    return -1;
  endfunction

  // Take one error record
  // A record for an access accepted while its function was enabled can come ahead of the
  // access's own answer, so it is kept until that answer shows the access was held back.
  task automatic take_record(input mbo_err_rec_t record);
    int hit;
    if (record.code != ERR_BME_BLOCKED || record.tag_valid) begin
      fail($sformatf("unexpected record code %0h", record.code));
    end
    hit = find_record(records, int'(record.fn), record.info);
    if (hit >= 0) begin
      records.delete(hit);
    end else begin
      hit = find_record(maybe_records, int'(record.fn), record.info);
      if (hit < 0) begin
        fail($sformatf("record fn %0d info %08h matches no blocked access", record.fn,
                       record.info));
      end
      early_records.push_back(maybe_records[hit]);
      maybe_records.delete(hit);
    end
    records_seen++;
  endtask

  // Mark the oldest unissued access of an ID as issued on the bus
  task automatic mark_issued(input bit write, input int id, input logic [HADDR_W-1:0] addr);
    access_t access;
    int hit;
    int size;
    int record;
    hit  = -1;
    size = write ? wr_expect[id].size() : rd_expect[id].size();
    for (int i = 0; i < size && hit < 0; i++) begin
      access = write ? wr_expect[id][i] : rd_expect[id][i];
      if (!access.blocked && !access.issued) hit = i;
    end
    if (hit < 0 || access.addr != addr) begin
      fail("address on the bus is not the oldest unissued access of its ID");
    end
    if (write) wr_expect[id][hit].issued = 1'b1;
    else rd_expect[id][hit].issued = 1'b1;
    record = find_record(maybe_records, access.fn, access.addr[31:0]);
    if (record < 0) begin
      fail($sformatf("access at %h was issued and also reported blocked", addr));
    end
    maybe_records.delete(record);
  endtask

  // Settle an unissued access of an ID that was answered inside the block
  // It is legal only when its function lost bus master enable after the access was taken, or
  // for a read answered with OKAY, when its read mover ID is stopped.
  task automatic settle_cancel(input bit write, input int id, input bit quiet);
    access_t access;
    access_t host;
    int record;
    access = write ? wr_expect[id][0] : rd_expect[id][0];
    if (quiet) begin
      if (write || id >= ID_RD_NUM || !rd_id_stopped[id]) begin
        fail($sformatf("access at %h answered inside with OKAY and its ID not stopped",
                       access.addr));
      end
      if (rd_host_expect[id].size() == 0 || rd_host_expect[id][0].addr != access.addr) begin
        fail($sformatf("cancelled read at %h is not the next one of its ID", access.addr));
      end
      void'(rd_host_expect[id].pop_front());
      rd_expect[id][0].blocked = 1'b1;
      rd_expect[id][0].quiet   = 1'b1;
      record = find_record(maybe_records, access.fn, access.addr[31:0]);
      if (record >= 0) maybe_records.delete(record);
      quiet_answers++;
      return;
    end
    if (disabled_cycle[access.fn] < access.accept_cycle) begin
      fail($sformatf("access at %h answered inside with bus master enable set", access.addr));
    end
    if ((write ? wr_host_expect[id].size() : rd_host_expect[id].size()) == 0) begin
      fail($sformatf("cancelled access at %h was not expected on the bus", access.addr));
    end
    host = write ? wr_host_expect[id].pop_front() : rd_host_expect[id].pop_front();
    if (host.addr != access.addr) begin
      fail($sformatf("cancelled access at %h is not the next one of its ID", access.addr));
    end
    if (write) wr_expect[id][0].blocked = 1'b1;
    else rd_expect[id][0].blocked = 1'b1;
    record = find_record(early_records, access.fn, access.addr[31:0]);
    if (record >= 0) begin
      early_records.delete(record);
    end else begin
      record = find_record(maybe_records, access.fn, access.addr[31:0]);
      if (record < 0) fail($sformatf("cancelled access at %h has no record", access.addr));
      records.push_back(maybe_records[record]);
      maybe_records.delete(record);
    end
    cancels++;
  endtask

  // Check that a new address goes on offer only for an enabled function and a live read
  task automatic check_offer(input string channel, input logic [FN_W-1:0] fn,
                             input logic [HID_W-1:0] id);
    if (!en_seen_last[(NUM_FUNCS>1)?fn : '0]) begin
      fail($sformatf("%s offered for fn %0d after its bus master enable cleared", channel, fn));
    end
    if (channel == "AR" && int'(id) < ID_RD_NUM && stop_seen_last[id]) begin
      fail($sformatf("AR offered for ID %0d after it was stopped", id));
    end
  endtask

  // Run the clients and the host
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q    <= '0;
      aw_valid_q    <= '0;
      w_valid_q     <= '0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      err_ready     <= 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        ar_q[c] <= '0;
        aw_q[c] <= '0;
        w_q[c]  <= '0;
        reads_left[c]  = READS_PER_CLIENT;
        writes_left[c] = WRITES_PER_CLIENT;
        w_beat[c]      = 0;
      end
      for (int f = 0; f < MAX_FUNCS; f++) begin
        outstanding[f]    = 0;
        disabled_cycle[f] = -1;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_beat[id] = 0;
      end
      en_seen_last  = '0;
      stop_seen_last = '0;
      ar_offer_open = 1'b0;
      aw_offer_open = 1'b0;
      cycle = 0;
    end else begin
      int candidates[$];
      cycle++;

      // Check new offers against last cycle's enables
      if (m_axi_arvalid && !ar_offer_open) check_offer("AR", m_axi_aruser, m_axi_arid);
      if (m_axi_awvalid && !aw_offer_open) begin
        check_offer("AW", m_axi_awuser, m_axi_awid);
        aw_order.push_back('{addr: m_axi_awaddr, len: int'(m_axi_awlen), id: int'(m_axi_awid),
                             beat: 0, aw_done: 1'b0, w_done: 1'b0});
        b_wait.push_back(aw_order[$]);
      end
      ar_offer_open = m_axi_arvalid && !m_axi_arready;
      aw_offer_open = m_axi_awvalid && !m_axi_awready;
      for (int f = 0; f < MAX_FUNCS; f++) begin
        if (!bus_master_en_seen[f]) disabled_cycle[f] = cycle;
      end
      en_seen_last = bus_master_en_seen;
      stop_seen_last = rd_id_stopped;

      // Check idle against the accesses accepted so far
      for (int f = 0; f < MAX_FUNCS; f++) begin
        if (fn_idle[f] != (outstanding[f] == 0)) begin
          fail($sformatf("fn %0d idle %0b with %0d outstanding", f, fn_idle[f], outstanding[f]));
        end
      end

      // Clients: accepted reads
      for (int c = 0; c < CLIENTS; c++) begin
        if (u_dut.rd_ar_valid[c] && u_dut.rd_ar_ready[c]) accept(1'b0, u_dut.rd_ar[c]);
        if (!ar_valid_q[c] || ar_ready[c]) begin
          if (reads_left[c] > 0 && $urandom_range(3) != 0) begin
            ar_valid_q[c] <= 1'b1;
            ar_q[c] <= '{
                id: HID_W'(id_base(c) + int'($urandom_range(id_count(c) - 1))),
                addr: pick_addr(),
                len: HLEN_W'($urandom_range(15)),
                fn: FN_W'(pick_fn())
            };
            reads_left[c]--;
          end else begin
            ar_valid_q[c] <= 1'b0;
          end
        end
      end

      // Clients: read beats
      for (int c = 0; c < CLIENTS; c++) begin
        if (r_valid[c]) begin
          access_t access;
          int id;
          id = int'(r[c].id);
          if (id < id_base(c) || id >= id_base(c) + id_count(c)) begin
            fail($sformatf("R beat with ID %0d routed to client %0d", id, c));
          end
          if (rd_expect[id].size() == 0) begin
            fail($sformatf("R beat for ID %0d with nothing outstanding", id));
          end
          if (!rd_expect[id][0].blocked && !rd_expect[id][0].issued) begin
            settle_cancel(1'b0, id, r[c].resp == RESP_OKAY);
          end
          access = rd_expect[id][0];
          if (access.blocked) begin
            if (r[c].resp != (access.quiet ? RESP_OKAY : RESP_SLVERR) || r[c].data != '0) begin
              fail($sformatf("blocked read ID %0d beat resp %0d data not zero", id, r[c].resp));
            end
            r_blocked_beats++;
          end else begin
            if (r[c].resp != RESP_OKAY || r[c].data != line_data(
                    access.addr + HADDR_W'(32 * rd_beat[id])
                )) begin
              fail($sformatf("read ID %0d beat %0d wrong data or resp", id, rd_beat[id]));
            end
            r_real_beats++;
          end
          if (r[c].last != (rd_beat[id] == access.len)) begin
            fail($sformatf("read ID %0d RLAST at beat %0d of %0d", id, rd_beat[id], access.len));
          end
          if (r[c].last) begin
            rd_beat[id] = 0;
            void'(rd_expect[id].pop_front());
            outstanding[access.fn]--;
          end else begin
            rd_beat[id]++;
          end
        end
      end

      // Clients: accepted writes and their W bursts
      for (int c = 0; c < CLIENTS; c++) begin
        if (u_dut.wr_aw_valid[c] && u_dut.wr_aw_ready[c]) accept(1'b1, u_dut.wr_aw[c]);
        if (!aw_valid_q[c] || aw_ready[c]) begin
          if (writes_left[c] > 0 && w_todo[c].size() < 4 && $urandom_range(3) != 0) begin
            access_t access;
            mbo_ax_t request;
            request = '{
                id: HID_W'(id_base(c) + int'($urandom_range(id_count(c) - 1))),
                addr: pick_addr(),
                len: HLEN_W'($urandom_range(7)),
                fn: FN_W'(pick_fn())
            };
            aw_valid_q[c] <= 1'b1;
            aw_q[c] <= request;
            access.addr = request.addr;
            access.len = int'(request.len);
            access.fn = int'(request.fn);
            access.blocked = 1'b0;
            w_todo[c].push_back(access);
            writes_left[c]--;
          end else begin
            aw_valid_q[c] <= 1'b0;
          end
        end
        if (w_valid_q[c] && w_ready[c]) begin
          if (w_q[c].last) begin
            void'(w_todo[c].pop_front());
            w_beat[c] = 0;
          end else begin
            w_beat[c]++;
          end
        end
        if (!w_valid_q[c] || w_ready[c]) begin
          if (w_todo[c].size() > 0 && $urandom_range(3) != 0) begin
            w_valid_q[c] <= 1'b1;
            w_q[c] <= '{
                data: line_data(w_todo[c][0].addr + HADDR_W'(32 * w_beat[c])),
                strb: '1,
                last: w_beat[c] == w_todo[c][0].len
            };
          end else begin
            w_valid_q[c] <= 1'b0;
          end
        end
      end

      // Clients: write responses
      for (int c = 0; c < CLIENTS; c++) begin
        if (b_valid[c]) begin
          access_t access;
          int id;
          id = int'(b[c].id);
          if (id < id_base(c) || id >= id_base(c) + id_count(c)) begin
            fail($sformatf("B with ID %0d routed to client %0d", id, c));
          end
          if (wr_expect[id].size() == 0) begin
            fail($sformatf("B for ID %0d with nothing outstanding", id));
          end
          if (!wr_expect[id][0].blocked && !wr_expect[id][0].issued) begin
            settle_cancel(1'b1, id, 1'b0);
          end
          access = wr_expect[id].pop_front();
          if (b[c].resp != (access.blocked ? RESP_SLVERR : RESP_OKAY)) begin
            fail($sformatf("write ID %0d resp %0d blocked %0b", id, b[c].resp, access.blocked));
          end
          if (access.blocked) begin
            b_blocked++;
          end else begin
            b_real++;
          end
          outstanding[access.fn]--;
        end
      end

      // Host: addresses
      if (m_axi_arvalid && m_axi_arready) begin
        access_t access;
        int id;
        id = int'(m_axi_arid);
        if (rd_host_expect[id].size() == 0) begin
          fail($sformatf("AR ID %0d not expected on the bus", id));
        end
        mark_issued(1'b0, id, m_axi_araddr);
        access = rd_host_expect[id].pop_front();
        ar_issued++;
        if (m_axi_araddr != access.addr || int'(m_axi_arlen) != access.len
            || int'(m_axi_aruser) != access.fn || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) begin
          fail($sformatf("AR ID %0d fields differ from the client request", id));
        end
        rd_host[id].push_back('{addr: access.addr, len: access.len, beat: 0,
                              ready_cycle: cycle + 2});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        access_t access;
        int id;
        id = int'(m_axi_awid);
        if (wr_host_expect[id].size() == 0) begin
          fail($sformatf("AW ID %0d not expected on the bus", id));
        end
        mark_issued(1'b1, id, m_axi_awaddr);
        access = wr_host_expect[id].pop_front();
        aw_issued++;
        if (m_axi_awaddr != access.addr || int'(m_axi_awlen) != access.len
            || int'(m_axi_awuser) != access.fn || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) begin
          fail($sformatf("AW ID %0d fields differ from the client request", id));
        end
        foreach (b_wait[i]) begin
          if (!b_wait[i].aw_done) begin
            b_wait[i].aw_done = 1'b1;
            break;
          end
        end
      end

      // Host: write data in AW offer order
      // W beats can arrive before their AW is accepted, so the B waits for both.
      if (m_axi_wvalid && m_axi_wready) begin
        burst_t burst;
        if (aw_order.size() == 0) begin
          fail("W beat before its AW is offered");
        end
        burst = aw_order[0];
        if (m_axi_wdata != line_data(
                burst.addr + HADDR_W'(32 * burst.beat)
            ) || m_axi_wstrb != '1) begin
          fail($sformatf("W beat %0d of ID %0d carries wrong data", burst.beat, burst.id));
        end
        if (m_axi_wlast != (burst.beat == burst.len)) begin
          fail($sformatf("WLAST at beat %0d of %0d", burst.beat, burst.len));
        end
        if (m_axi_wlast) begin
          void'(aw_order.pop_front());
          foreach (b_wait[i]) begin
            if (!b_wait[i].w_done) begin
              b_wait[i].w_done = 1'b1;
              break;
            end
          end
        end else begin
          aw_order[0].beat++;
        end
      end

      while (b_wait.size() > 0 && b_wait[0].aw_done && b_wait[0].w_done) begin
        wr_host[b_wait[0].id].push_back('{addr: b_wait[0].addr, len: 0, beat: 0,
                                        ready_cycle: cycle + int'($urandom_range(20))});
        void'(b_wait.pop_front());
      end

      // Host: read beats interleaved across IDs
      m_axi_rvalid <= 1'b0;
      candidates.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        if (rd_host[id].size() > 0 && rd_host[id][0].ready_cycle <= cycle) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() > 0 && $urandom_range(4) != 0) begin
        int id;
        id = candidates[$urandom_range(candidates.size()-1)];
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= HID_W'(id);
        m_axi_rdata <= line_data(rd_host[id][0].addr + HADDR_W'(32 * rd_host[id][0].beat));
        m_axi_rresp <= RESP_OKAY;
        m_axi_rlast <= rd_host[id][0].beat == rd_host[id][0].len;
        if (rd_host[id][0].beat == rd_host[id][0].len) begin
          void'(rd_host[id].pop_front());
        end else begin
          rd_host[id][0].beat++;
        end
      end

      // Host: write responses in any ID order
      m_axi_bvalid <= 1'b0;
      candidates.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        if (wr_host[id].size() > 0 && wr_host[id][0].ready_cycle <= cycle) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() > 0 && $urandom_range(2) != 0) begin
        int id;
        id = candidates[$urandom_range(candidates.size()-1)];
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= HID_W'(id);
        m_axi_bresp <= RESP_OKAY;
        void'(wr_host[id].pop_front());
      end

      // Records and ready levels
      if (err_valid && err_ready) begin
        take_record(err_record);
      end
      m_axi_arready <= release_ready || (!hold_ready && $urandom_range(3) != 0);
      m_axi_awready <= !hold_ready && $urandom_range(3) != 0;
      m_axi_wready  <= $urandom_range(3) != 0;
      err_ready     <= $urandom_range(1) != 0;
    end
  end

  // Follow the enables a cycle late, as the block registers them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_master_en_seen <= '0;
    end else begin
      bus_master_en_seen <= bus_master_en;
    end
  end

  // Drive the read stops from the bench's request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_id_stopped <= '0;
    end else begin
      rd_id_stopped <= stop_request;
    end
  end

  // Count held reads cancelled by a stop in the cycle that frees the address register
  always @(posedge clk) begin
    if (rst_n && u_dut.u_rd.u_addr.cancel && u_dut.u_rd.u_addr.main_load) begin
      stopped_releases++;
    end
  end

  // Change bus mastering now and then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_master_en <= '1;
    end else if (directed) begin
      bus_master_en <= directed_en;
    end else if (cycle % 400 == 0) begin
      bus_master_en <= (NUM_FUNCS > 1) ? ($urandom() | $urandom()) :
          MAX_FUNCS'($urandom_range(3) != 0);
    end
  end

  // Wait for every access and record to finish
  task automatic wait_idle();
    int busy;
    forever begin
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < CLIENTS; c++) begin
        busy += reads_left[c] + writes_left[c] + w_todo[c].size();
        busy += int'(ar_valid_q[c]) + int'(aw_valid_q[c]);
      end
      busy += int'(u_dut.rd_slice_valid) + int'(u_dut.wr_slice_valid);
      for (int f = 0; f < MAX_FUNCS; f++) begin
        busy += outstanding[f];
      end
      if (busy == 0 && records.size() == 0 && early_records.size() == 0) begin
        break;
      end
      if (cycle > TIMEOUT_CYCLES) begin
        fail($sformatf("timeout with %0d accesses and %0d records open", busy, records.size()));
      end
    end
    if (maybe_records.size() != 0) begin
      fail($sformatf("%0d accesses neither issued nor answered inside", maybe_records.size()));
    end
  endtask

  // Run random traffic, then clear the enables behind a held address
  initial begin
    int ar_before;
    int aw_before;
    int cancels_before;
    int quiet_before;
    int releases_before;
    done       = 1'b0;
    directed   = 1'b0;
    stop_request = '0;
    hold_ready = 1'b0;
    release_ready = 1'b0;
    stopped_releases = 0;
    @(posedge rst_n);
    wait_idle();
    $display("tb_mbo_host_port: %s: random traffic done, %0d cancels", NAME, cancels);

    // Stall both address channels with addresses queued, then clear bus master enable
    $display("tb_mbo_host_port: %s: held address phase", NAME);
    directed_en = '1;
    directed    = 1'b1;
    repeat (4) @(posedge clk);
    hold_ready     = 1'b1;
    ar_before      = ar_issued;
    aw_before      = aw_issued;
    cancels_before = cancels;
    reads_left[0]  = HELD_ACCESSES;
    writes_left[0] = HELD_ACCESSES;
    repeat (HOLD_CYCLES) @(posedge clk);
    directed_en = '0;
    repeat (CLEAR_CYCLES) @(posedge clk);
    hold_ready = 1'b0;
    wait_idle();
    if (ar_issued - ar_before != 1 || aw_issued - aw_before != 1) begin
      fail($sformatf("%0d reads and %0d writes issued behind the held address, expected 1 each",
                     ar_issued - ar_before, aw_issued - aw_before));
    end
    if (cancels - cancels_before != 2) begin
      fail($sformatf("%0d held addresses cancelled, expected 2", cancels - cancels_before));
    end
    // Stall the read channel with read mover reads queued, then stop every read mover ID
    $display("tb_mbo_host_port: %s: stopped read phase", NAME);
    directed_en = '1;
    repeat (4) @(posedge clk);
    hold_ready    = 1'b1;
    ar_before     = ar_issued;
    quiet_before  = quiet_answers;
    reads_left[0] = HELD_ACCESSES;
    repeat (HOLD_CYCLES) @(posedge clk);
    stop_request = '1;
    repeat (CLEAR_CYCLES) @(posedge clk);
    hold_ready = 1'b0;
    wait_idle();
    stop_request = '0;
    if (ar_issued - ar_before != 1 || quiet_answers - quiet_before != HELD_ACCESSES - 1) begin
      fail($sformatf("%0d reads issued and %0d answered inside after the stop, expected 1 and %0d",
                     ar_issued - ar_before, quiet_answers - quiet_before, HELD_ACCESSES - 1));
    end

    // Stop every read mover ID in the cycle that opens AR ready again
    // The held read is then stopped just as the address register frees, and it must be
    // cancelled rather than moved on offer.
    $display("tb_mbo_host_port: %s: stop at release phase", NAME);
    repeat (4) @(posedge clk);
    hold_ready      = 1'b1;
    ar_before       = ar_issued;
    quiet_before    = quiet_answers;
    releases_before = stopped_releases;
    reads_left[0]   = HELD_ACCESSES;
    repeat (HOLD_CYCLES) @(posedge clk);
    stop_request  = '1;
    hold_ready    = 1'b0;
    release_ready = 1'b1;
    @(posedge clk);
    release_ready = 1'b0;
    wait_idle();
    stop_request = '0;
    if (ar_issued - ar_before != 1 || quiet_answers - quiet_before != HELD_ACCESSES - 1) begin
      fail($sformatf("%0d reads issued and %0d answered inside after the stop at release, expected 1 and %0d",
                     ar_issued - ar_before, quiet_answers - quiet_before, HELD_ACCESSES - 1));
    end
    if (stopped_releases == releases_before) begin
      fail("no held read was stopped in the cycle that freed the address register");
    end
    $display("tb_mbo_host_port: %s: stop at release phase done, %0d held reads cancelled as the register freed",
             NAME, stopped_releases - releases_before);
    repeat (4) @(posedge clk);
    if (fn_idle != '1) begin
      fail("functions not idle at the end");
    end
    if (r_blocked_beats == 0 || b_blocked == 0 || r_real_beats == 0 || b_real == 0) begin
      fail("a response kind was never exercised");
    end
    $display(
        "tb_mbo_host_port: %s: %0d real and %0d blocked read beats, %0d real and %0d blocked writes, %0d records, %0d stopped reads",
        NAME, r_real_beats, r_blocked_beats, b_real, b_blocked, records_seen, quiet_answers);
    done = 1'b1;
  end

endmodule
