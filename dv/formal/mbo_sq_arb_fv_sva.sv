// Arbiter grant wait checker

module mbo_sq_arb_fv_sva
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS       = 1,
    parameter  int IOQ_PER_FUNC    = 4,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                grant,
    input logic          [      GQ_W-1:0]      win_gq,
    input logic          [NUM_QUEUES-1:0]      sq_ready,
    input logic          [NUM_QUEUES-1:0][1:0] prio,
    input logic          [ NUM_FUNCS-1:0][2:0] ams,
    input mbo_fn_state_t [ NUM_FUNCS-1:0]      fn_state,
    input logic                                done_valid,
    input logic          [      GQ_W-1:0]      done_gq
);

  /* verilator lint_off SYNCASYNCNET */

  localparam logic [2:0] AMS_WRR = 3'd1;

  logic [NUM_QUEUES-1:0] busy;
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] eligible_before;

  // Mark queues with a claim in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy            <= '0;
      eligible_before <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (grant && win_gq == GQ_W'(q)) begin
          busy[q] <= 1'b1;
        end else if (done_valid && done_gq == GQ_W'(q)) begin
          busy[q] <= 1'b0;
        end
      end
      eligible_before <= eligible;
    end
  end

  // Grant a queue again only after its claim is applied
  a_grant_applied :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !busy[win_gq])
  else $error("SQ %0d granted with its claim in flight", win_gq);

  // Check every pair of I/O SQs in one function and class
  // Each waiting target keeps the set of rivals granted since its wait began, and a rival
  // already in the set must not be granted again.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    logic fn_ok;
    logic fn_wrr;

    assign fn_ok = fn_state[f].ready && !fn_state[f].quiesce && !fn_state[f].disabling
        && !fn_state[f].resetting;
    assign fn_wrr = ams[f] == AMS_WRR;

    for (genvar t = 1; t <= IOQ_PER_FUNC; t++) begin : g_target
      localparam int TARGET = f * QUEUES_PER_FUNC + t;

      logic                  waiting;
      logic [IOQ_PER_FUNC:1] rival;
      logic [IOQ_PER_FUNC:1] granted_once;

      assign eligible[TARGET] = sq_ready[TARGET] && !busy[TARGET] && fn_ok;
      assign waiting = eligible[TARGET] && eligible_before[TARGET];

      for (genvar r = 1; r <= IOQ_PER_FUNC; r++) begin : g_rival
        localparam int RIVAL = f * QUEUES_PER_FUNC + r;

        assign rival[r] = r != t && grant && win_gq == GQ_W'(RIVAL)
            && (!fn_wrr || prio[RIVAL] == prio[TARGET]);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          granted_once <= '0;
        end else if (!eligible[TARGET] || (grant && win_gq == GQ_W'(TARGET))) begin
          granted_once <= '0;
        end else if (waiting) begin
          granted_once <= granted_once | rival;
        end
      end

      a_rival_twice :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting && |rival |-> !(|(rival & granted_once)))
      else $error("SQ %0d passed over twice by SQ %0d", TARGET, win_gq);
    end

    assign eligible[f*QUEUES_PER_FUNC] = 1'b0;
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
