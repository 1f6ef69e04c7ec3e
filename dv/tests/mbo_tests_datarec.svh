// Data error records behind a held error port

// Port order of the data records and CQEs of the watched commands
class mbo_datarec_probe;
  mbo_env env;
  mbo_scoreboard sb;
  mbo_ref_cmd watched[$];
  bit [7:0] code_of[mbo_ref_cmd];
  bit [63:0] record_cycle[mbo_ref_cmd];
  bit [63:0] cqe_cycle[mbo_ref_cmd];
  int unsigned records_taken;
  bit stopped;

  function new(mbo_env env, mbo_scoreboard sb);
    this.env = env;
    this.sb = sb;
  endfunction

  function void watch(mbo_ref_cmd c, bit [7:0] code);
    watched.push_back(c);
    code_of[c] = code;
  endfunction

  // Find a watched command on a tag that has already written its CQE
  function mbo_ref_cmd completed_on_tag(int tag);
    foreach (watched[i])
      if (watched[i].tag == tag && watched[i].cqes != 0) return watched[i];
    return null;
  endfunction

  // Count the commands of one code whose record was taken after their completion request
  function int unsigned waited_behind_port(bit [7:0] code);
    int unsigned count = 0;
    foreach (watched[i]) begin
      mbo_ref_cmd c = watched[i];
      if (code_of[c] == code && c.cpl_sent && record_cycle.exists(c) &&
          record_cycle[c] > c.cpl_cycle)
        count++;
    end
    return count;
  endfunction

  function bit all_requested();
    foreach (watched[i]) if (!watched[i].cpl_sent) return 0;
    return 1;
  endfunction

  // Check a data record at the port against the live owner of its tag
  function void on_record(mbo_err_rec_t r);
    mbo_ref_cmd c;
    int tag = int'(r.tag);
    records_taken++;
    if (!sb.tag_owner.exists(tag)) begin
      c = completed_on_tag(tag);
      if (c != null) begin
        if (!record_cycle.exists(c)) record_cycle[c] = env.cycle;
        env.fail($sformatf("data_record_held: record %h of %s reached the port after its CQE",
                           r.code, c.name()));
      end else begin
        env.fail($sformatf("data_record_held: record %h names tag %0d, which no command holds",
                           r.code, tag));
      end
      return;
    end
    c = sb.tag_owner[tag];
    if (!code_of.exists(c) || code_of[c] != r.code) begin
      env.fail($sformatf("data_record_held: record %h on tag %0d for %s, which expects %s",
                         r.code, tag, c.name(),
                         code_of.exists(c) ? $sformatf("%h", code_of[c]) : "no record"));
      return;
    end
    if (!record_cycle.exists(c)) record_cycle[c] = env.cycle;
    if (c.cqes != 0)
      env.fail($sformatf("data_record_held: record %h of %s reached the port after its CQE",
                         r.code, c.name()));
  endfunction

  task run();
    forever begin
      mbo_wait::cycle();
      #(TB_SAMPLE_PS);
      if (stopped) return;
      if (env.vif.rst_n !== 1'b1) continue;

      // Check data records as the port takes them
      if (env.vif.err_valid && env.vif.err_ready && env.vif.err_record.tag_valid &&
          (env.vif.err_record.code == ERR_DATA_READ || env.vif.err_record.code == ERR_DATA_WRITE ||
           env.vif.err_record.code == ERR_D2H_EXCESS))
        on_record(env.vif.err_record);

      // Check that each first CQE comes after the record of its command
      foreach (watched[i]) begin
        mbo_ref_cmd c = watched[i];
        if (c.cqes == 0 || cqe_cycle.exists(c)) continue;
        cqe_cycle[c] = env.cycle;
        if (!record_cycle.exists(c))
          env.fail($sformatf("data_record_held: CQE of %s written before its record %h was taken",
                             c.name(), code_of[c]));
      end
    end
  endtask
endclass

class mbo_tests_datarec extends mbo_tests;
  // Send extra beats past the length of a D2H command
  static task stretch(mbo_ref_cmd c, int unsigned extra);
    mbo_d2h_job job = null;
    int unsigned waited = 0;
    while (job == null && waited < 50000) begin
      @(posedge env.vif.clk);
      waited++;
      if (c.tag < 0) continue;
      if (env.d2h_port.current != null && int'(env.d2h_port.current.tag) == c.tag)
        job = env.d2h_port.current;
      foreach (env.d2h_port.active[i])
        if (int'(env.d2h_port.active[i].tag) == c.tag) job = env.d2h_port.active[i];
    end
    if (job == null || job.beat >= job.beats) begin
      env.fail($sformatf("data_record_held: no D2H job caught for %s", c.name()));
      return;
    end
    job.beats += extra;
    env.note($sformatf("tests: %s tag %0d sends %0d beats for %0d bytes", c.name(), c.tag,
                       job.beats, c.length));
  endtask

  // Offer tagless doorbell errors to the error stream
  static task bad_doorbells(int unsigned count);
    for (int unsigned n = 0; n < count; n++) host.post_reg(14'h1000 + 14'(8 * 200), 32'(n % 4));
    env.bar.wait_posted();
  endtask

  // Data records while firmware holds the error port. Tagless doorbell errors first take half of
  // the merge FIFO and leave room for the data records, so their commands can complete while the
  // records wait behind the held port. The reads run first, because the completion engine closes
  // tags in order and a held write close would hold their CQEs too. More doorbell errors then
  // overflow the stream, and the port is released after every command has sent its completion
  // request.
  static task data_record_held();
    mbo_ref_sq sqs[$];
    mbo_datarec_probe probe;
    bit [7:0] codes[3] = '{ERR_DATA_READ, ERR_DATA_WRITE, ERR_D2H_EXCESS};
    int unsigned per_kind = 3;
    int unsigned first_fill = 16;
    int unsigned top_fill = 48;
    int unsigned waited = 0;
    bit [31:0] first_count;
    bit [31:0] count;
    setup(env);
    pairs(3, 32, 32, sqs);
    host.db_pct = 100;
    env.be.min_service = 1;
    env.be.max_service = 1;
    probe = new(env, sb);
    fork
      probe.run();
    join_none
    void'(model.expect_record(ERR_DB_RANGE, host.fn, -1, -1, 0, int'(first_fill + top_fill)));
    void'(model.expect_record(ERR_D2H_EXCESS, host.fn, -1, -1, int'(per_kind),
                              int'(2 * per_kind)));

    // Hold the error port and take part of the stream
    host.fwc_status(STAT_ERR_OVERFLOW, first_count);
    env.fw.err_gap_left = 1_000_000;
    bad_doorbells(first_fill);
    env.note($sformatf("tests: error port held, %0d bad doorbells sent", first_fill));

    // Submit reads whose host writes fail
    for (int unsigned n = 0; n < per_kind; n++) begin
      mbo_ref_cmd c;
      longint unsigned frame;
      host.alloc_frame(frame);
      model.add_error(frame + 512, frame + 544, 1);
      env.mem.add_error(frame + 512, frame + 544, 1, -1, error_resp);
      host.submit(sqs[1], host.make_sqe(8'h02, 1, frame, 0, $urandom, 0, 7), c, '{frame});
      expect_true(c.write_error, $sformatf("data_record_held: %s write error not predicted",
                                           c.name()));
      probe.watch(c, ERR_DATA_WRITE);
    end

    // Submit reads whose back end sends bytes past their length
    for (int unsigned n = 0; n < per_kind; n++) begin
      mbo_ref_cmd c;
      host.rw(sqs[2], 0, 4096, 0, c);
      stretch(c, 2);
      probe.watch(c, ERR_D2H_EXCESS);
    end
    env.note($sformatf("tests: %0d reads with write errors and %0d with extra beats submitted",
                       per_kind, per_kind));

    // Let the reads complete before any write holds the close order
    while (!probe.all_requested() && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    repeat (2000) @(posedge env.vif.clk);

    // Submit writes whose host reads fail
    for (int unsigned n = 0; n < per_kind; n++) begin
      mbo_ref_cmd c;
      longint unsigned frame;
      host.alloc_frame(frame);
      model.add_error(frame + 1024, frame + 1536, 0);
      env.mem.add_error(frame + 1024, frame + 1536, 0, -1, error_resp);
      host.fill_random(frame, 0, 0, 4096);
      host.submit(sqs[0], host.make_sqe(8'h01, 1, frame, 0, $urandom, 0, 7), c, '{frame});
      expect_true(c.read_error, $sformatf("data_record_held: %s read error not predicted",
                                          c.name()));
      probe.watch(c, ERR_DATA_READ);
    end
    env.note($sformatf("tests: %0d writes with read errors submitted", per_kind));

    // Wait for every completion request, then overflow the stream
    waited = 0;
    while (!probe.all_requested() && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: completion requests taken after %0d cycles", waited));
    bad_doorbells(top_fill);
    repeat (2000) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d more bad doorbells sent to the held stream", top_fill));

    // Release the port to a slow firmware
    env.fw.err_drain_gap = 20;
    env.fw.err_gap_left = 0;
    env.note("tests: error port released");
    waited = 0;
    while (probe.records_taken < probe.watched.size() && waited < 40000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d data records taken %0d cycles after the release",
                       probe.records_taken, waited));
    host.wait_done();

    // Report each command and check that every kind waited behind the port
    foreach (probe.watched[i]) begin
      mbo_ref_cmd c = probe.watched[i];
      env.note($sformatf("tests: %s record %h, tag %0d, completion request %0d, record taken %0d, CQE %0d",
                         c.name(), probe.code_of[c], c.tag,
                         c.cpl_sent ? longint'(c.cpl_cycle) : -1,
                         probe.record_cycle.exists(c) ? longint'(probe.record_cycle[c]) : -1,
                         probe.cqe_cycle.exists(c) ? longint'(probe.cqe_cycle[c]) : -1));
    end
    host.fwc_status(STAT_ERR_OVERFLOW, count);
    env.note($sformatf("tests: overflow count %0d to %0d", first_count, count));
    expect_true(count > first_count,
                "data_record_held: no tagless record dropped, so the error stream never filled");
    foreach (codes[k]) begin
      int unsigned behind = probe.waited_behind_port(codes[k]);
      env.note($sformatf("tests: %0d records %h taken after their completion request", behind,
                         codes[k]));
      expect_true(behind >= 1,
                  $sformatf("data_record_held: no record %h waited behind the held port", codes[k]));
    end
    probe.stopped = 1;
    host.final_check();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "data_record_held": data_record_held();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
