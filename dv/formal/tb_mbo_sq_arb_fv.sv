// Arbiter harness simulation

`timescale 1ps / 1ps

module tb_mbo_sq_arb_fv;
  import mbo_pkg::*;

  parameter int NUM_FUNCS = 1;
  parameter int IOQ_PER_FUNC = 128;
  parameter int GROUP_SIZE = (IOQ_PER_FUNC < 64) ? IOQ_PER_FUNC : 64;

  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1;
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC;
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int QUEUE_W = $clog2(IOQ_PER_FUNC);
  localparam int CLOCK_PERIOD = 1739;
  localparam int RUN_CYCLES = 100000;
  localparam int REPORT_CYCLES = 25000;
  localparam int PHASE_CYCLES = 5000;

  logic                                  clk;
  logic                                  rst_n;
  logic            [FN_INDEX_W-1:0]      watch_fn_in;
  logic            [   QUEUE_W-1:0]      target_in;
  logic            [   QUEUE_W-1:0]      rival_in;
  logic            [NUM_QUEUES-1:0][1:0] prio_in;
  logic            [ NUM_FUNCS-1:0][2:0] ams_in;
  logic            [NUM_QUEUES-1:0]      sq_ready;
  mbo_fn_state_t   [ NUM_FUNCS-1:0]      fn_state;
  logic                                  cfg_wr_valid;
  mbo_cfg_wr_t                           cfg_wr;
  logic                                  claim_ready;
  logic                                  done_try;
  logic            [   CLAIM_W-1:0]      done_count;
  logic                  [          1:0] slot_free_try;
  logic                                  admin_held_try;
  logic                                  entry_done_valid;
  mbo_entry_done_t                       entry_done;
  logic            [     TAG_W-1:0]      io_free;
  logic            [ MAX_FUNCS-1:0][6:0] admin_free;
  logic                                  tag_free_valid;
  logic                                  free_stale;
  mbo_tag_free_t                         tag_free;

  int unsigned                           seed;
  int unsigned                           ready_percent;
  int unsigned                           grants;
  int unsigned                           watch_grants;

  mbo_sq_arb_fv #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .GROUP_SIZE  (GROUP_SIZE)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .watch_fn_in     (watch_fn_in),
      .target_in       (target_in),
      .rival_in        (rival_in),
      .prio_in         (prio_in),
      .ams_in          (ams_in),
      .sq_ready        (sq_ready),
      .fn_state        (fn_state),
      .cfg_wr_valid    (cfg_wr_valid),
      .cfg_wr          (cfg_wr),
      .claim_ready     (claim_ready),
      .done_try        (done_try),
      .done_count      (done_count),
      .slot_free_try   (slot_free_try),
      .admin_held_try  (admin_held_try),
      .entry_done_valid(entry_done_valid),
      .entry_done      (entry_done),
      .io_free         (io_free),
      .admin_free      (admin_free),
      .tag_free_valid  (tag_free_valid),
      .tag_free        (tag_free),
      .free_stale      (free_stale)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // Draw every choice after the rising edge
  task automatic drive();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_ready[q] = $urandom_range(99) < ready_percent;
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_state[f]           = '0;
      fn_state[f].ready     = $urandom_range(499) != 0;
      fn_state[f].quiesce   = $urandom_range(999) == 0;
      fn_state[f].resetting = $urandom_range(4999) == 0;
    end
    cfg_wr_valid     = $urandom_range(199) == 0;
    cfg_wr           = '0;
    cfg_wr.target    = ($urandom_range(1) == 0) ? CFG_ARB : CFG_FN_ARB;
    cfg_wr.fn        = FN_W'($urandom_range(NUM_FUNCS - 1));
    cfg_wr.data      = $urandom;
    claim_ready      = $urandom_range(3) != 0;
    done_try         = $urandom_range(1) == 0;
    done_count       = CLAIM_W'($urandom_range(u_harness.done.limit));
    slot_free_try    = 2'($urandom);
    admin_held_try   = 1'($urandom);
    entry_done_valid = $urandom_range(3) == 0;
    entry_done       = '0;
    entry_done.admin = $urandom_range(7) == 0;
    entry_done.fn    = FN_W'($urandom_range(NUM_FUNCS - 1));
    io_free          = TAG_W'($urandom_range(IO_TAGS));
    for (int f = 0; f < MAX_FUNCS; f++) begin
      admin_free[f] = 7'($urandom_range(ADMIN_TAGS_PER_VF));
    end
    tag_free_valid = $urandom_range(3) == 0;
    free_stale = $urandom_range(7) == 0;
    tag_free.tag   = TAG_W'($urandom_range(NUM_TAGS_MAX - 1));
    tag_free.fn    = FN_W'($urandom_range(NUM_FUNCS - 1));
  endtask

  // Count grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grants       <= 0;
      watch_grants <= 0;
    end else begin
      if (u_harness.u_dut.grant) begin
        grants <= grants + 1;
      end
      if (u_harness.target_granted) begin
        watch_grants <= watch_grants + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    ready_percent = 90;
    watch_fn_in   = FN_INDEX_W'($urandom_range(NUM_FUNCS - 1));
    target_in     = QUEUE_W'($urandom);
    rival_in      = target_in + QUEUE_W'($urandom_range(IOQ_PER_FUNC - 1, 1));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      prio_in[q] = 2'($urandom);
    end
    prio_in[int'(watch_fn_in)*QUEUES_PER_FUNC+int'(rival_in)+1] =
        prio_in[int'(watch_fn_in)*QUEUES_PER_FUNC+int'(target_in)+1];
    for (int f = 0; f < NUM_FUNCS; f++) begin
      ams_in[f] = ($urandom_range(1) == 0) ? 3'd0 : 3'd1;
    end
    rst_n = 1'b0;
    drive();
    $display(
        "tb_mbo_sq_arb_fv: seed %0d, %0d functions of %0d I/O SQs in groups of %0d, function 0 AMS %0d",
        seed, NUM_FUNCS, IOQ_PER_FUNC, GROUP_SIZE, ams_in[0]);

    // Release reset
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Run random traffic, changing the ready rate by phase
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % PHASE_CYCLES == 0) begin
        ready_percent = $urandom_range(100, 20);
      end
      #1 drive();
      if (cycle % REPORT_CYCLES == 0) begin
        $display("tb_mbo_sq_arb_fv: cycle %0d, %0d grants, %0d to the watched target", cycle,
                 grants, watch_grants);
      end
    end

    if (grants == 0 || watch_grants == 0) begin
      $fatal(1, "tb_mbo_sq_arb_fv: FAIL, %0d grants and %0d to the watched target", grants,
             watch_grants);
    end
    $display("tb_mbo_sq_arb_fv: PASS, %0d grants, %0d to the watched target", grants, watch_grants);
    $finish;
  end

endmodule
