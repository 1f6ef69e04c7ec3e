// Fetcher harness simulation

`timescale 1ps / 1ps

module tb_mbo_sq_fetch_fv
  import mbo_pkg::*;
#(
    parameter int RAM_FLOP_BITS = 4096
);

  localparam int CLOCK_PERIOD = 1739;
  localparam int QUEUE_ID_W = 2;
  localparam int ID_SLOT_W = $clog2(ID_FETCH_NUM);
  localparam int RUN_CYCLES = 40000;
  localparam int REPORT_CYCLES = 10000;
  localparam int DRAIN_TIMEOUT = 5000;
  localparam int PHASE_CYCLES = 2000;
  localparam int SHARED_ID = ID_FETCH_NUM - 1;
  // With one I/O round an admin read passes an older I/O read of the shared ID only behind an offer
  // that waits at the port, which random traffic rarely meets, so only the count is reported there.
  localparam bit PASS_DUE = FETCH_IO_SLOTS / ID_FETCH_NUM > 1;

  logic                           clk;
  logic                           rst_n;
  logic          [QUEUE_ID_W-1:0] watch_gq_in;
  logic                           claim_try;
  logic          [QUEUE_ID_W-1:0] claim_gq;
  logic          [      FN_W-1:0] claim_fn;
  logic          [     QID_W-1:0] claim_qid;
  logic          [    QPTR_W-1:0] claim_index;
  logic          [   CLAIM_W-1:0] claim_count;
  logic                           ar_accept;
  logic                           r_try;
  logic          [ ID_SLOT_W-1:0] r_pick;
  logic          [           1:0] r_resp;
  logic                           parse_io_ready;
  logic                           parse_admin_ready;
  logic                           retire_ready;
  logic                           err_ready;
  mbo_fn_state_t [ MAX_FUNCS-1:0] fn_state;

  int unsigned                    seed;
  int unsigned                    claim_percent;
  int unsigned                    parse_percent;
  int unsigned                    delivered_total;
  int unsigned                    watch_total;
  int unsigned                    claims_taken;
  int unsigned                    io_claims;
  int unsigned                    admin_passes;
  int unsigned                    shared_io_order[$];
  int unsigned                    admin_order[$];
  bit                             draining;

  mbo_sq_fetch_fv #(
      .QUEUE_ID_W   (QUEUE_ID_W),
      .RAM_FLOP_BITS(RAM_FLOP_BITS)
  ) u_harness (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch_gq_in      (watch_gq_in),
      .claim_try        (claim_try),
      .claim_gq         (claim_gq),
      .claim_fn         (claim_fn),
      .claim_qid        (claim_qid),
      .claim_index      (claim_index),
      .claim_count      (claim_count),
      .ar_accept        (ar_accept),
      .r_try            (r_try),
      .r_pick           (r_pick),
      .r_resp           (r_resp),
      .parse_io_ready   (parse_io_ready),
      .parse_admin_ready(parse_admin_ready),
      .retire_ready     (retire_ready),
      .err_ready        (err_ready),
      .fn_state         (fn_state)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // Draw every choice after the rising edge
  task automatic drive();
    claim_try         = !draining && ($urandom_range(99) < claim_percent);
    claim_gq          = QUEUE_ID_W'($urandom);
    claim_fn          = FN_W'($urandom_range(3));
    claim_qid         = (claim_gq == '0) ? '0 : QID_W'($urandom_range(255, 1));
    claim_index       = QPTR_W'($urandom);
    claim_count       = CLAIM_W'($urandom_range(FETCH_MAX_ENTRIES));
    ar_accept         = draining || ($urandom_range(3) != 0);
    r_try             = draining || ($urandom_range(3) != 0);
    r_pick            = ID_SLOT_W'($urandom);
    r_resp            = ($urandom_range(31) == 0) ? RESP_SLVERR : RESP_OKAY;
    parse_io_ready    = draining || ($urandom_range(99) < parse_percent);
    parse_admin_ready = draining || ($urandom_range(99) < parse_percent);
    retire_ready      = draining || ($urandom_range(7) != 0);
    err_ready         = draining || ($urandom_range(7) != 0);
    for (int f = 0; f < MAX_FUNCS; f++) begin
      fn_state[f].ready     = 1'b1;
      fn_state[f].resetting = 1'b0;
      fn_state[f].quiesce   = 1'b0;
      fn_state[f].disabling = !draining && ($urandom_range(255) == 0);
      fn_state[f].epoch     = EPOCH_W'(f);
    end
  endtask

  // Count deliveries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_total <= 0;
      watch_total     <= 0;
    end else begin
      if (u_harness.sqe_pop) begin
        delivered_total <= delivered_total + 1;
      end
      if (u_harness.watch_pop) begin
        watch_total <= watch_total + 1;
      end
    end
  end

  // Count admin reads issued ahead of an older I/O read of the shared ID
  // I/O claims with entries take the I/O slots in ring order, so the count of such claims gives
  // the slot and read ID of each one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claims_taken <= 0;
      io_claims    <= 0;
      admin_passes <= 0;
      shared_io_order.delete();
      admin_order.delete();
    end else begin
      if (u_harness.ar_push && u_harness.ar_slot == ID_SLOT_W'(SHARED_ID)) begin
        if (u_harness.ar_admin) begin
          if (shared_io_order.size() != 0 && shared_io_order[0] < admin_order[0]) begin
            admin_passes <= admin_passes + 1;
          end
          void'(admin_order.pop_front());
        end else begin
          void'(shared_io_order.pop_front());
        end
      end
      if (u_harness.claim_valid && u_harness.claim_count != '0) begin
        claims_taken <= claims_taken + 1;
        if (u_harness.claim_admin) begin
          admin_order.push_back(claims_taken);
        end else begin
          io_claims <= io_claims + 1;
          if ((io_claims % FETCH_IO_SLOTS) % ID_FETCH_NUM == SHARED_ID) begin
            shared_io_order.push_back(claims_taken);
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    draining      = 1'b0;
    claim_percent = 25;
    parse_percent = 75;
    watch_gq_in   = QUEUE_ID_W'($urandom);
    rst_n         = 1'b0;
    drive();
    $display("tb_mbo_sq_fetch_fv: seed %0d, watching queue %0d, %0d slots", seed, watch_gq_in,
             FETCH_SLOTS);

    // Release reset
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Run random traffic, changing the load by phase
    // Light phases let the drain catch up with the fills, so slots are reused while the ring
    // is nearly empty as well as while it is full.
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % PHASE_CYCLES == 0) begin
        claim_percent = $urandom_range(60, 2);
        parse_percent = $urandom_range(100, 30);
      end
      #1 drive();
      if (cycle % REPORT_CYCLES == 0) begin
        $display("tb_mbo_sq_fetch_fv: cycle %0d, %0d entries delivered, %0d of the watched queue",
                 cycle, delivered_total, watch_total);
        $display("tb_mbo_sq_fetch_fv: %0d admin reads issued ahead of older I/O reads of ID %0d",
                 admin_passes, SHARED_ID);
      end
    end

    // Drain every slot
    draining = 1'b1;
    for (int cycle = 0; cycle < DRAIN_TIMEOUT && u_harness.slots_total != '0; cycle++) begin
      @(posedge clk);
      #1 drive();
    end
    repeat (4) @(posedge clk);

    if (u_harness.slots_total != '0) begin
      $fatal(1, "tb_mbo_sq_fetch_fv: FAIL, %0d slots still in use after the drain",
             u_harness.slots_total);
    end
    if (u_harness.held != '0) begin
      $fatal(1, "tb_mbo_sq_fetch_fv: FAIL, %0d claimed entries never delivered", u_harness.held);
    end
    if (u_harness.uses != u_harness.USES_REUSED || u_harness.admin_uses < u_harness.USES_W'(
            3 * u_harness.ADMIN_SLOTS
        )) begin
      $fatal(1, "tb_mbo_sq_fetch_fv: FAIL, the slots were not each used three times");
    end
    if (watch_total == 0) begin
      $fatal(1, "tb_mbo_sq_fetch_fv: FAIL, no entry of the watched queue was delivered");
    end
    if (PASS_DUE && admin_passes == 0) begin
      $fatal(1, "tb_mbo_sq_fetch_fv: FAIL, no admin read was issued ahead of an older I/O read");
    end
    $display("tb_mbo_sq_fetch_fv: PASS, %0d entries delivered, %0d of the watched queue",
             delivered_total, watch_total);
    $display("tb_mbo_sq_fetch_fv: %0d admin reads issued ahead of older I/O reads of ID %0d",
             admin_passes, SHARED_ID);
    $finish;
  end

endmodule
