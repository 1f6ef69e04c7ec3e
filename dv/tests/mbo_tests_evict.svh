// Write context eviction under stress

// Host bytes next to a D2H command's data, kept from its submission
class mbo_evict_guard;
  mbo_ref_cmd cmd;
  longint unsigned addrs[$];
  byte unsigned values[$];

  function new(mbo_ref_cmd cmd);
    this.cmd = cmd;
  endfunction
endclass

class mbo_tests_evict extends mbo_tests_write_port;
  static mbo_evict_guard guards[$];
  static longint unsigned split_commands;
  static longint unsigned swept_bytes;
  static longint unsigned guard_bytes;
  static int unsigned packet_choices[6] = '{1, 1, 2, 3, 4, 6};

  // Keep the partial 32-byte lines around the data, inside the data's own pages
  static function void guard(mbo_ref_cmd c);
    mbo_evict_guard g = new(c);
    longint unsigned first = model.host_addr(c, 0);
    longint unsigned last = model.host_addr(c, c.length - 1);
    for (longint unsigned a = first & ~64'h1F; a < first; a++) g.addrs.push_back(a);
    if (last[4:0] != 5'h1F)
      for (longint unsigned a = last + 1; a <= (last | 64'h1F); a++) g.addrs.push_back(a);
    foreach (g.addrs[i]) g.values.push_back(env.mem.read_byte(g.addrs[i]));
    guards.push_back(g);
  endfunction

  // Compare host memory with the model's D2H bytes and the guard lines with their old values
  static function void sweep(string label);
    longint unsigned wrong = 0;
    longint unsigned touched = 0;
    longint unsigned bytes = 0;
    foreach (guards[i]) begin
      mbo_evict_guard g = guards[i];
      mbo_ref_cmd c = g.cmd;
      int unsigned bad = 0;
      if (c.closed || c.disable_lost || model.abandoned(c)) continue;
      for (int unsigned s = 0; s < c.length; s++)
        if (env.mem.read_byte(model.host_addr(c, s)) != model.d2h_byte(c, s)) bad++;
      bytes += longint'(c.length);
      foreach (g.addrs[k]) begin
        if (env.mem.read_byte(g.addrs[k]) != g.values[k]) begin
          if (touched < 8)
            env.fail($sformatf("d2h_evict_stress: %s, host byte %h next to its data changed from %h to %h",
                               c.name(), g.addrs[k], g.values[k], env.mem.read_byte(g.addrs[k])));
          touched++;
        end
      end
      guard_bytes += longint'(g.addrs.size());
      if (bad != 0) begin
        if (wrong < 8)
          env.fail($sformatf("d2h_evict_stress: %s, %0d of %0d bytes in host memory differ from its D2H data",
                             c.name(), bad, c.length));
        wrong++;
      end
      if (c.write_bursts > model.blocks_touched(c)) split_commands++;
    end
    swept_bytes += bytes;
    env.note($sformatf("tests: %s, %0d bytes of %0d commands swept in host memory, %0d differ, %0d guard bytes changed",
                       label, bytes, guards.size(), wrong, touched));
    guards.delete();
  endfunction

  // D2H read of 4 bytes to 14 KiB, at a dword PRP1 offset in half of them
  static task stress_read(mbo_ref_sq sq, output mbo_ref_cmd c);
    int unsigned kind = $urandom_range(0, 9);
    int unsigned offset = $urandom_range(0, 1) != 0 ? 4 * $urandom_range(1, 1023) : 0;
    int unsigned length;
    if (kind < 3) length = 4 * $urandom_range(1, 150);
    else if (kind < 8) length = 4 * $urandom_range(150, 1536);
    else length = 4 * $urandom_range(2048, 3584);
    if ($urandom_range(0, 3) == 0) length = (length + 511) & ~32'h1FF;
    d2h_read(sq, length, offset, c);
    guard(c);
  endtask

  // Draw the host, stream and packet knobs of one round
  static function string draw_knobs(int unsigned open_limit);
    string strict = "";
    env.mem.latency = $urandom_range(5, 200);
    env.mem.reorder = 1;
    env.mem.reorder_spread = $urandom_range(0, 64);
    env.mem.aw_bp_pct = $urandom_range(0, 50);
    env.mem.w_bp_pct = $urandom_range(0, 50);
    env.mem.aw_after_w = 1'($urandom_range(0, 1));
    if (env.mem.aw_after_w) strict = " and only with W";
    b_low = $urandom_range(0, 3) == 0 ? 455 : $urandom_range(10, 300);
    b_high = b_low + ($urandom_range(0, 1) != 0 ? 10 : $urandom_range(0, 400));
    env.be.max_packet_beats = packet_choices[$urandom_range(0, 5)];
    env.d2h_port.gap_pct = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 30);
    env.d2h_port.max_open_tags = open_limit;
    env.d2h_port.peak_open_tags = 0;
    return $sformatf("%0d tags open at most, packets of 1 to %0d beats, D2H gaps %0d%%, AWREADY low %0d%%%s, WREADY low %0d%%, reads after %0d cycles, write responses after %0d to %0d cycles",
                     open_limit, env.be.max_packet_beats, env.d2h_port.gap_pct,
                     env.mem.aw_bp_pct, strict,
                     env.mem.w_bp_pct, env.mem.latency, b_low, b_high);
  endfunction

  // Submit one round of reads, more of them than the open limit, and ring them together
  // A few H2D writes go with them to load the walker with read mover requests.
  // The command stream is held until every read is fetched, so that they all start together.
  static task submit_round(mbo_ref_sq sqs[$], int unsigned open_limit, output int unsigned count);
    mbo_ref_cmd reads[$];
    int unsigned writes = 0;
    int unsigned fetched;
    int unsigned waited;
    count = open_limit + $urandom_range(8, 20);
    for (int unsigned n = 0; n < count; n++) begin
      mbo_ref_cmd c;
      stress_read(sqs[n % sqs.size()], c);
      reads.push_back(c);
      if ($urandom_range(0, 7) == 0) begin
        int unsigned length = 512 * $urandom_range(1, 16);
        host.rw(sqs[n % sqs.size()], 1, length, two_page_offset(length), c);
        writes++;
      end
    end

    // Ring with the command stream held
    env.be.cmd_bp_pct = 100;
    ring_and_fetch(sqs, reads, 20000, fetched, waited);
    env.be.cmd_bp_pct = 0;
    env.note($sformatf("tests: %0d reads and %0d writes rung, %0d reads fetched in %0d cycles with cmd_ready low",
                       count, writes, fetched, waited));
  endtask

  // One round across 33 to 64 open tags, swept once every read has completed
  static task stress_round(int round, mbo_ref_sq sqs[$], ref longint unsigned beats,
                           ref longint unsigned cycles);
    int unsigned open_limit = $urandom_range(33, 64);
    string knobs = draw_knobs(open_limit);
    longint unsigned beats_before = env.d2h_port.beats_sent;
    longint unsigned writes_before = sb.data_writes;
    longint unsigned splits_before = split_commands;
    bit [63:0] start = env.cycle;
    int unsigned count;
    int unsigned packet_limit = env.be.max_packet_beats;
    int unsigned waited = 0;
    env.note($sformatf("tests: round %0d, %s", round, knobs));

    // Start with one-beat packets until the open limit is reached, because longer packets
    // finish short reads before the later ones start.
    env.be.max_packet_beats = 1;
    submit_round(sqs, open_limit, count);
    while (env.d2h_port.peak_open_tags < open_limit && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.be.max_packet_beats = packet_limit;
    env.note($sformatf("tests: round %0d, %0d tags open %0d cycles after the fetches, packets of 1 to %0d beats from now",
                       round, env.d2h_port.peak_open_tags, waited, packet_limit));
    fork
      begin : progress
        forever begin
          repeat (2000) @(posedge env.vif.clk);
          env.note($sformatf("tests: round %0d, %0d commands at the back end, %0d with D2H data left, %0d tags open, %0d D2H beats",
                             round, env.be.in_flight.size(), tags_with_data(), open_tags(),
                             env.d2h_port.beats_sent - beats_before));
        end
      end
    join_none
    host.wait_done();
    disable progress;
    beats += env.d2h_port.beats_sent - beats_before;
    cycles += env.cycle - start;
    sweep($sformatf("round %0d", round));
    env.note($sformatf("tests: round %0d, %0d reads, %0d D2H beats in %0d cycles (%0.3f a cycle), %0d data writes, %0d commands with a block written in more than one burst, at most %0d tags open",
                       round, count, env.d2h_port.beats_sent - beats_before, env.cycle - start,
                       real'(env.d2h_port.beats_sent - beats_before) / real'(env.cycle - start),
                       sb.data_writes - writes_before, split_commands - splits_before,
                       env.d2h_port.peak_open_tags));
    expect_true(env.d2h_port.peak_open_tags > 32,
                $sformatf("d2h_evict_stress: round %0d, at most %0d tags open at once, more than 32 needed",
                          round, env.d2h_port.peak_open_tags));
  endtask

  // Clear CC.EN while more than 32 tags are open, so tags close while contexts are evicted
  static task disable_round(int round, mbo_ref_sq sqs[$]);
    int unsigned open_limit = $urandom_range(40, 64);
    string knobs = draw_knobs(open_limit);
    int unsigned packet_limit = env.be.max_packet_beats;
    int unsigned delay = $urandom_range(0, 400);
    int unsigned waited = 0;
    bit held;
    int unsigned count;
    env.note($sformatf("tests: round %0d with a disable, %s", round, knobs));
    env.be.max_packet_beats = 1;
    submit_round(sqs, open_limit, count);
    while (open_tags() <= 32 && waited < 50000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.be.max_packet_beats = packet_limit;
    expect_true(open_tags() > 32,
                $sformatf("d2h_evict_stress: round %0d, %0d tags open after %0d cycles, more than 32 needed for the disable",
                          round, open_tags(), waited));
    repeat (delay) @(posedge env.vif.clk);

    // Clear CC.EN while a D2H beat is held, as it is during an eviction
    waited = 0;
    while (!(env.vif.d2h_tvalid === 1'b1 && env.vif.d2h_tready === 1'b0) && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    held = env.vif.d2h_tvalid === 1'b1 && env.vif.d2h_tready === 1'b0;
    env.note($sformatf("tests: round %0d, %0d reads, CC.EN cleared %0d cycles after more than 32 tags were open, %0d open now, a D2H beat held %0d",
                       round, count, delay + waited, open_tags(), held));
    disable_fn(host);
    tags_return(host, "d2h_evict_stress");
    guards.delete();
    reenable(host);
  endtask

  static task queues(output mbo_ref_sq sqs[$]);
    int count = TB_IOQ_PER_FUNC < 8 ? TB_IOQ_PER_FUNC : 8;
    for (int q = 1; q <= count; q++) begin
      mbo_ref_sq sq;
      host.create_pair(q, 32, 32, sq);
      sqs.push_back(sq);
    end
    host.db_pct = 0;
    env.fw.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    model.set_opcode(0, 8'h82, DIR_D2H, LEN_DWORDS);
    env.note($sformatf("tests: %0d I/O queue pairs of 32 entries created", count));
  endtask

  // Rounds of D2H reads across 33 to 64 open tags with random packets, host readies and write
  // responses, one of them cut by a disable, then two rounds on new queues
  static task d2h_evict_stress();
    mbo_ref_sq sqs[$];
    int unsigned rounds = 6;
    longint unsigned beats = 0;
    longint unsigned cycles = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
    setup(env, 0, 1024);
    env.mem.check_frames = 1;
    env.be.min_service = 1;
    env.be.max_service = 40;
    queues(sqs);
    fork
      slow_b();
      watch_open(33);
    join_none
    env.vif.probe_window = 1'b1;

    for (int unsigned round = 0; round < rounds; round++) stress_round(round, sqs, beats, cycles);
    disable_round(rounds, sqs);
    sqs.delete();
    queues(sqs);
    for (int unsigned round = rounds + 1; round < rounds + 3; round++)
      stress_round(round, sqs, beats, cycles);

    env.vif.probe_window = 1'b0;
    host.final_check();
    env.note($sformatf("tests: %0d D2H beats in %0d cycles of the stress rounds (%0.3f a cycle), %0d bytes swept, %0d guard bytes kept, %0d commands with a block written in more than one burst, %0d cycles with 33 or more tags open behind a finished command",
                       beats, cycles, cycles == 0 ? 0.0 : real'(beats) / real'(cycles),
                       swept_bytes, guard_bytes, split_commands, crowded_cycles));
    expect_true(split_commands != 0,
                "d2h_evict_stress: no command had a block written in more than one burst, so no open block went out early");
    expect_true(swept_bytes != 0, "d2h_evict_stress: no byte swept in host memory");
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "d2h_evict_stress": d2h_evict_stress();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
