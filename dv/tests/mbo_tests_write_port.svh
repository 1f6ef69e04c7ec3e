// Write channel dependence and D2H rate across many tags

class mbo_tests_write_port extends mbo_tests_stop;
  // Host port W beats, placed in the AW requests in their order, whichever comes first
  static int unsigned aw_ids[$];
  static int unsigned aw_beats[$];
  static bit offer_listed;
  static int unsigned aw_accepted;
  static int unsigned w_burst;
  static int unsigned w_beat;
  static longint unsigned unplaced;
  static longint unsigned data_beats;
  static longint unsigned beats_ahead;
  static longint unsigned beats_before_offer;
  static longint unsigned aw_strict;
  static longint unsigned aw_strict_without_w;

  // Give the oldest waiting W beat to the next burst in AW order
  static function void place_beat(bit ahead);
    if (aw_ids[w_burst] < ID_WR_NUM) data_beats++;
    if (ahead) beats_ahead++;
    unplaced--;
    w_beat++;
    if (w_beat == aw_beats[w_burst]) begin
      w_burst++;
      w_beat = 0;
    end
  endfunction

  // Every AW is listed at its first cycle of AWVALID. AXI lets a W beat come before its AW is
  // offered, and such a beat waits until its AW is listed.
  static task watch_w();
    forever begin
      bit aw_valid;
      bit w_valid;
      bit w_taken;
      longint unsigned earlier = unplaced;
      @(posedge env.vif.clk);
      #(TB_SAMPLE_PS - 10);
      aw_valid = env.vif.m_axi_awvalid === 1'b1;
      w_valid = env.vif.m_axi_wvalid === 1'b1;

      // List a new AW offer
      if (aw_valid && !offer_listed) begin
        aw_ids.push_back(int'(env.vif.m_axi_awid));
        aw_beats.push_back(int'(env.vif.m_axi_awlen) + 1);
        offer_listed = 1;
      end

      // Check the strict AWREADY against WVALID
      if (aw_valid && env.vif.m_axi_awready === 1'b1) begin
        offer_listed = 0;
        aw_accepted++;
        if (env.mem.aw_in_w_pct != 0) begin
          aw_strict++;
          if (!w_valid) aw_strict_without_w++;
        end
      end

      // Place the W beats in their bursts
      w_taken = w_valid && env.vif.m_axi_wready === 1'b1;
      if (w_taken) unplaced++;
      while (unplaced != 0 && w_burst < aw_ids.size()) begin
        place_beat(earlier != 0 || w_burst >= aw_accepted);
        if (earlier != 0) earlier--;
      end
      if (w_taken && unplaced != 0) beats_before_offer++;
    end
  endtask

  static function int unsigned ended(mbo_ref_cmd cmds[$]);
    int unsigned count = 0;
    foreach (cmds[i]) if (cmds[i].consumed) count++;
    return count;
  endfunction

  // Eight 4 KiB D2H reads with AWREADY raised only in cycles of WVALID, at pct of them, until
  // every data beat of the eight has been taken on W. The host then accepts an AW also while
  // beats taken ahead of it wait, because at the end of traffic the last burst's beats can all
  // be taken with WVALID low after them, and no manager could get its AW accepted.
  static task strict_phase(string label, mbo_ref_sq sq, int unsigned pct, int unsigned window);
    mbo_ref_cmd cmds[$];
    int unsigned commands = 8;
    longint unsigned expected = longint'(commands) * 4096 / 32;
    longint unsigned base = data_beats;
    longint unsigned ahead = beats_ahead;
    longint unsigned without = aw_strict_without_w;
    int unsigned waited = 0;
    int unsigned done = 0;
    longint unsigned taken;
    bit [63:0] fallback;
    bit [63:0] rung;

    // Submit the reads under the strict AWREADY
    for (int n = 0; n < commands; n++) begin
      mbo_ref_cmd c;
      host.rw(sq, 0, 4096, 0, c);
      cmds.push_back(c);
    end
    env.mem.aw_after_w = 0;
    env.mem.aw_in_w_pct = pct;
    host.ring(sq);
    rung = env.cycle;
    env.note($sformatf("tests: %s, %0d reads of 4 KiB rung, AWREADY only with WVALID high in %0d%% of those cycles",
                       label, commands, pct));

    // Wait for every data beat on W, reporting the commands as they end
    while (data_beats - base < expected && waited < window) begin
      @(posedge env.vif.clk);
      waited++;
      if (ended(cmds) != done) begin
        done = ended(cmds);
        env.note($sformatf("tests: %s, %0d of %0d reads ended, %0d of %0d data beats taken on W",
                           label, done, commands, data_beats - base, expected));
      end
    end
    taken = data_beats - base;
    done = ended(cmds);
    env.note($sformatf("tests: %s, %0d of %0d data beats taken on W in %0d cycles of strict AWREADY, %0d beats taken ahead of their AW, %0d of %0d reads ended, AWVALID %b WVALID %b now",
                       label, taken, expected, waited, beats_ahead - ahead, done, commands,
                       env.vif.m_axi_awvalid, env.vif.m_axi_wvalid));
    expect_true(taken >= expected,
                $sformatf("aw_wait_for_w: %s, %0d of %0d data beats taken on W within %0d cycles while AWREADY waits for WVALID, %0d of %0d reads ended",
                          label, taken, expected, window, done, commands));
    expect_true(aw_strict_without_w == without,
                $sformatf("aw_wait_for_w: %s, testbench accepted %0d AW requests without WVALID under the strict AWREADY",
                          label, aw_strict_without_w - without));

    // Fall back to an AWREADY that also serves beats held ahead of their AW
    env.mem.aw_in_w_pct = 0;
    env.mem.aw_after_w = 1;
    fallback = env.cycle;

    // Wait for every read to end within the window of the ring
    while (ended(cmds) < commands && env.cycle - rung < 64'(window)) @(posedge env.vif.clk);
    done = ended(cmds);
    env.note($sformatf("tests: %s, %0d of %0d reads ended %0d cycles after the ring",
                       label, done, commands, env.cycle - rung));
    expect_true(done == commands,
                $sformatf("aw_wait_for_w: %s, %0d of %0d reads ended within %0d cycles of the ring",
                          label, done, commands, window));
    host.wait_done();
    host.settle();
    env.note($sformatf("tests: %s, %0d of %0d reads ended and their writes settled %0d cycles after the fallback",
                       label, ended(cmds), commands, env.cycle - fallback));
  endtask

  static task aw_wait_for_w();
    mbo_ref_sq sqs[$];
    int unsigned window = 20000;
    int messages = 0;
    void'($value$plusargs("WINDOW=%d", window));
    setup(env);
    pairs(1, 16, 16, sqs);
    host.poll_limit = 2 * window;
    fork
      watch_w();
    join_none

    // Strict AWREADY at 90 %, then at 10 % of the cycles of WVALID
    strict_phase("phase 1", sqs[0], 90, window);
    strict_phase("phase 2", sqs[0], 10, window);
    host.final_check();

    // Floor of the case
    foreach (sb.msix_messages[v]) messages += sb.msix_messages[v];
    env.note($sformatf("tests: %0d AW requests accepted under the strict AWREADY, %0d W beats of the test taken ahead of their AW, %0d of them before it was on offer, W up to %0d bursts ahead of the AW offers, %0d data writes, %0d MSI-X messages",
                       aw_strict, beats_ahead, beats_before_offer, env.mem.w_lead_max,
                       sb.data_writes, messages));
    expect_true(aw_strict != 0, "aw_wait_for_w: no AW accepted under the strict AWREADY");
    expect_true(messages != 0, "aw_wait_for_w: no MSI-X message");
  endtask

  // Forty-eight write IDs, each held for one round trip of about 460 cycles, carry 48 one-beat
  // writes a round trip, about 0.104 beats a cycle. The floor leaves room for the cycles each
  // write spends in the block ahead of its AW.
  localparam real RATE_FLOOR = 0.095;
  localparam int unsigned RATE_COMMANDS = 96;
  localparam int unsigned RATE_WINDOW = 10000;
  localparam int unsigned RATE_OPEN = 95;

  static function int unsigned tags_with_data();
    return env.d2h_port.active.size() + (env.d2h_port.current != null ? 1 : 0);
  endfunction

  // Ring the SQs and wait until every one of the commands is fetched, or the limit passes
  static task ring_and_fetch(mbo_ref_sq sqs[$], mbo_ref_cmd cmds[$], int unsigned limit,
                             output int unsigned fetched, output int unsigned waited);
    waited = 0;
    foreach (sqs[i]) host.ring(sqs[i]);
    while (waited < limit) begin
      fetched = 0;
      foreach (cmds[i]) if (cmds[i].fetched) fetched++;
      if (fetched >= cmds.size()) break;
      @(posedge env.vif.clk);
      waited++;
    end
  endtask

  // 96 reads of 1 KiB handed over at once, then one-beat packets for random tags with write
  // responses after 455 to 465 cycles
  static task d2h_many_tags_rate();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd cmds[$];
    int queues = TB_IOQ_PER_FUNC < 12 ? TB_IOQ_PER_FUNC : 12;
    int unsigned per_queue = RATE_COMMANDS / queues;
    longint unsigned commands_before;
    int unsigned waited = 0;
    int unsigned fetched = 0;
    int unsigned cycles = 0;
    int unsigned lowest = '1;
    longint unsigned beats_before;
    longint unsigned beats;
    longint unsigned ids_busy = 0;
    longint unsigned ids_full = 0;
    int unsigned offered = 0;
    bit [63:0] opened;
    real rate;
    setup(env, 0, 256);
    host.create_cq(1, 128);
    for (int q = 1; q <= queues; q++) begin
      mbo_ref_sq sq;
      host.create_sq(q, 16, 1, 0, sq);
      sqs.push_back(sq);
    end
    env.note($sformatf("tests: CQ 1 of 128 entries and %0d SQs of 16 entries on it", queues));
    host.db_pct = 0;
    env.mem.latency = 5;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 35;
    env.be.max_packet_beats = 1;
    env.be.min_service = 1;
    env.be.max_service = 1;
    fork
      slow_b();
    join_none

    // Ring the reads with the command stream held
    env.be.cmd_bp_pct = 100;
    for (int unsigned n = 0; n < per_queue; n++) begin
      foreach (sqs[i]) begin
        mbo_ref_cmd c;
        host.rw(sqs[i], 0, 1024, 0, c);
        cmds.push_back(c);
      end
    end
    ring_and_fetch(sqs, cmds, 5000, fetched, waited);
    env.note($sformatf("tests: %0d reads of 1 KiB rung (%0d per SQ), %0d fetched in %0d cycles with cmd_ready low",
                       RATE_COMMANDS, per_queue, fetched, waited));

    // Open the stream and wait for the tags to fill
    commands_before = env.be.commands;
    env.be.cmd_bp_pct = 0;
    waited = 0;
    while (tags_with_data() < RATE_OPEN && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: cmd_ready raised, %0d commands handed over and %0d tags with data left after %0d cycles",
                       env.be.commands - commands_before, tags_with_data(), waited));
    expect_true(tags_with_data() >= RATE_OPEN,
                $sformatf("d2h_many_tags_rate: %0d tags with data left %0d cycles after cmd_ready rose, %0d needed for the window",
                          tags_with_data(), waited, RATE_OPEN));

    // Count D2H beats while enough tags have data left
    opened = env.cycle;
    beats_before = env.d2h_port.beats_sent;
    while (cycles < RATE_WINDOW && tags_with_data() >= RATE_OPEN) begin
      int unsigned ids = 0;
      @(posedge env.vif.clk);
      cycles++;
      if (tags_with_data() < lowest) lowest = tags_with_data();
      if (env.vif.d2h_tvalid === 1'b1) offered++;
      for (int id = 0; id < ID_WR_NUM; id++) if (env.mem.b_queue[id].size() != 0) ids++;
      ids_busy += longint'(ids);
      if (ids == ID_WR_NUM) ids_full++;
    end
    beats = env.d2h_port.beats_sent - beats_before;
    rate = cycles == 0 ? 0.0 : real'(beats) / real'(cycles);
    env.note($sformatf("tests: D2H input %0.3f beats a cycle, %0d beats in the %0d cycles from cycle %0d, tvalid high in %0d of them, at least %0d tags with data left",
                       rate, beats, cycles, opened, offered, lowest));
    env.note($sformatf("tests: %0.1f of %0d write IDs waiting for a response on average, all of them in %0d cycles, %0d write responses moved to %0d to %0d cycles",
                       cycles == 0 ? 0.0 : real'(ids_busy) / real'(cycles), ID_WR_NUM, ids_full,
                       b_moved, b_low, b_high));
    expect_true(cycles == RATE_WINDOW,
                $sformatf("d2h_many_tags_rate: window closed after %0d of %0d cycles with %0d tags with data left",
                          cycles, RATE_WINDOW, tags_with_data()));
    expect_true(rate >= RATE_FLOOR,
                $sformatf("d2h_many_tags_rate: D2H input %0.3f beats a cycle over %0d cycles with %0d or more tags with data left, at least %0.3f expected",
                          rate, cycles, RATE_OPEN, RATE_FLOOR));

    // Drain every read
    host.final_check();
    env.note($sformatf("tests: drained at cycle %0d, %0d D2H beats in all", env.cycle,
                       env.d2h_port.beats_sent));
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "aw_wait_for_w": aw_wait_for_w();
      "d2h_many_tags_rate": d2h_many_tags_rate();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
