// One held class against the fetch and list slots

class mbo_tests_class extends mbo_tests_held_list;
  // Port counts over a held window
  static bit watch_on;
  static int unsigned cmd_ready_cycles;
  static int unsigned cmd_handshakes;
  static int unsigned mbx_handshakes;

  // Count the cycles with cmd_ready high and the handshakes of both outputs at the ports
  static task watch_ports();
    cmd_ready_cycles = 0;
    cmd_handshakes = 0;
    mbx_handshakes = 0;
    watch_on = 1;
    fork
      while (watch_on) begin
        @(posedge env.vif.clk);
        #(TB_SAMPLE_PS - 20);
        if (env.vif.cmd_ready) cmd_ready_cycles++;
        if (env.vif.cmd_valid && env.vif.cmd_ready) cmd_handshakes++;
        if (env.vif.mbx_valid && env.vif.mbx_ready) mbx_handshakes++;
      end
    join_none
  endtask

  static function int unsigned count_consumed(mbo_ref_cmd cmds[$]);
    int unsigned count = 0;
    foreach (cmds[i]) if (cmds[i].consumed) count++;
    return count;
  endfunction

  static function int unsigned count_with_cqe(mbo_ref_cmd cmds[$]);
    int unsigned count = 0;
    foreach (cmds[i]) if (cmds[i].cqes != 0) count++;
    return count;
  endfunction

  // Command stream held with every I/O SQ of the function rung deep, then admin commands
  static task class_fetch_io_held();
    int fns[$] = '{0};
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    bit [63:0] rung;
    int unsigned fetched;
    int unsigned handed;
    int unsigned waited = 0;
    start(fns, 0, 1024, 33, 64);
    host.create_cq(1, 1024);
    for (int q = 1; q <= 8; q++) begin
      mbo_ref_sq sq;
      host.create_sq(q, 128, 1, 0, sq);
      sqs.push_back(sq);
    end
    env.note("tests: admin SQ of 64 entries, CQ 1 of 1024 entries, eight I/O SQs of 128 entries");
    host.db_pct = 0;
    env.be.cmd_bp_pct = 100;
    repeat (2) @(posedge env.vif.clk);
    watch_ports();

    // Ring 120 reads of 512 bytes on each I/O SQ
    for (int n = 0; n < 120; n++) begin
      foreach (sqs[i]) begin
        mbo_ref_cmd c;
        host.rw(sqs[i], 0, 512, 0, c);
        io.push_back(c);
      end
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    rung = env.cycle;
    env.note($sformatf("tests: %0d reads of 512 bytes rung on %0d I/O SQs at cycle %0d with cmd_ready low",
                       io.size(), sqs.size(), rung));

    // Check the I/O backlog that the host has seen fetched
    repeat (3000) @(posedge env.vif.clk);
    fetched = mbo_tests_repair_b::count_fetched(io);
    env.note($sformatf("tests: %0d of %0d reads fetched by cycle %0d, cmd_ready high in %0d cycles, %0d taken on the command stream",
                       fetched, io.size(), env.cycle, cmd_ready_cycles, cmd_handshakes));
    expect_true(fetched >= 200,
                $sformatf("class_fetch_io_held: only %0d reads fetched behind the held command stream, 200 needed",
                          fetched));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "class_fetch_io_held: cmd_ready rose while the command stream was to be held");

    // Ring ten Get Features and wait for the mailbox and the CQEs
    for (int n = 0; n < 10; n++) begin
      mbo_ref_cmd c;
      mbo_tests_repair_b::admin_get_queues(c);
      admin.push_back(c);
    end
    rung = env.cycle;
    while (count_consumed(admin) < admin.size() && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    handed = mbo_tests_repair_b::count_dispatched(admin);
    env.note($sformatf("tests: %0d of %0d Get Features handed to the mailbox and %0d completed in %0d cycles from cycle %0d, %0d mailbox handshakes, %0d reads fetched, %0d taken on the command stream",
                       handed, admin.size(), count_consumed(admin), waited, rung, mbx_handshakes,
                       mbo_tests_repair_b::count_fetched(io), cmd_handshakes));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "class_fetch_io_held: the held command stream took a command");
    expect_true(handed == admin.size(),
                $sformatf("class_fetch_io_held: %0d of %0d Get Features reached the mailbox within 5000 cycles while %0d reads waited for the held command stream",
                          handed, admin.size(), fetched));
    expect_true(count_consumed(admin) == admin.size(),
                $sformatf("class_fetch_io_held: %0d of %0d Get Features completed within 5000 cycles",
                          count_consumed(admin), admin.size()));

    // Open the stream and drain every command
    watch_on = 0;
    env.be.cmd_bp_pct = 0;
    env.note("tests: cmd_ready opened");
    final_all();
  endtask

  // List slots taken by reads whose completions are held, many list reads waiting behind them,
  // then one Get Features
  static task class_fetch_list_wait();
    int fns[$] = '{0};
    int unsigned per_queue[5] = '{40, 60, 60, 60, 60};
    mbo_ref_sq sqs[$];
    mbo_ref_cmd lists[$];
    mbo_ref_cmd admin[$];
    mbo_ref_cmd c;
    bit [63:0] rung;
    int unsigned released;
    int unsigned waiting;
    int unsigned handed;
    int unsigned waited = 0;
    start(fns, 0, 2048);
    pairs(5, 64, 64, sqs);
    host.db_pct = 0;
    env.be.hold_completions = 1;

    // Ring reads of 12 to 24 KiB through PRP lists on SQs 1 to 5
    foreach (sqs[i]) begin
      for (int unsigned n = 0; n < per_queue[i]; n++) begin
        host.list_rw(sqs[i], 0, 512 * $urandom_range(24, 48), 0, 0, '{}, c);
        lists.push_back(c);
      end
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    rung = env.cycle;
    env.note($sformatf("tests: %0d list reads of 12 to 24 KiB rung on %0d SQs at cycle %0d with completions held",
                       lists.size(), sqs.size(), rung));

    // Check that the list slots are full and list reads wait behind them
    repeat (8000) @(posedge env.vif.clk);
    released = mbo_tests_repair_b::count_dispatched(lists);
    waiting = mbo_tests_repair_b::count_fetched(lists) - released;
    env.note($sformatf("tests: by cycle %0d %0d list reads released, %0d with a CQE, %0d completions held, %0d fetched and waiting, %0d not fetched",
                       env.cycle, released, count_with_cqe(lists), env.be.held.size(), waiting,
                       lists.size() - mbo_tests_repair_b::count_fetched(lists)));
    expect_true(released >= 32,
                $sformatf("class_fetch_list_wait: only %0d list reads released, 32 list slots expected taken",
                          released));
    expect_true(count_with_cqe(lists) == 0,
                "class_fetch_list_wait: a list read completed while the completions were held");
    expect_true(waiting != 0 && released < lists.size(),
                "class_fetch_list_wait: no fetched list read waits for a list slot");

    // Ring one Get Features
    mbo_tests_repair_b::admin_get_queues(c);
    admin.push_back(c);
    rung = env.cycle;
    wait_dispatched(admin, 8000, waited);
    handed = mbo_tests_repair_b::count_dispatched(admin);
    env.note($sformatf("tests: %0d of 1 Get Features handed to the mailbox in %0d cycles from cycle %0d, %0d list reads released, %0d fetched",
                       handed, waited, rung, mbo_tests_repair_b::count_dispatched(lists),
                       mbo_tests_repair_b::count_fetched(lists)));
    expect_true(handed != 0,
                $sformatf("class_fetch_list_wait: the Get Features did not reach the mailbox within 8000 cycles while %0d list reads waited for a list slot",
                          waiting));

    // Release the completions and drain every command
    env.be.release_completions();
    env.note($sformatf("tests: completions released at cycle %0d", env.cycle));
    final_all();
  endtask

  // Command stream held with two I/O list reads fetched, then a Get Log Page through a PRP list
  static task class_list_admin_list();
    int fns[$] = '{0};
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    mbo_ref_cmd c;
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned dwords;
    bit [63:0] rung;
    int unsigned fetched;
    int unsigned handed;
    int unsigned waited = 0;
    start(fns, 0, 512);

    // Load Get Log Page as one 16 KiB read in the firmware and the model
    dwords = env.fw.log_page_bytes / 4;
    env.fw.set_opcode(1, 8'h02, DIR_D2H, LEN_FIXED, dwords);
    model.set_opcode(1, 8'h02, DIR_D2H, LEN_FIXED, dwords);

    pairs(1, 16, 16, sqs);
    host.db_pct = 0;
    env.be.cmd_bp_pct = 100;
    repeat (2) @(posedge env.vif.clk);
    watch_ports();

    // Ring two 12 KiB list reads on SQ 1
    for (int n = 0; n < 2; n++) begin
      host.list_rw(sqs[0], 0, 12288, 0, 0, '{}, c);
      io.push_back(c);
    end
    host.ring(sqs[0]);
    rung = env.cycle;
    repeat (2000) @(posedge env.vif.clk);
    fetched = mbo_tests_repair_b::count_fetched(io);
    handed = mbo_tests_repair_b::count_dispatched(io);
    env.note($sformatf("tests: %0d of %0d I/O list reads fetched and %0d handed over in %0d cycles from cycle %0d, cmd_ready high in %0d cycles",
                       fetched, io.size(), handed, env.cycle - rung, rung, cmd_ready_cycles));
    expect_true(fetched == io.size() && handed == 0,
                $sformatf("class_list_admin_list: %0d of %0d I/O list reads fetched and %0d handed over, all fetched and none handed over expected",
                          fetched, io.size(), handed));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "class_list_admin_list: cmd_ready rose while the command stream was to be held");

    // Ring Get Log Page of 16 KiB, its PRP2 a list pointer
    host.build_prps(env.fw.log_page_bytes, 0, 0, '{}, prp1, prp2, frames);
    host.admin(host.make_sqe(8'h02, 0, prp1, prp2, {16'(dwords - 1), 8'd0, 8'hC0}, 0, 0), 0, 0, c,
               frames, 0);
    admin.push_back(c);
    rung = env.cycle;
    wait_dispatched(admin, 8000, waited);
    env.note($sformatf("tests: Get Log Page handed to the mailbox %0d times in %0d cycles from cycle %0d, PRP2 %h, %0d list reads, %0d I/O taken on the command stream",
                       c.dispatches, waited, rung, prp2, c.list_reads, cmd_handshakes));
    expect_true(c.dispatches != 0,
                "class_list_admin_list: the Get Log Page did not reach the mailbox within 8000 cycles while two I/O list reads waited for the held command stream");

    // Wait for its data and CQE while the stream stays held
    waited = 0;
    while (c.dispatches != 0 && !c.consumed && waited < 8000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d of 1 Get Log Page completed, %0d of %0d bytes written, %0d I/O taken on the command stream",
                       c.consumed, c.written_count, c.length, cmd_handshakes));
    expect_true(cmd_ready_cycles == 0 && cmd_handshakes == 0,
                "class_list_admin_list: the held command stream took a command");
    expect_true(c.consumed,
                "class_list_admin_list: the Get Log Page did not complete while the command stream was held");

    // Open the stream and drain every command
    watch_on = 0;
    env.be.cmd_bp_pct = 0;
    env.note("tests: cmd_ready opened");
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "class_fetch_io_held": class_fetch_io_held();
      "class_fetch_list_wait": class_fetch_list_wait();
      "class_list_admin_list": class_list_admin_list();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
