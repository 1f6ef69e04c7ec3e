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
  localparam int COMMIT_WRITES = 10;
  localparam int CLEAR_GUARD = 4;
  localparam int STRICT_WRITES = 160;
  localparam int STRICT_SINGLES = 3;
  localparam int STRICT_STALL_CYCLES = 1000;

  // Writes granted before a bus master clear that can still be issued (interface
  // specification, Host AXI4 manager)
  localparam int BME_WRITE_BOUND = 9;

  // Progress of a write burst on the bus W channel
  localparam int BUS_NONE = 0;
  localparam int BUS_STARTED = 1;
  localparam int BUS_DONE = 2;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 fn;
    bit                 blocked;
    bit                 issued;
    bit                 quiet;
    int                 accept_cycle;
    int                 serial;
  } access_t;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 id;
    int                 fn;
    bit                 sent;
    int                 accept_cycle;
    int                 begin_cycle;
    int                 offer_cycle;
    bit                 accepted;
    bit                 cancelled;
    int                 bus_state;
  } write_t;

  typedef struct {
    logic [HADDR_W-1:0] addr;
    int                 len;
    int                 beat;
    int                 ready_cycle;
  } host_access_t;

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
  write_t                       writes          [     int];
  int                           client_grants   [  CLIENTS] [$];
  int                           aw_wait         [        $];
  int                           aw_accept       [        $];
  int                           w_wait          [        $];
  int                           b_order         [        $];
  int                           w_current;
  int                           w_current_beat;
  int                           next_serial;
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
  logic         [  CLIENTS-1:0] hold_w;
  int                           w_len_min;
  int                           w_len_max;
  bit                           w_short;
  int                           w_single_run;
  int                           w_todo_max;
  int                           w_valid_pct;
  int                           aw_ready_pct;
  int                           bme_period;
  int                           late_offers;
  bit                           churn;
  bit                           ids_in_turn;
  int                           id_turn         [  CLIENTS];
  int                           w_early;
  logic                         aw_ready_q;
  logic                         aw_coin;
  logic                         strict_q;
  logic                         fallback_q;
  bit                           strict;
  bit                           strict_fallback;
  int                           strict_last_beat;
  int                           w_lead;
  int                           w_lead_max;
  int                           aw_handshakes;
  logic         [MAX_FUNCS-1:0] directed_en;
  int                           ar_issued;
  int                           aw_issued;
  int                           rd_cancels;
  int                           wr_cancels;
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

  // Pick a write ID, in turn when the next write must not wait for an older one of its ID
  function automatic int pick_id(input int c);
    if (!ids_in_turn) return int'($urandom_range(id_count(c) - 1));
    id_turn[c] = (id_turn[c] + 1) % id_count(c);
    return id_turn[c];
  endfunction

  // Pick a burst length, some of them one or two beats long when short bursts are mixed in
  // A run of single beats can be asked for first, which puts W ahead of the AWs at once.
  function automatic int pick_len();
    if (w_single_run > 0) begin
      w_single_run--;
      return 0;
    end
    if (w_short && $urandom_range(3) == 0) return int'($urandom_range(1));
    return int'($urandom_range(w_len_max, w_len_min));
  endfunction

  function automatic logic [HADDR_W-1:0] pick_addr();
    return {$urandom(), $urandom()} & ~64'h1F;
  endfunction

  task automatic fail(input string message);
    $fatal(1, "FAIL tb_mbo_host_port: %s: %s (cycle %0d)", NAME, message, cycle);
  endtask

  // Note an accepted request and the error record owed for a blocked function
  // An access taken while its function is enabled is expected on the bus, unless the enable
  // clears before the access goes on offer. Every write is kept in grant order as well, for
  // the W beats its client sends and, if it was sent, for its AW and W bursts on the bus.
  function automatic void accept(input bit write, input int client, input mbo_ax_t request);
    access_t access;
    access.addr         = request.addr;
    access.len          = int'(request.len);
    access.fn           = int'(request.fn);
    access.blocked      = !bus_master_en_seen[(NUM_FUNCS>1)?request.fn : '0];
    access.issued       = 1'b0;
    access.quiet        = !write && !access.blocked && int'(request.id) < ID_RD_NUM &&
        rd_id_stopped[request.id];
    access.accept_cycle = cycle;
    access.serial       = -1;
    if (access.quiet) access.blocked = 1'b1;
    if (write) begin
      access.serial = next_serial++;
      writes[access.serial] = '{addr: access.addr, len: access.len, id: int'(request.id),
                                fn: access.fn, sent: !access.blocked, accept_cycle: cycle,
                                begin_cycle: -1, offer_cycle: -1, accepted: 1'b0,
                                cancelled: 1'b0, bus_state: BUS_NONE};
      client_grants[client].push_back(access.serial);
      if (!access.blocked) begin
        aw_wait.push_back(access.serial);
        w_wait.push_back(access.serial);
        b_order.push_back(access.serial);
      end
    end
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
    if (write) begin
      wr_expect[id][0].blocked = 1'b1;
      cancel_write(access.serial, "answered inside");
    end else begin
      rd_expect[id][0].blocked = 1'b1;
    end
    record = find_record(early_records, access.fn, access.addr[31:0]);
    if (record >= 0) begin
      early_records.delete(record);
    end else begin
      record = find_record(maybe_records, access.fn, access.addr[31:0]);
      if (record < 0) fail($sformatf("cancelled access at %h has no record", access.addr));
      records.push_back(maybe_records[record]);
      maybe_records.delete(record);
    end
    if (write) wr_cancels++;
    else rd_cancels++;
  endtask

  // Check that a new address goes on offer only for an enabled function and a live read
  // A write whose first W beat was taken before its AW went on offer can no longer be
  // cancelled, so it may be offered after its function lost bus master enable.
  task automatic check_offer(input string channel, input logic [FN_W-1:0] fn,
                             input logic [HID_W-1:0] id, input bit committed);
    if (!en_seen_last[(NUM_FUNCS>1)?fn : '0] && !committed) begin
      fail($sformatf("%s offered for fn %0d after its bus master enable cleared", channel, fn));
    end
    if (channel == "AR" && int'(id) < ID_RD_NUM && stop_seen_last[id]) begin
      fail($sformatf("AR offered for ID %0d after it was stopped", id));
    end
  endtask

  // Mark a sent write as answered inside the block
  // Only a write whose function lost bus master enable after its grant, and whose AW and W
  // beats never reached the bus, can be cancelled.
  task automatic cancel_write(input int serial, input string seen);
    write_t write;
    write = writes[serial];
    if (write.cancelled) return;
    if (!write.sent) begin
      fail($sformatf("write at %h blocked at its grant %s again", write.addr, seen));
    end
    if (disabled_cycle[write.fn] < write.accept_cycle) begin
      fail($sformatf("write at %h %s with bus master enable set since its grant", write.addr,
                     seen));
    end
    if (write.offer_cycle >= 0 || write.bus_state != BUS_NONE) begin
      fail($sformatf("write at %h %s after its AW (cycle %0d) or W beats reached the bus",
                     write.addr, seen, write.offer_cycle));
    end
    writes[serial].cancelled = 1'b1;
  endtask

  // Match a new AW offer to the oldest waiting sent write
  // Writes passed over were cancelled inside the block.
  task automatic offer_aw();
    int serial;
    serial = -1;
    while (aw_wait.size() > 0 && serial < 0) begin
      serial = aw_wait.pop_front();
      if (writes[serial].cancelled) begin
        serial = -1;
      end else if (writes[serial].addr != m_axi_awaddr || writes[serial].len != int'(m_axi_awlen)
                   || writes[serial].id != int'(m_axi_awid)
                   || writes[serial].fn != int'(m_axi_awuser)) begin
        cancel_write(serial, "passed over by a later AW");
        serial = -1;
      end
    end
    if (serial < 0) begin
      fail($sformatf("AW of ID %0d at %h matches no waiting write", m_axi_awid, m_axi_awaddr));
    end
    check_offer("AW", m_axi_awuser, m_axi_awid, writes[serial].begin_cycle >= 0);
    if (!en_seen_last[(NUM_FUNCS>1)?m_axi_awuser : '0]) late_offers++;
    writes[serial].offer_cycle = cycle;
    aw_accept.push_back(serial);
  endtask

  // Take a bus W beat for the oldest uncancelled sent write
  // W beats can run ahead of their AW, so a burst is told by its data. A burst passed over
  // was cancelled inside the block.
  task automatic take_bus_w();
    if (w_current < 0) begin
      while (w_wait.size() > 0 && w_current < 0) begin
        w_current = w_wait.pop_front();
        if (writes[w_current].cancelled) begin
          w_current = -1;
        end else if (m_axi_wdata != line_data(writes[w_current].addr) || m_axi_wstrb != '1) begin
          cancel_write(w_current, "passed over on the W channel");
          w_current = -1;
        end
      end
      if (w_current < 0) begin
        fail("W beat that belongs to no waiting write");
      end
      writes[w_current].bus_state = BUS_STARTED;
      w_current_beat = 0;
      if (writes[w_current].offer_cycle < 0) w_early++;
    end
    if (m_axi_wdata != line_data(writes[w_current].addr + HADDR_W'(32 * w_current_beat))
        || m_axi_wstrb != '1) begin
      fail($sformatf("W beat %0d of ID %0d carries wrong data", w_current_beat,
                     writes[w_current].id));
    end
    if (m_axi_wlast != (w_current_beat == writes[w_current].len)) begin
      fail($sformatf("WLAST at beat %0d of %0d", w_current_beat, writes[w_current].len));
    end
    if (m_axi_wlast) begin
      writes[w_current].bus_state = BUS_DONE;
      if (!writes[w_current].accepted) w_lead++;
      if (w_lead > w_lead_max) w_lead_max = w_lead;
      w_current = -1;
    end else begin
      w_current_beat++;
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
      aw_ready_q    <= 1'b0;
      aw_coin       <= 1'b0;
      strict_q      <= 1'b0;
      fallback_q    <= 1'b0;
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
      w_current     = -1;
      cycle = 0;
    end else begin
      int candidates[$];
      cycle++;

      // Check new offers against last cycle's enables
      if (m_axi_arvalid && !ar_offer_open) check_offer("AR", m_axi_aruser, m_axi_arid, 1'b0);
      if (m_axi_awvalid && !aw_offer_open) offer_aw();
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
        if (u_dut.rd_ar_valid[c] && u_dut.rd_ar_ready[c]) accept(1'b0, c, u_dut.rd_ar[c]);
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
        if (u_dut.wr_aw_valid[c] && u_dut.wr_aw_ready[c]) accept(1'b1, c, u_dut.wr_aw[c]);
        if (!aw_valid_q[c] || aw_ready[c]) begin
          if (writes_left[c] > 0 && w_todo[c].size() < w_todo_max && $urandom_range(3) != 0) begin
            access_t access;
            mbo_ax_t request;
            request = '{
                id: HID_W'(id_base(c) + pick_id(c)),
                addr: pick_addr(),
                len: HLEN_W'(pick_len()),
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
          if (client_grants[c].size() == 0) begin
            fail($sformatf("W beat taken from client %0d without a granted write", c));
          end
          if (w_beat[c] == 0) writes[client_grants[c][0]].begin_cycle = cycle;
          if (w_q[c].last) begin
            void'(w_todo[c].pop_front());
            void'(client_grants[c].pop_front());
            w_beat[c] = 0;
          end else begin
            w_beat[c]++;
          end
        end
        if (!w_valid_q[c] || w_ready[c]) begin
          if (w_todo[c].size() > 0 && !hold_w[c] && $urandom_range(99) < w_valid_pct) begin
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
        int serial;
        id = int'(m_axi_awid);
        if (wr_host_expect[id].size() == 0) begin
          fail($sformatf("AW ID %0d not expected on the bus", id));
        end
        mark_issued(1'b1, id, m_axi_awaddr);
        access = wr_host_expect[id].pop_front();
        aw_issued++;
        aw_handshakes++;
        if (m_axi_awaddr != access.addr || int'(m_axi_awlen) != access.len
            || int'(m_axi_awuser) != access.fn || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) begin
          fail($sformatf("AW ID %0d fields differ from the client request", id));
        end
        serial = aw_accept.pop_front();
        writes[serial].accepted = 1'b1;
        if (writes[serial].bus_state == BUS_DONE) w_lead--;
      end

      // Host: write data in grant order, ahead of its AW or behind it
      if (m_axi_wvalid && m_axi_wready) begin
        take_bus_w();
        strict_last_beat = cycle;
      end

      // Answer each write once both its AW and its W burst are taken
      while (b_order.size() > 0 && (writes[b_order[0]].cancelled ||
             (writes[b_order[0]].accepted && writes[b_order[0]].bus_state == BUS_DONE))) begin
        int serial;
        serial = b_order.pop_front();
        if (!writes[serial].cancelled) begin
          wr_host[writes[serial].id].push_back('{addr: writes[serial].addr, len: 0, beat: 0,
                                               ready_cycle: cycle + int'($urandom_range(20))});
        end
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
      aw_ready_q    <= !hold_ready && $urandom_range(99) < aw_ready_pct;
      aw_coin       <= $urandom_range(9) == 0;
      strict_q      <= strict;
      fallback_q    <= strict_fallback;
      m_axi_wready  <= strict || $urandom_range(3) != 0;
      err_ready     <= $urandom_range(1) != 0;
    end
  end

  // Accept AWs only in cycles with WVALID high while strict
  // Such a subordinate stalls any manager once a burst's beats are all taken ahead of its AW
  // and no more beats follow, so it accepts any AW once every beat of the phase is taken.
  assign m_axi_awready = strict_q ? aw_coin && (m_axi_wvalid || fallback_q) : aw_ready_q;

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
  // In the churn phase the W beats also come fast or slow from one period to the next, so that
  // held writes are committed in some periods and wait uncommitted in others.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_master_en <= '1;
    end else if (directed) begin
      bus_master_en <= directed_en;
    end else if (cycle % bme_period == 0) begin
      bus_master_en <= (NUM_FUNCS > 1) ? ($urandom() | $urandom()) :
          MAX_FUNCS'($urandom_range(3) != 0);
      if (churn) w_valid_pct <= ($urandom_range(1) != 0) ? 100 : 10;
    end
  end

  // Tell whether every beat of every write has been taken and no more writes will come
  function automatic bit writes_drained();
    if (u_dut.wr_slice_valid || w_current >= 0) return 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (writes_left[c] != 0 || aw_valid_q[c] || client_grants[c].size() != 0) return 1'b0;
    end
    foreach (w_wait[i]) begin
      if (!writes[w_wait[i]].cancelled) return 1'b0;
    end
    return 1'b1;
  endfunction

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
      if (strict && !strict_fallback) begin
        if (writes_drained()) begin
          strict_fallback = 1'b1;
          $display("tb_mbo_host_port: %s: every W beat taken by cycle %0d, AWREADY no longer waits for WVALID",
                   NAME, cycle);
        end else if (cycle - strict_last_beat > STRICT_STALL_CYCLES) begin
          fail($sformatf("no W beat for %0d cycles while AWREADY waits for WVALID, %0d AWs offered and not taken",
                         cycle - strict_last_beat, aw_accept.size()));
        end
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

    // Every sent write was issued in full or answered inside
    while (aw_wait.size() > 0 && writes[aw_wait[0]].cancelled) void'(aw_wait.pop_front());
    while (w_wait.size() > 0 && writes[w_wait[0]].cancelled) void'(w_wait.pop_front());
    if (aw_wait.size() != 0 || w_wait.size() != 0 || aw_accept.size() != 0 ||
        b_order.size() != 0 || w_current >= 0 || w_lead != 0) begin
      fail($sformatf("writes left on the bus: %0d AWs and %0d W bursts waiting, %0d AWs offered, %0d unanswered, W lead %0d",
                     aw_wait.size(), w_wait.size(), aw_accept.size(), b_order.size(), w_lead));
    end
  endtask

  // Check the writes of a phase against a bus master clear
  // A write granted before the clear must still be issued once its AW was on offer or its
  // first W beat was taken before the clear, and must be answered inside otherwise.
  task automatic check_clear(input string phase, input int first, input int clear_cycle,
                             input int min_kept, input int min_cancelled);
    int granted;
    int kept;
    int cancelled;
    granted   = 0;
    kept      = 0;
    cancelled = 0;
    for (int serial = first; serial < next_serial; serial++) begin
      write_t write;
      bit     keep;
      write = writes[serial];
      if (!write.sent) continue;
      if ((write.accept_cycle > clear_cycle - CLEAR_GUARD &&
           write.accept_cycle < clear_cycle + CLEAR_GUARD) ||
          (write.begin_cycle > clear_cycle - CLEAR_GUARD &&
           write.begin_cycle < clear_cycle + CLEAR_GUARD)) begin
        fail($sformatf("%s phase: write at %h granted at cycle %0d or begun at %0d, too near the clear at %0d",
                       phase, write.addr, write.accept_cycle, write.begin_cycle, clear_cycle));
      end
      if (write.accept_cycle > clear_cycle) continue;
      granted++;
      keep = (write.begin_cycle >= 0 && write.begin_cycle < clear_cycle) ||
          (write.offer_cycle >= 0 && write.offer_cycle < clear_cycle);
      if (keep && !write.accepted) begin
        fail($sformatf("%s phase: write at %h begun or offered before the clear was not issued",
                       phase, write.addr));
      end
      if (!keep && !write.cancelled) begin
        fail($sformatf("%s phase: write at %h neither begun nor offered before the clear was issued",
                       phase, write.addr));
      end
      kept += int'(keep);
      cancelled += int'(write.cancelled);
    end
    $display("tb_mbo_host_port: %s: %s phase: %0d writes granted before the clear, %0d issued and %0d answered inside",
             NAME, phase, granted, kept, cancelled);
    if (kept > BME_WRITE_BOUND) begin
      fail($sformatf("%s phase: %0d writes issued from before the clear, at most %0d allowed", phase,
                     kept, BME_WRITE_BOUND));
    end
    if (kept < min_kept || cancelled < min_cancelled) begin
      fail($sformatf("%s phase: %0d writes issued and %0d cancelled, at least %0d and %0d expected",
                     phase, kept, cancelled, min_kept, min_cancelled));
    end
  endtask

  // Run random traffic, a subordinate that takes AWs only with WVALID, then clear the enables
  // behind held addresses
  initial begin
    int ar_before;
    int rd_cancels_before;
    int quiet_before;
    int releases_before;
    int handshakes_before;
    int wr_cancels_before;
    int offers_before;
    int first;
    int clear_cycle;
    done       = 1'b0;
    directed   = 1'b0;
    stop_request = '0;
    hold_ready = 1'b0;
    release_ready = 1'b0;
    hold_w     = '0;
    w_len_min  = 0;
    w_len_max  = 7;
    w_short    = 1'b0;
    w_single_run = 0;
    w_todo_max = 4;
    w_valid_pct = 75;
    aw_ready_pct = 75;
    bme_period = 400;
    late_offers = 0;
    churn      = 1'b0;
    ids_in_turn = 1'b0;
    id_turn    = '{default: 0};
    w_early    = 0;
    strict     = 1'b0;
    strict_fallback = 1'b0;
    strict_last_beat = 0;
    w_lead     = 0;
    w_lead_max = 0;
    aw_handshakes = 0;
    next_serial = 0;
    stopped_releases = 0;
    @(posedge rst_n);
    wait_idle();
    $display("tb_mbo_host_port: %s: random traffic done, %0d read and %0d write cancels", NAME,
             rd_cancels, wr_cancels);

    // Take AWs only with WVALID high, in a tenth of such cycles, from all three write clients
    $display("tb_mbo_host_port: %s: AW with W phase", NAME);
    directed_en = '1;
    directed    = 1'b1;
    repeat (4) @(posedge clk);
    w_len_min         = 39;
    w_len_max         = 63;
    w_short           = 1'b1;
    w_single_run      = STRICT_SINGLES;
    w_todo_max        = 1;
    ids_in_turn       = 1'b1;
    w_lead_max        = 0;
    w_early           = 0;
    handshakes_before = aw_handshakes;
    strict_last_beat  = cycle;
    strict            = 1'b1;
    for (int c = 0; c < CLIENTS; c++) writes_left[c] = STRICT_WRITES;
    wait_idle();
    strict          = 1'b0;
    strict_fallback = 1'b0;
    w_len_min       = 0;
    w_len_max       = 7;
    w_short         = 1'b0;
    w_todo_max      = 4;
    $display("tb_mbo_host_port: %s: AW with W phase done, %0d AW handshakes, %0d bursts begun ahead of their AW offer, up to %0d taken ahead of their AW",
             NAME, aw_handshakes - handshakes_before, w_early, w_lead_max);
    if (w_early == 0) begin
      fail("no W burst began ahead of its AW offer");
    end

    // Clear bus mastering often while AWs wait and W beats come fast or slowly
    // Held writes are then cancelled or committed by their first beat in every order.
    $display("tb_mbo_host_port: %s: bus master churn phase", NAME);
    directed          = 1'b0;
    ids_in_turn       = 1'b0;
    wr_cancels_before = wr_cancels;
    offers_before     = late_offers;
    bme_period        = 60;
    aw_ready_pct      = 8;
    churn             = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      reads_left[c]  = READS_PER_CLIENT / 3;
      writes_left[c] = WRITES_PER_CLIENT;
    end
    wait_idle();
    churn        = 1'b0;
    bme_period   = 400;
    aw_ready_pct = 75;
    w_valid_pct  = 75;
    ids_in_turn  = 1'b1;
    directed_en  = '1;
    directed     = 1'b1;
    $display("tb_mbo_host_port: %s: bus master churn phase done, %0d writes cancelled, %0d AWs offered after their enable cleared",
             NAME, wr_cancels - wr_cancels_before, late_offers - offers_before);
    if (wr_cancels == wr_cancels_before || late_offers == offers_before) begin
      fail("no held write was cancelled or none was offered after its enable cleared");
    end

    // Stall both address channels with addresses queued and W held, then clear bus master enable
    $display("tb_mbo_host_port: %s: held address phase", NAME);
    repeat (4) @(posedge clk);
    hold_ready        = 1'b1;
    hold_w[0]         = 1'b1;
    ar_before         = ar_issued;
    rd_cancels_before = rd_cancels;
    first             = next_serial;
    reads_left[0]     = HELD_ACCESSES;
    writes_left[0]    = HELD_ACCESSES;
    repeat (HOLD_CYCLES) @(posedge clk);
    clear_cycle = cycle;
    directed_en = '0;
    repeat (CLEAR_CYCLES) @(posedge clk);
    hold_ready = 1'b0;
    hold_w     = '0;
    wait_idle();
    if (ar_issued - ar_before != 1 || rd_cancels - rd_cancels_before != 1) begin
      fail($sformatf("%0d reads issued and %0d cancelled behind the held address, expected 1 each",
                     ar_issued - ar_before, rd_cancels - rd_cancels_before));
    end
    check_clear("held address", first, clear_cycle, 1, 2);

    // Stall the AW channel while W runs, then clear bus master enable
    $display("tb_mbo_host_port: %s: committed write phase", NAME);
    directed_en = '1;
    repeat (4) @(posedge clk);
    hold_ready     = 1'b1;
    first          = next_serial;
    writes_left[0] = COMMIT_WRITES;
    repeat (3 * HOLD_CYCLES) @(posedge clk);
    clear_cycle = cycle;
    directed_en = '0;
    repeat (CLEAR_CYCLES) @(posedge clk);
    hold_ready = 1'b0;
    wait_idle();
    check_clear("committed write", first, clear_cycle, 3, 0);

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
