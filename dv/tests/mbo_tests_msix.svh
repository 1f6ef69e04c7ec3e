// MSI-X merge tests

class mbo_tests_msix extends mbo_tests_ctrl;
  // Post one flush and wait for the write response of its CQE
  static task post_one(mbo_ref_sq sq, int g, string what, output bit [63:0] acked_at);
    mbo_ref_cmd c;
    int prior = sb.acked(g);
    int unsigned waited = 0;
    flush(sq, c);
    host.ring(sq);
    while (sb.acked(g) == prior && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(waited < 5000, $sformatf("%s: CQE on SQ %0d never acknowledged", what, sq.qid));
    acked_at = sb.msix_last_ack[g];
  endtask

  // Messages of a vector issued at or after a cycle
  static function int sent_since(int g, bit [63:0] from);
    bit [63:0] at[$];
    int count = 0;
    intr.issues_of(g, at);
    foreach (at[i]) if (at[i] >= from) count++;
    return count;
  endfunction

  // Messages of a vector against the model's dues since a mark, each in its due's window
  static function void check_phase(string what, int g, int sent_before, int dues_before);
    bit [63:0] at[$];
    int sent;
    int dues = intr.dues_of(g) - dues_before;
    intr.issues_of(g, at);
    sent = at.size() - sent_before;
    env.note($sformatf("%s: %0d messages, %0d expected by the interrupt model", what, sent, dues));
    expect_true(sent == dues, $sformatf("%s: vector %0d sent %0d messages, the model expects %0d",
                                        what, g, sent, dues));
    for (int d = 0; d < dues && d < sent; d++) begin
      mbo_intr_due due = intr.due_of(g, dues_before + d);
      env.note($sformatf("%s: message issued at cycle %0d, %s window %0d to %0d", what,
                         at[sent_before+d], due.why, due.lo, due.hi));
      expect_true(intr.in_window(due, at[sent_before+d]),
                  $sformatf("%s: message issued at cycle %0d outside its %s window %0d to %0d",
                            what, at[sent_before+d], due.why, due.lo, due.hi));
    end
  endfunction

  static task read_pba(string what, int vector, bit expected);
    bit [31:0] pba;
    host.reg_read(14'h3000, pba);
    env.note($sformatf("%s: PBA %h", what, pba));
    expect_true(pba[vector] == expected, $sformatf("%s: PBA %h, bit %0d expected %0d", what, pba,
                                                   vector, expected));
  endtask

  // Several CQEs on a vector masked by its table entry, then by INTMS
  static task msix_merge_mask();
    mbo_ref_sq sq;
    int g;
    int cqes = 6;
    int fns[$] = '{0};
    start(fns);
    host.create_pair(1, 32, 32, sq);
    g = model.gq(0, 1);
    host.db_pct = 100;

    for (int kind = 0; kind < 2; kind++) begin
      string what = "msix_merge_mask INTMS";
      bit [63:0] at[$];
      bit [63:0] acked_at;
      int sent_before;
      int dues_before;
      int acked_before = sb.acked(g);
      int unsigned waited = 0;
      if (kind == 0) what = "msix_merge_mask table entry";
      intr.issues_of(g, at);
      sent_before = at.size();
      dues_before = intr.dues_of(g);

      // Mask vector 1
      sb.msix_hold(0, 1, 1);
      if (kind == 0) begin
        host.reg_write(14'h201C, 1);
        intr.table_mask[g] = 1;
      end else begin
        host.reg_write(14'h0C, 32'h2);
        intr.intms[0] = 32'h2;
      end

      // Post CQEs one at a time, then a batch under one doorbell
      for (int n = 0; n < cqes / 2; n++) post_one(sq, g, what, acked_at);
      for (int n = 0; n < cqes / 2; n++) begin
        mbo_ref_cmd c;
        flush(sq, c);
      end
      host.ring(sq);
      while (sb.acked(g) < acked_before + cqes && waited < 5000) begin
        @(posedge env.vif.clk);
        waited++;
      end
      expect_true(waited < 5000, $sformatf("%s: %0d of %0d CQEs acknowledged", what,
                                           sb.acked(g) - acked_before, cqes));
      repeat (300) @(posedge env.vif.clk);
      env.note($sformatf("%s: %0d CQEs acknowledged while masked", what, cqes));
      expect_true(intr.pending_of(g), $sformatf("%s: the model holds no pending due", what));
      check_phase({what, " while masked"}, g, sent_before, dues_before);
      read_pba({what, " while masked"}, 1, 1);

      // Unmask and expect one message for all of them
      if (kind == 0) begin
        host.reg_write(14'h201C, 0);
        intr.table_mask[g] = 0;
      end else begin
        host.reg_write(14'h10, 32'h2);
        intr.intms[0] = 0;
      end
      sb.msix_hold(0, 1, 0);
      intr.unmasked(g);
      repeat (2000) @(posedge env.vif.clk);
      check_phase({what, " after the unmask"}, g, sent_before, dues_before);
      read_pba({what, " after the unmask"}, 1, 0);
    end

    host.settle();
    intr.check("msix_merge_mask");
    host.final_check();
  endtask

  // THR counts entries from zero, so N entries are due at THR N - 1
  static task msix_merge_threshold();
    mbo_ref_sq sqs[$];
    int g;
    int entries = 4;
    int unsigned tick = 2000;
    int short_time = 3;
    int fns[$] = '{0};
    start(fns);
    for (int q = 1; q <= 2; q++) begin
      mbo_ref_sq sq;
      host.create_cq(q, 32, 1, 1);
      host.create_sq(q, 32, q, 0, sq);
      sqs.push_back(sq);
    end
    g = model.gq(0, 1);
    host.db_pct = 100;
    env.fw.set_tick(tick);
    intr.tick = tick;

    // Threshold with a long aggregation time
    env.fw.set_coalesce(0, entries - 1, 255);
    intr.thr[0] = entries - 1;
    intr.time_units[0] = 255;
    env.note($sformatf("tests: THR %0d, TIME 255, tick %0d cycles", entries - 1, tick));
    for (int round = 0; round < 3; round++) begin
      string what = $sformatf("msix_merge_threshold round %0d", round);
      bit [63:0] at[$];
      bit [63:0] acked_at;
      int sent_before;
      int dues_before;
      intr.issues_of(g, at);
      sent_before = at.size();
      dues_before = intr.dues_of(g);

      // Round 0 uses one CQ, the later rounds alternate two CQs on the same vector
      for (int n = 0; n < entries; n++) begin
        post_one(sqs[round == 0 ? 0 : (round + n) % 2], g, what, acked_at);
        if (n == entries - 1) break;
        repeat (200) @(posedge env.vif.clk);
        expect_true(sent_since(g, 0) == sent_before,
                    $sformatf("%s: message after %0d of %0d CQEs", what, n + 1, entries));
      end
      repeat (1000) @(posedge env.vif.clk);
      env.note($sformatf("%s: CQE %0d acknowledged at cycle %0d", what, entries, acked_at));
      check_phase(what, g, sent_before, dues_before);
      expect_true(sent_since(g, acked_at + 1) == sent_since(g, 0) - sent_before,
                  $sformatf("%s: message issued before the write response of CQE %0d", what,
                            entries));
    end

    // Fewer CQEs than the threshold wait for the aggregation time
    env.fw.set_coalesce(0, entries - 1, short_time);
    intr.time_units[0] = short_time;
    env.note($sformatf("tests: THR %0d, TIME %0d", entries - 1, short_time));
    for (int round = 0; round < 2; round++) begin
      string what = $sformatf("msix_merge_threshold time round %0d", round);
      int count = round == 0 ? 1 : entries - 1;
      bit [63:0] at[$];
      bit [63:0] first_at;
      bit [63:0] acked_at;
      bit [63:0] earliest;
      int sent_before;
      int dues_before;
      intr.issues_of(g, at);
      sent_before = at.size();
      dues_before = intr.dues_of(g);
      for (int n = 0; n < count; n++) begin
        post_one(sqs[n % 2], g, what, acked_at);
        if (n == 0) first_at = acked_at;
      end

      // Nothing before TIME ticks from the first CQE
      earliest = first_at + 64'(short_time) * 64'(tick);
      while (env.cycle + 1 < earliest) @(posedge env.vif.clk);
      expect_true(sent_since(g, 0) == sent_before,
                  $sformatf("%s: message before cycle %0d, %0d ticks after the first CQE", what,
                            earliest, short_time));
      env.note($sformatf("%s: %0d CQEs, first at cycle %0d, none sent by cycle %0d", what, count,
                         first_at, env.cycle));
      repeat (2 * tick + 1000) @(posedge env.vif.clk);
      check_phase(what, g, sent_before, dues_before);
    end

    host.settle();
    intr.check("msix_merge_threshold");
    host.final_check();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "msix_merge_mask": msix_merge_mask();
      "msix_merge_threshold": msix_merge_threshold();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
