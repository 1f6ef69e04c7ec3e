// Host address channel holds

class mbo_tests_hold extends mbo_tests_repair_a;
  // Writes of 4 bytes to 96 KiB on two SQs, half failed by the back end at once or part way,
  // as in early_cpl_stop_bound, but with ARREADY low in 90% of cycles. Reads of a failed write
  // can then wait behind a stalled AR inside the block when its completion is taken. No data
  // read of a failed write may still be first offered on AR more than 6 cycles after the
  // completion handshake, which the scoreboard checks at every AR from its first ARVALID.
  static task early_cpl_stop_ar_held();
    mbo_ref_sq sqs[$];
    int unsigned early_count = 0;
    setup(env, 0, 1024);
    load_dword_write();
    env.mem.latency = 50;
    env.mem.reorder = 1;
    env.mem.reorder_spread = 350;
    env.mem.ar_bp_pct = 90;
    sb.early_read_window = early_stop_bound;
    pairs(2, 64, 64, sqs);
    foreach (sqs[i]) begin
      automatic mbo_ref_sq sq = sqs[i];
      active++;
      fork
        begin
          for (int n = 0; n < 40; n++) begin
            mbo_ref_cmd c;
            int unsigned length = $urandom_range(0, 3) == 0 ? 4 * $urandom_range(1, 64) :
                4 * $urandom_range(1024, 24576);
            int unsigned beats = (length + 31) / 32;
            int after = -1;

            // Fail about half of the writes, at once or after some of their beats
            if ($urandom_range(0, 1) != 0) begin
              after = 0;
              if (beats > 2) begin
                case ($urandom_range(0, 2))
                  0: after = 1;
                  1: after = int'(beats / 2);
                  default: after = int'(beats - 1);
                endcase
              end
              early_count++;
            end
            early_write(sq, length, after, c);
          end
          host.ring(sq);
          active--;
        end
      join_none
    end
    while (active != 0) @(posedge env.vif.clk);
    env.note($sformatf("tests: %0d writes of 4 bytes to 96 KiB submitted, %0d failed early, AR held in %0d%% of cycles, read stop bound %0d cycles",
                       2 * 40, early_count, env.mem.ar_bp_pct, early_stop_bound));
    host.final_check();
  endtask

  // D2H reads on one SQ while the host raises AWREADY only once it sees a W beat, which AXI
  // lets a subordinate do, so a manager must not wait for AWREADY before WVALID. The writes must
  // then still reach host memory. The host goes back to the usual AWREADY after the window, so
  // the test ends either way.
  static task aw_after_w();
    mbo_ref_sq sqs[$];
    longint unsigned writes_before;
    int unsigned window = 20000;
    int unsigned waited = 0;
    setup(env);
    pairs(1, 16, 16, sqs);
    env.mem.aw_after_w = 1;
    writes_before = env.mem.write_count;
    for (int n = 0; n < 4; n++) begin
      mbo_ref_cmd c;
      host.rw(sqs[0], 0, 4096, 0, c);
    end
    host.ring(sqs[0]);

    // Wait for the first host write with AWREADY held for W
    while (waited < window && env.mem.write_count == writes_before) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d host writes accepted in %0d cycles with AWREADY waiting for WVALID",
                       env.mem.write_count - writes_before, waited));
    expect_true(env.mem.write_count != writes_before,
                $sformatf("aw_after_w: no host write in %0d cycles while AWREADY waits for WVALID", window));
    env.mem.aw_after_w = 0;
    host.final_check();
  endtask

  // Test dispatch
  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "early_cpl_stop_ar_held": early_cpl_stop_ar_held();
      "aw_after_w": aw_after_w();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
