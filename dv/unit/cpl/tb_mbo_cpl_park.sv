// Completion engine and CQ context bench

module tb_mbo_cpl_park;
  import mbo_pkg::*;
  import tb_mbo_delay_pkg::*;

  localparam int CLOCK_HALF_PS = 870;
  localparam int NUM_FUNCS = PF_FUNCS;
  localparam int IOQ_PER_FUNC = PF_IOQ_PER_FUNC;
  localparam int NUM_TAGS = num_tags_of(NUM_FUNCS);
  localparam int TABLE_LATENCY = 3;
  localparam int DRAIN_LATENCY = 2;
  localparam int CLOSE_LATENCY = 2;
  localparam int B_LATENCY = 12;
  localparam int CQE_BOUND = 600;
  localparam int QUIET_CYCLES = 400;
  localparam int SWEEP_FIRST = -8;
  localparam int SWEEP_LAST = 16;
  localparam int RACE_CQ = 1;
  localparam int PARK_CQ = 5;
  localparam int OTHER_CQ = 6;
  localparam int RACE_SIZE = 4;
  localparam int OTHER_SIZE = 64;
  localparam int SPREAD_CQS[3] = '{31, 32, 70};
  localparam int LONE_CQ = 128;
  localparam int GROUP_BURST = 12;
  localparam logic [31:0] CID_MASK = 32'h5A00;
  localparam int SHARED_CQ = 40;
  localparam int GONE_SQ = 40;
  localparam int KEPT_SQ = 41;
  localparam int AGAIN_CQ = 42;
  localparam int HELD_COMMANDS = 6;
  localparam int STOP_CQ = 43;
  localparam int STOP_FILL = 40;
  localparam int STOP_WAIT = 200;
  // Handshake to stop: skid, claim reply of the table stand-in, stop register
  localparam int STOP_BOUND = 1 + TABLE_LATENCY + 1 + 1;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  `include "dv/unit/common/tb_mbo_clock.svh"

  // ------------------------------------------------------------------
  // Ports
  // ------------------------------------------------------------------

  `include "dv/unit/common/tb_mbo_qctx_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_wr_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_qctx_dut.svh"
  `include "dv/unit/common/tb_mbo_cpl_dut.svh"

  // Tie off the ports that no stand-in drives
  assign arb_qctx_claim_valid    = 1'b0;
  assign arb_qctx_claim          = '0;
  assign fetch_qctx_retire_valid = 1'b0;
  assign fetch_qctx_retire       = '0;
  assign parse_qctx_checked_valid = 1'b0;
  assign parse_qctx_checked_gq    = '0;
  assign qctx_fn_state            = ctrl_all_fn_state;
  assign err_qctx_ready          = 1'b1;
  assign wr_cpl_drain_ready      = 1'b1;
  assign wr_cpl_derr_valid       = 1'b0;
  assign wr_cpl_derr             = '0;
  assign hport_cpl_aw_ready      = 1'b1;
  assign hport_cpl_w_ready       = 1'b1;

  // ------------------------------------------------------------------
  // Bench state
  // ------------------------------------------------------------------

  typedef struct {
    logic [7:0] code;
    int         tag;
  } record_t;

  int                         cycle;
  int                         errors;

  // Command table
  int                         table_state          [NUM_TAGS];
  mbo_cmd_ent_t               table_entry          [NUM_TAGS];
  bit                         table_stale          [NUM_TAGS];
  bit                         h2d_held             [NUM_TAGS];
  bit                         close_seen           [NUM_TAGS];
  int                         frees;

  // Host view of each CQ
  longint                     cq_base              [int];
  int                         cq_size              [int];
  int                         cq_posted            [int];
  int                         cq_consumed          [int];
  bit                         cq_phase             [int];
  int                         cqe_order            [int]      [$];

  // CQE and completion tracking
  longint                     aw_queue             [       $];
  mbo_cpl_req_t               req_queue            [       $];
  bit                         cqe_expected         [NUM_TAGS];
  int                         cqe_cycle            [NUM_TAGS];
  int                         req_cycle            [NUM_TAGS];
  logic         [       31:0] cqe_dw0              [NUM_TAGS];
  logic         [       14:0] cqe_status           [NUM_TAGS];
  int                         cqe_seen;
  int                         intr_seen;
  int                         intr_while_disabling;
  int                         cqe_while_disabling;
  record_t                    record_log           [       $];
  int                         post_full_count      [int];
  int                         post_fire_cycle      [int];
  int                         commit_cycle;
  logic         [EPOCH_W-1:0] epoch;

  // Bench view of the queue bindings
  int                         sq_bound             [int];
  int                         cq_creates           [int];
  int                         cqe_sqid             [NUM_TAGS];
  int                         accept_cycle         [int];
  int                         rd_stop_cycle        [int];
  int                         walk_stop_cycle      [int];

  function automatic void fail(string message);
    errors++;
    $display("FAIL tb_mbo_cpl_park: cycle %0d: %s", cycle, message);
  endfunction

  // ------------------------------------------------------------------
  // Stand-ins, evaluated on the clock edge
  // ------------------------------------------------------------------

  delay_line #(mbo_cpl_claim_rsp_t) claim_line = new();
  delay_line #(mbo_tag_t)           drain_line = new();
  delay_line #(mbo_tag_t)           close_line = new();
  delay_line #(mbo_b_t)             b_line = new();

  task automatic model_table();
    mbo_cpl_claim_rsp_t claim_rsp;
    mbo_tag_t done;
    parse_cpl_claim_rsp_valid <= 1'b0;
    wr_cpl_drain_done_valid   <= 1'b0;
    rd_cpl_close_done_valid   <= 1'b0;
    if (cpl_parse_claim_valid && parse_cpl_claim_ready) begin
      mbo_cpl_claim_rsp_t rsp;
      int tag;
      tag       = int'(cpl_parse_claim_tag);
      rsp.owned = table_state[tag] == 1;
      rsp.stale = table_stale[tag];
      rsp.entry = table_entry[tag];
      if (table_state[tag] == 1) table_state[tag] = 2;
      claim_line.push(cycle + TABLE_LATENCY, rsp);
    end
    if (claim_line.pop(cycle, claim_rsp)) begin
      parse_cpl_claim_rsp_valid <= 1'b1;
      parse_cpl_claim_rsp       <= claim_rsp;
    end
    if (cpl_wr_drain_valid) drain_line.push(cycle + DRAIN_LATENCY, cpl_wr_drain);
    if (drain_line.pop(cycle, done)) begin
      wr_cpl_drain_done_valid <= 1'b1;
      wr_cpl_drain_done       <= done;
    end
    if (cpl_rd_close_valid) begin
      close_line.push(cycle + CLOSE_LATENCY, cpl_rd_close);
      close_seen[cpl_rd_close.tag] = 1'b1;
    end
    // Hold the close answer while the tag still has H2D beats, as the read mover does
    if (close_line.ready(cycle) && !h2d_held[close_line.front().tag]) begin
      void'(close_line.pop(cycle, done));
      rd_cpl_close_done_valid <= 1'b1;
      rd_cpl_close_done       <= done;
    end
    if (cpl_parse_free_valid && parse_cpl_free_ready) begin
      int tag;
      tag = int'(cpl_parse_free_tag);
      if (table_state[tag] != 2) fail($sformatf("free of tag %0d not in completion", tag));
      if (cqe_expected[tag]) fail($sformatf("tag %0d freed before its CQE", tag));
      table_state[tag] = 0;
      table_stale[tag] = 1'b0;
      frees++;
    end
    parse_cpl_claim_ready <= 1'b1;
    parse_cpl_free_ready  <= 1'b1;
  endtask

  // Check a CQE against the host view of its CQ
  task automatic commit_cqe(longint addr, mbo_w_t w);
    logic [127:0] entry;
    int cq;
    int slot;
    int tag;
    cq = -1;
    foreach (cq_base[c]) begin
      if (addr >= cq_base[c] && addr < cq_base[c] + 16 * longint'(cq_size[c])) cq = c;
    end
    entry = addr[4] ? w.data[255:128] : w.data[127:0];
    tag   = int'(entry[111:96] ^ 16'(CID_MASK));
    cqe_seen++;
    if (ctrl_all_fn_state[0].disabling) cqe_while_disabling++;
    if (cq < 0) begin
      fail($sformatf("CQE for tag %0d at %h outside every CQ", tag, addr));
      return;
    end
    slot = int'((addr - cq_base[cq]) / 16);
    if (tag < 0 || tag >= NUM_TAGS || !cqe_expected[tag]) begin
      fail($sformatf("unexpected CQE for tag %0d on CQ %0d", tag, cq));
      return;
    end
    cqe_expected[tag] = 1'b0;
    cqe_cycle[tag] = cycle;
    if (slot != cq_posted[cq] % cq_size[cq]) begin
      fail($sformatf(
           "CQE of tag %0d in slot %0d, expected %0d", tag, slot, cq_posted[cq] % cq_size[cq]));
    end
    if (cq_posted[cq] - cq_consumed[cq] >= cq_size[cq] - 1) begin
      fail($sformatf("CQE of tag %0d overwrites an unread entry of CQ %0d", tag, cq));
    end
    if (entry[112] != cq_phase[cq]) fail($sformatf("CQE of tag %0d has the wrong phase", tag));
    if (entry[31:0] != cqe_dw0[tag]) fail($sformatf("CQE of tag %0d has the wrong DW0", tag));
    if (int'(entry[95:80]) != cqe_sqid[tag]) begin
      fail($sformatf("CQE of tag %0d names SQ %0d, expected %0d", tag, entry[95:80], cqe_sqid[tag]
           ));
    end
    if (entry[127:113] != cqe_status[tag]) begin
      fail($sformatf(
           "CQE of tag %0d has status %h, expected %h", tag, entry[127:113], cqe_status[tag]));
    end
    cq_posted[cq]++;
    if (cq_posted[cq] % cq_size[cq] == 0) cq_phase[cq] = !cq_phase[cq];
    cqe_order[cq].push_back(tag);
  endtask

  task automatic model_host();
    mbo_b_t b;
    hport_cpl_b_valid <= 1'b0;
    if (cpl_hport_aw_valid) aw_queue.push_back(longint'(cpl_hport_aw.addr));
    if (cpl_hport_w_valid) begin
      commit_cqe(aw_queue.pop_front(), cpl_hport_w);
      b_line.push(cycle + B_LATENCY, '{id: cpl_hport_aw.id, resp: RESP_OKAY});
    end
    if (b_line.pop(cycle, b)) begin
      hport_cpl_b_valid <= 1'b1;
      hport_cpl_b       <= b;
    end
  endtask

  task automatic model_requests();
    if (cpl_req_valid && cpl_req_ready) begin
      accept_cycle[int'(req_queue[0].tag)] = cycle;
      void'(req_queue.pop_front());
    end else if (cpl_req_valid) begin
      return;
    end
    cpl_req_valid <= 1'b0;
    if (req_queue.size() != 0) begin
      cpl_req_valid <= 1'b1;
      cpl_req       <= req_queue[0];
      req_cycle[req_queue[0].tag] = cycle;
    end
  endtask

  task automatic model_sinks();
    if (cpl_rd_stop_valid) rd_stop_cycle[int'(cpl_rd_stop.tag)] = cycle;
    if (cpl_walk_stop_valid) walk_stop_cycle[int'(cpl_walk_stop.tag)] = cycle;
    if (cpl_intr_cqe_valid) begin
      intr_seen++;
      if (ctrl_all_fn_state[0].disabling) intr_while_disabling++;
    end
    if (cpl_err_valid && err_cpl_ready) begin
      record_log.push_back('{code: cpl_err_record.code, tag: int'(cpl_err_record.info)});
    end
    if (cpl_qctx_post_valid && qctx_cpl_post_ready && !post_fire_cycle.exists(
            int'(cpl_qctx_post_gq)
        )) begin
      post_fire_cycle[int'(cpl_qctx_post_gq)] = cycle;
    end
    if (qctx_err_valid) begin
      fail($sformatf("unexpected queue context record %h", qctx_err_record.code));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_valid             <= 1'b0;
      cpl_req                   <= '0;
      parse_cpl_claim_ready     <= 1'b0;
      parse_cpl_claim_rsp_valid <= 1'b0;
      parse_cpl_claim_rsp       <= '0;
      parse_cpl_free_ready      <= 1'b0;
      wr_cpl_drain_done_valid   <= 1'b0;
      wr_cpl_drain_done         <= '0;
      rd_cpl_close_done_valid   <= 1'b0;
      rd_cpl_close_done         <= '0;
      hport_cpl_b_valid         <= 1'b0;
      hport_cpl_b               <= '0;
    end else begin
      // The cycle count is bench state read by the tasks below in the same edge.
      /* verilator lint_off BLKSEQ */
      cycle++;
      /* verilator lint_on BLKSEQ */
      model_table();
      model_host();
      model_requests();
      model_sinks();
    end
  end

  // Count full post replies per CQ, pairing replies with posts in order
  int post_gq_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_qctx_post_valid && qctx_cpl_post_ready)
        post_gq_queue.push_back(int'(cpl_qctx_post_gq));
      if (qctx_cpl_post_rsp_valid) begin
        int gq;
        gq = post_gq_queue.pop_front();
        if (qctx_cpl_post_rsp.valid && qctx_cpl_post_rsp.full) begin
          if (!post_full_count.exists(gq)) post_full_count[gq] = 0;
          post_full_count[gq]++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Test steps
  // ------------------------------------------------------------------

  task automatic queue_op(mbo_qop_e op, int gq, int size, int cq_gq, logic [3:0] status);
    @(negedge clk);
    ctrl_qctx_op_valid = 1'b1;
    ctrl_qctx_op = '{
        op: op,
        gq: GQ_W'(gq),
        fn: '0,
        base: 64'h0000_0001_0000_0000 + 64'h1_0000 * longint'(gq),
        size_m1: QPTR_W'(size - 1),
        cq_gq: GQ_W'(cq_gq),
        vector: VEC_W'(gq),
        ien: 1'b1,
        prio: '0
    };
    #1;
    while (!qctx_ctrl_op_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    ctrl_qctx_op_valid = 1'b0;
    while (!qctx_ctrl_op_done_valid) @(negedge clk);
    if (qctx_ctrl_op_status != status) begin
      fail($sformatf("queue op %0d on %0d answered %0d", op, gq, qctx_ctrl_op_status));
    end
    if (op == QOP_CREATE_SQ && status == FWS_OK) sq_bound[gq] = cq_gq;
    if (op == QOP_CREATE_CQ && status == FWS_OK) begin
      cq_creates[gq] = cq_creates.exists(gq) ? cq_creates[gq] + 1 : 1;
    end
    if (op == QOP_CREATE_CQ) begin
      cq_base[gq]     = 64'h0000_0001_0000_0000 + 64'h1_0000 * longint'(gq);
      cq_size[gq]     = size;
      cq_posted[gq]   = 0;
      cq_consumed[gq] = 0;
      cq_phase[gq]    = 1'b1;
      cqe_order[gq].delete();
    end
    if (op == QOP_DELETE_CQ) begin
      cq_base.delete(gq);
      cq_size.delete(gq);
    end
  endtask

  // Make a queue pair whose SQ and CQ share a queue ID
  task automatic make_pair(int gq, int size);
    queue_op(QOP_CREATE_CQ, gq, size, 0, FWS_OK);
    queue_op(QOP_CREATE_SQ, gq, 64, gq, FWS_OK);
  endtask

  // Fetch a command for the back end, binding it to its SQ's CQ as it stands now
  task automatic fetch(int tag, int sq, logic [EPOCH_W-1:0] command_epoch, bit stale,
                       logic [1:0] dir = DIR_NONE);
    int cq;
    if (table_state[tag] != 0) fail($sformatf("bench reuses busy tag %0d", tag));
    cq = sq_bound.exists(sq) ? sq_bound[sq] : sq;
    table_state[tag] = 1;
    table_stale[tag] = stale;
    table_entry[tag] = '{
        fn: '0,
        epoch: command_epoch,
        gq: GQ_W'(sq),
        qid: QID_W'(sq),
        cid: 16'(32'(tag) ^ CID_MASK),
        cq_gq: GQ_W'(cq),
        cq_gen: CQ_GEN_W'(cq_creates.exists(cq) ? cq_creates[cq] : 0),
        opcode: 8'h01,
        dir: dir,
        length: '0
    };
    cqe_sqid[tag] = sq;
    close_seen[tag] = 1'b0;
  endtask

  // Queue the completion of a fetched command
  task automatic send(int tag, bit expect_cqe, logic [14:0] status = '0);
    cqe_dw0[tag] = $urandom;
    cqe_status[tag] = status;
    cqe_expected[tag] = expect_cqe;
    req_queue.push_back('{tag: TAG_W'(tag), status: status, dw0: cqe_dw0[tag], dw1: 32'(tag)});
  endtask

  // Hand a command to the back end and queue its completion
  task automatic complete(int tag, int sq, logic [EPOCH_W-1:0] command_epoch, bit stale,
                          bit expect_cqe, logic [14:0] status = '0);
    fetch(tag, sq, command_epoch, stale);
    send(tag, expect_cqe, status);
  endtask

  // Commit a CQ head doorbell exactly at the given cycle
  task automatic commit_head(int cq, int consumed, int at_cycle);
    while (cycle < at_cycle) @(negedge clk);
    regs_qctx_commit_valid = 1'b1;
    regs_qctx_commit = '{is_cq: 1'b1, gq: GQ_W'(cq), value: QPTR_W'(consumed % cq_size[cq])};
    #1;
    if (!qctx_regs_commit_ready) fail("head commit refused");
    @(negedge clk);
    commit_cycle = cycle;
    regs_qctx_commit_valid = 1'b0;
    cq_consumed[cq] = consumed;
  endtask

  task automatic wait_cqe(int tag, string step);
    int start;
    start = cycle;
    while (cqe_expected[tag]) begin
      @(negedge clk);
      if (cycle - start > CQE_BOUND) begin
        fail($sformatf("%s: tag %0d has no CQE after %0d cycles", step, tag, CQE_BOUND));
        return;
      end
    end
  endtask

  task automatic wait_quiet();
    repeat (QUIET_CYCLES) @(negedge clk);
  endtask

  function automatic int count_records(logic [7:0] code, int tag);
    int found;
    found = 0;
    foreach (record_log[i]) if (record_log[i].code == code && record_log[i].tag == tag) found++;
    return found;
  endfunction

  // Fill the race CQ to full, then race the head commit against the last post
  task automatic race_once(int offset, int first_tag, int post_latency, output bit parked,
                           output int distance);
    int base_count;
    int req_at;
    int full_before;
    base_count = cq_posted[RACE_CQ];
    for (int i = 0; i < 3; i++) begin
      complete(first_tag + i, RACE_CQ, epoch, 1'b0, 1'b1);
      wait_cqe(first_tag + i, "race fill");
    end
    repeat (20) @(negedge clk);
    full_before = post_full_count.exists(RACE_CQ) ? post_full_count[RACE_CQ] : 0;
    post_fire_cycle.delete(RACE_CQ);
    complete(first_tag + 3, RACE_CQ, epoch, 1'b0, 1'b1);
    while (req_queue.size() != 0) @(negedge clk);
    req_at = req_cycle[first_tag+3];
    commit_head(RACE_CQ, base_count + 3, req_at + post_latency + offset);
    wait_cqe(first_tag + 3, $sformatf("race offset %0d", offset));
    distance = commit_cycle - (post_fire_cycle.exists(RACE_CQ) ? post_fire_cycle[RACE_CQ] : 0);
    parked   = post_full_count.exists(RACE_CQ) && post_full_count[RACE_CQ] != full_before;
    commit_head(RACE_CQ, base_count + 4, cycle);
    repeat (10) @(negedge clk);
  endtask

  initial begin
    int seed;
    int post_latency;
    int parked_runs;
    int clear_runs;
    int first_distance;
    int last_distance;
    bit parked;
    int distance;

    rst_n                      = 1'b0;
    ctrl_qctx_op_valid         = 1'b0;
    ctrl_qctx_op               = '0;
    regs_qctx_commit_valid     = 1'b0;
    regs_qctx_commit           = '0;
    err_cpl_ready              = 1'b1;
    ctrl_all_fn_state          = '0;
    ctrl_all_fn_state[0].ready = 1'b1;
    epoch                      = '0;
    cycle                      = 0;
    errors                     = 0;
    frees                      = 0;
    cqe_seen                   = 0;
    intr_seen                  = 0;
    intr_while_disabling       = 0;
    cqe_while_disabling        = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_cpl_park: seed %0d", seed);
    foreach (table_state[t]) begin
      table_state[t]  = 0;
      table_stale[t]  = 1'b0;
      h2d_held[t]     = 1'b0;
      close_seen[t]   = 1'b0;
      cqe_expected[t] = 1'b0;
    end

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    make_pair(RACE_CQ, RACE_SIZE);
    make_pair(PARK_CQ, RACE_SIZE);
    make_pair(OTHER_CQ, OTHER_SIZE);

    // Step 1: measure the post of a fourth completion to a full CQ of four
    $display("step 1: four completions to a CQ of four, head commit long after");
    for (int i = 0; i < 3; i++) begin
      complete(10 + i, RACE_CQ, epoch, 1'b0, 1'b1);
      wait_cqe(10 + i, "step 1 fill");
    end
    post_fire_cycle.delete(RACE_CQ);
    complete(13, RACE_CQ, epoch, 1'b0, 1'b1);
    wait_quiet();
    if (!cqe_expected[13]) fail("fourth completion posted to a full CQ");
    if (!post_full_count.exists(RACE_CQ)) fail("fourth completion never saw the CQ full");
    if (!cpl_ctrl_fn_idle[0]) fail("function not idle with only a parked completion");
    post_latency = post_fire_cycle[RACE_CQ] - req_cycle[13];
    commit_head(RACE_CQ, 3, cycle);
    wait_cqe(13, "step 1");
    commit_head(RACE_CQ, 4, cycle);
    $display("step 1: post issued %0d cycles after the request, %0d errors", post_latency, errors);

    // Step 2: sweep the head commit over the cycles around the failing post
    $display("step 2: head commit from %0d to %0d cycles around the post", SWEEP_FIRST, SWEEP_LAST);
    parked_runs    = 0;
    clear_runs     = 0;
    first_distance = 0;
    last_distance  = 0;
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
      race_once(offset, 20 + 4 * (offset - SWEEP_FIRST), post_latency, parked, distance);
      if (parked) parked_runs++;
      else clear_runs++;
      if (offset == SWEEP_FIRST) first_distance = distance;
      last_distance = distance;
      if (parked) begin
        $display("step 2: offset %0d, commit %0d cycles after the post, parked and retried",
                 offset, distance);
      end else begin
        $display("step 2: offset %0d, commit %0d cycles after the post, posted at once", offset,
                 distance);
      end
    end
    if (parked_runs == 0 || clear_runs == 0) begin
      fail($sformatf("sweep parked %0d times and posted at once %0d times", parked_runs, clear_runs
           ));
    end
    if (first_distance >= 0 || last_distance <= 4) begin
      fail($sformatf("sweep covered commit distances %0d to %0d only", first_distance, last_distance
           ));
    end
    $display("step 2: %0d parked, %0d posted at once, %0d errors", parked_runs, clear_runs, errors);

    // Step 3: disable with completions parked and in flight
    $display("step 3: disable with two parked completions and one in flight");
    for (int i = 0; i < 3; i++) begin
      complete(200 + i, PARK_CQ, epoch, 1'b0, 1'b1);
      wait_cqe(200 + i, "step 3 fill");
    end
    complete(203, PARK_CQ, epoch, 1'b0, 1'b0);
    complete(204, PARK_CQ, epoch, 1'b0, 1'b0);
    wait_quiet();
    if (!cpl_ctrl_fn_idle[0]) fail("function not idle with only parked completions");
    complete(210, OTHER_CQ, epoch, 1'b0, 1'b0);
    while (!(cpl_qctx_head_valid && qctx_cpl_head_ready && cpl_qctx_head_gq == GQ_W'(OTHER_CQ)))
    @(negedge clk);
    ctrl_all_fn_state[0].disabling = 1'b1;
    ctrl_all_fn_state[0].ready     = 1'b0;
    epoch                          = epoch + 1'b1;
    ctrl_all_fn_state[0].epoch     = epoch;
    commit_head(PARK_CQ, 3, cycle + 5);
    complete(211, OTHER_CQ, epoch - 1'b1, 1'b0, 1'b0);
    complete(212, OTHER_CQ, epoch, 1'b1, 1'b0);
    wait_quiet();
    if (count_records(ERR_CPL_STALE, 210) != 1) fail("in-flight completion not freed as stale");
    if (count_records(ERR_CPL_STALE, 211) != 1) fail("older epoch completion not freed as stale");
    if (count_records(ERR_CPL_STALE, 212) != 1) fail("marked completion not freed as stale");
    if (table_state[203] != 2 || table_state[204] != 2) begin
      fail("head commit during the disable restarted the parked completions");
    end
    if (!cpl_ctrl_fn_idle[0]) fail("function not idle while disabling with parked completions");
    queue_op(QOP_DELETE_SQ, PARK_CQ, 1, 0, FWS_OK);
    queue_op(QOP_DELETE_CQ, PARK_CQ, 1, 0, FWS_OK);
    wait_quiet();
    if (count_records(ERR_CPL_STALE, 203) != 1 || count_records(ERR_CPL_STALE, 204) != 1) begin
      fail("parked completions of the deleted CQ not freed as stale");
    end
    if (table_state[203] != 0 || table_state[204] != 0) fail("parked tags not freed");
    if (cqe_while_disabling != 0 || intr_while_disabling != 0) begin
      fail($sformatf(
           "%0d CQEs and %0d interrupt events while disabling",
           cqe_while_disabling,
           intr_while_disabling
           ));
    end
    if (!cpl_ctrl_fn_idle[0]) fail("function not idle after the disable");
    ctrl_all_fn_state[0].disabling = 1'b0;
    ctrl_all_fn_state[0].ready     = 1'b1;
    $display("step 3: %0d records, %0d errors", record_log.size(), errors);

    // Step 4: a new CQ in the same place starts clean
    $display("step 4: CQ %0d created again after the disable", PARK_CQ);
    make_pair(PARK_CQ, RACE_SIZE);
    complete(220, PARK_CQ, epoch, 1'b0, 1'b1);
    wait_cqe(220, "step 4");
    complete(221, PARK_CQ, epoch, 1'b0, 1'b1);
    complete(222, PARK_CQ, epoch, 1'b0, 1'b1);
    wait_cqe(222, "step 4");
    $display("step 4: %0d errors", errors);

    // Step 5: firmware deletes a CQ that has parked completions
    $display("step 5: CQ %0d deleted with two parked completions", PARK_CQ);
    complete(223, PARK_CQ, epoch, 1'b0, 1'b0);
    complete(224, PARK_CQ, epoch, 1'b0, 1'b0);
    wait_quiet();
    if (table_state[223] != 2 || table_state[224] != 2) fail("completions to a full CQ not parked");
    queue_op(QOP_DELETE_CQ, PARK_CQ, 1, 0, FWS_OK);
    wait_quiet();
    complete(225, PARK_CQ, epoch, 1'b0, 1'b0);
    wait_quiet();
    if (count_records(
            ERR_CPL_CQ_ABSENT, 223
        ) != 1 || count_records(
            ERR_CPL_CQ_ABSENT, 224
        ) != 1) begin
      fail("parked completions of the deleted CQ not reported absent");
    end
    if (count_records(ERR_CPL_CQ_ABSENT, 225) != 1) fail("later completion not reported absent");
    $display("step 5: %0d errors", errors);

    // Step 6: error completions while H2D beats are still queued for their tags
    $display("step 6: early error completion and stale completion with H2D data queued");
    h2d_held[300] = 1'b1;
    h2d_held[301] = 1'b1;
    complete(300, OTHER_CQ, epoch, 1'b0, 1'b1, 15'h0002);
    wait_quiet();
    if (!close_seen[300]) fail("early error completion never closed its tag");
    if (table_state[300] != 2 || !cqe_expected[300]) begin
      fail("early error completion finished before its H2D data ended");
    end
    h2d_held[300] = 1'b0;
    wait_cqe(300, "step 6");
    complete(301, OTHER_CQ, epoch, 1'b1, 1'b0);
    wait_quiet();
    if (!close_seen[301]) fail("stale completion never closed its tag");
    if (table_state[301] != 2) fail("stale completion freed its tag before its H2D data ended");
    h2d_held[301] = 1'b0;
    wait_quiet();
    if (table_state[300] != 0 || table_state[301] != 0) fail("step 6 tags not freed");
    if (count_records(ERR_CPL_STALE, 301) != 1) fail("stale completion not reported");
    $display("step 6: %0d errors", errors);

    // Step 7: the CQ comes back while the completions parked on the old one still drain
    $display("step 7: CQ %0d created again while its old parked list drains", PARK_CQ);
    queue_op(QOP_CREATE_CQ, PARK_CQ, RACE_SIZE, 0, FWS_OK);
    for (int i = 0; i < 3; i++) begin
      complete(410 + i, PARK_CQ, epoch, 1'b0, 1'b1);
      wait_cqe(410 + i, "step 7 fill");
    end
    complete(413, PARK_CQ, epoch, 1'b0, 1'b0);
    complete(414, PARK_CQ, epoch, 1'b0, 1'b0);
    complete(416, PARK_CQ, epoch, 1'b0, 1'b0);
    complete(417, PARK_CQ, epoch, 1'b0, 1'b0);
    wait_quiet();
    err_cpl_ready = 1'b0;
    queue_op(QOP_DELETE_CQ, PARK_CQ, 1, 0, FWS_OK);
    queue_op(QOP_CREATE_CQ, PARK_CQ, RACE_SIZE, 0, FWS_OK);
    complete(415, PARK_CQ, epoch, 1'b0, 1'b1);
    repeat (100) @(negedge clk);
    if (table_state[417] != 2) fail("old parked list drained while its records were held");
    err_cpl_ready = 1'b1;
    wait_cqe(415, "step 7");
    wait_quiet();
    foreach (record_log[i]) begin
      if (record_log[i].tag == 415) fail("completion for the new CQ was discarded");
    end
    for (int tag = 413; tag <= 417; tag++) begin
      if (tag != 415 && count_records(ERR_CPL_CQ_ABSENT, tag) != 1) begin
        fail($sformatf("parked tag %0d of the old CQ not reported absent", tag));
      end
    end
    if (cqe_order[PARK_CQ].size() != 1 || cqe_order[PARK_CQ][0] != 415) begin
      fail("new CQ does not hold exactly the new completion");
    end
    $display("step 7: %0d errors", errors);

    // Step 8: CQs in different pick groups, one of them parked
    $display("step 8: CQs %0d, %0d, %0d and %0d in four pick groups, %0d parked", SPREAD_CQS[0],
             SPREAD_CQS[1], SPREAD_CQS[2], LONE_CQ, LONE_CQ);
    foreach (SPREAD_CQS[i]) make_pair(SPREAD_CQS[i], OTHER_SIZE);
    make_pair(LONE_CQ, RACE_SIZE);
    for (int i = 0; i < 3; i++) begin
      complete(600 + i, LONE_CQ, epoch, 1'b0, 1'b1);
      wait_cqe(600 + i, "step 8 fill");
    end
    complete(603, LONE_CQ, epoch, 1'b0, 1'b1);
    complete(604, LONE_CQ, epoch, 1'b0, 1'b1);
    for (int i = 0; i < GROUP_BURST; i++) begin
      foreach (SPREAD_CQS[g]) complete(620 + 20 * g + i, SPREAD_CQS[g], epoch, 1'b0, 1'b1);
    end
    for (int i = 0; i < GROUP_BURST; i++) begin
      foreach (SPREAD_CQS[g]) wait_cqe(620 + 20 * g + i, "step 8 other groups");
    end
    if (!cqe_expected[603] || !cqe_expected[604]) fail("completions to the full CQ were posted");
    foreach (SPREAD_CQS[g]) begin
      if (cqe_order[SPREAD_CQS[g]].size() != GROUP_BURST) begin
        fail($sformatf(
             "CQ %0d has %0d CQEs, expected %0d",
             SPREAD_CQS[g],
             cqe_order[SPREAD_CQS[g]].size(),
             GROUP_BURST
             ));
      end
      foreach (cqe_order[SPREAD_CQS[g]][i]) begin
        if (cqe_order[SPREAD_CQS[g]][i] != 620 + 20 * g + i) begin
          fail($sformatf(
               "CQ %0d entry %0d holds tag %0d", SPREAD_CQS[g], i, cqe_order[SPREAD_CQS[g]][i]));
        end
      end
    end
    commit_head(LONE_CQ, 3, cycle);
    wait_cqe(603, "step 8 parked");
    wait_cqe(604, "step 8 parked");
    foreach (cqe_order[LONE_CQ][i]) begin
      if (cqe_order[LONE_CQ][i] != 600 + i) begin
        fail($sformatf("CQ %0d entry %0d holds tag %0d", LONE_CQ, i, cqe_order[LONE_CQ][i]));
      end
    end
    commit_head(LONE_CQ, 5, cycle);
    $display("step 8: %0d errors", errors);

    // Step 9: completions of a deleted SQ still post to the CQ it was bound to
    $display("step 9: SQ %0d deleted with %0d completions held, SQ %0d kept on CQ %0d", GONE_SQ,
             HELD_COMMANDS, KEPT_SQ, SHARED_CQ);
    make_pair(SHARED_CQ, OTHER_SIZE);
    queue_op(QOP_CREATE_SQ, KEPT_SQ, 64, SHARED_CQ, FWS_OK);
    for (int i = 0; i < HELD_COMMANDS; i++) fetch(700 + i, GONE_SQ, epoch, 1'b0);
    queue_op(QOP_DELETE_SQ, GONE_SQ, 1, 0, FWS_OK);
    for (int i = 0; i < HELD_COMMANDS; i++) send(700 + i, 1'b1);
    complete(706, KEPT_SQ, epoch, 1'b0, 1'b1);
    for (int i = 0; i <= HELD_COMMANDS; i++) wait_cqe(700 + i, "step 9");
    for (int i = 0; i <= HELD_COMMANDS; i++) begin
      if (cqe_order[SHARED_CQ].size() <= i || cqe_order[SHARED_CQ][i] != 700 + i) begin
        fail($sformatf("CQ %0d entry %0d is not tag %0d", SHARED_CQ, i, 700 + i));
      end
    end
    $display("step 9: %0d CQEs on CQ %0d, %0d errors", cqe_order[SHARED_CQ].size(), SHARED_CQ,
             errors);

    // Step 10: the SQ and CQ are deleted and made again while the completions are in flight
    $display("step 10: SQ and CQ %0d deleted and created again under %0d held completions",
             AGAIN_CQ, HELD_COMMANDS);
    make_pair(AGAIN_CQ, OTHER_SIZE);
    for (int i = 0; i < HELD_COMMANDS; i++) fetch(720 + i, AGAIN_CQ, epoch, 1'b0);
    queue_op(QOP_DELETE_SQ, AGAIN_CQ, 1, 0, FWS_OK);
    queue_op(QOP_DELETE_CQ, AGAIN_CQ, 1, 0, FWS_OK);
    for (int i = 0; i < HELD_COMMANDS; i++) begin
      if (i >= 2) h2d_held[720+i] = 1'b1;
      send(720 + i, 1'b0);
    end
    repeat (30) @(negedge clk);
    make_pair(AGAIN_CQ, OTHER_SIZE);
    for (int i = 0; i < HELD_COMMANDS; i++) h2d_held[720+i] = 1'b0;
    complete(726, AGAIN_CQ, epoch, 1'b0, 1'b1);
    wait_cqe(726, "step 10");
    wait_quiet();
    for (int i = 0; i < HELD_COMMANDS; i++) begin
      if (count_records(ERR_CPL_CQ_ABSENT, 720 + i) != 1) begin
        fail($sformatf("completion of tag %0d bound to the old CQ not reported absent", 720 + i));
      end
      if (table_state[720+i] != 0) fail($sformatf("tag %0d not freed", 720 + i));
    end
    if (cqe_order[AGAIN_CQ].size() != 1 || cqe_order[AGAIN_CQ][0] != 726) begin
      fail("new CQ does not hold exactly the completion fetched after its create");
    end
    $display("step 10: %0d errors", errors);

    // Step 11: an early completion stops its H2D data while the closes ahead of it wait
    $display("step 11: H2D stop behind %0d completions whose closes wait", STOP_FILL);
    make_pair(STOP_CQ, 256);
    h2d_held[800] = 1'b1;
    fetch(800, STOP_CQ, epoch, 1'b0, DIR_H2D);
    send(800, 1'b1);
    for (int i = 1; i <= STOP_FILL; i++) complete(800 + i, STOP_CQ, epoch, 1'b0, 1'b1);
    while (req_queue.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    fetch(850, STOP_CQ, epoch, 1'b0, DIR_H2D);
    send(850, 1'b1, 15'h0002);
    repeat (STOP_WAIT) @(negedge clk);
    if (!accept_cycle.exists(850)) begin
      fail("early completion never accepted");
    end else if (!rd_stop_cycle.exists(850) || !walk_stop_cycle.exists(850)) begin
      fail($sformatf(
           "no stop of tag 850 %0d cycles after its completion was accepted",
           cycle - accept_cycle[850]
           ));
    end else begin
      $display("step 11: stop %0d cycles after the handshake",
               rd_stop_cycle[850] - accept_cycle[850]);
      if (rd_stop_cycle[850] - accept_cycle[850] > STOP_BOUND ||
          walk_stop_cycle[850] != rd_stop_cycle[850]) begin
        fail($sformatf(
             "stop of tag 850 %0d cycles after the handshake, bound %0d",
             rd_stop_cycle[850] - accept_cycle[850],
             STOP_BOUND
             ));
      end
    end
    h2d_held[800] = 1'b0;
    for (int i = 0; i <= STOP_FILL; i++) wait_cqe(800 + i, "step 11");
    wait_cqe(850, "step 11");
    $display("step 11: %0d errors", errors);

    // Final accounting
    repeat (50) @(negedge clk);
    foreach (table_state[t]) if (table_state[t] != 0) fail($sformatf("tag %0d not freed", t));
    foreach (cqe_expected[t]) if (cqe_expected[t]) fail($sformatf("tag %0d has no CQE", t));
    if (record_log.size() != 13 + HELD_COMMANDS) begin
      fail($sformatf("%0d records, expected %0d", record_log.size(), 13 + HELD_COMMANDS));
    end
    if (intr_seen != cqe_seen)
      fail($sformatf("%0d CQEs, %0d interrupt events", cqe_seen, intr_seen));
    if (!cpl_ctrl_fn_idle[0]) fail("function not idle at the end");
    if (errors != 0) $fatal(1, "FAIL tb_mbo_cpl_park: %0d errors", errors);
    $display("PASS tb_mbo_cpl_park (%0d CQEs, %0d frees, %0d cycles)", cqe_seen, frees, cycle);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_mbo_cpl_park: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
