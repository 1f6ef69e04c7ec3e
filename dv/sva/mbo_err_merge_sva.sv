// Error merge checker

module mbo_err_merge_sva #(
    parameter int N_SRC = 4,
    parameter int REC_W = 66,
    parameter int DEPTH = 32,
    parameter int TAG_BIT = 0,
    parameter logic [N_SRC-1:0] NO_DROP_MASK = '0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [          N_SRC-1:0] src_valid,
    input logic [          N_SRC-1:0] src_ready,
    input logic [          REC_W-1:0] src_record       [N_SRC],
    input logic [          N_SRC-1:0] src_drop,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          REC_W-1:0] out_record,
    input logic [          N_SRC-1:0] taken_valid,
    input logic [          REC_W-1:0] taken_record,
    input logic [               15:0] overflow_count,
    input logic                       merge_fifo_push,
    input logic [          REC_W-1:0] merge_fifo_record,
    input logic [$clog2(DEPTH+1)-1:0] merge_fifo_count,
    input logic [          N_SRC-1:0] hold_push,
    input logic [                1:0] hold_count       [N_SRC]
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [15:0] SATURATED = '1;

  logic [N_SRC-1:0] waiting_record;
  logic [N_SRC-1:0] tagged_accept;
  logic [N_SRC-1:0] tagless_arrival;
  logic [N_SRC-1:0] tagless_lost;
  logic             counted_loss;
  logic [     15:0] overflow_previous;

  for (genvar s = 0; s < N_SRC; s++) begin : g_source
    assign waiting_record[s]  = src_record[s][TAG_BIT] || NO_DROP_MASK[s];
    assign tagged_accept[s]   = src_valid[s] && src_ready[s] && waiting_record[s];
    assign tagless_arrival[s] = src_valid[s] && !waiting_record[s];
    assign tagless_lost[s]    = tagless_arrival[s] && hold_count[s] == 2'd2;

    // Take tagless records at once
    a_tagless_ready :
    assert property (@(posedge clk) disable iff (!rst_n) tagless_arrival[s] |-> src_ready[s])
    else $error("source %0d stalled a tagless record", s);

    // Queue tagged records directly
    a_tagged_pushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        tagged_accept[s] |-> merge_fifo_push && merge_fifo_record == src_record[s])
    else $error("source %0d tagged record accepted but not queued", s);

    a_tagged_waits_for_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[s] && waiting_record[s] && merge_fifo_count == COUNT_WIDTH'(DEPTH)
        |-> !src_ready[s])
    else $error("source %0d tagged record accepted while the output FIFO is full", s);

    // Lose tagless records only to a full holding register
    a_drop_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        tagless_arrival[s] && !hold_push[s] |-> hold_count[s] == 2'd2)
    else $error("source %0d tagless record lost with holding room", s);

    a_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) hold_count[s] <= 2'd2)
    else $error("source %0d holding register overfilled", s);

    // Check the source handshake
    mbo_vr_sva #(
        .WIDTH(REC_W)
    ) u_src_vr (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(src_valid[s]),
        .ready(src_ready[s]),
        .data (src_record[s])
    );
  end

  assign counted_loss = (|tagless_lost || |src_drop) && overflow_count != SATURATED;

  // Remember the last counter value
  always_ff @(posedge clk) begin
    overflow_previous <= overflow_count;
  end

  // Check the overflow counter
  a_overflow_counts_loss :
  assert property (@(posedge clk) disable iff (!rst_n) counted_loss |=> !$stable(overflow_count))
  else $error("tagless record lost without counting");

  a_overflow_needs_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !(|tagless_lost) && !(|src_drop) |=> $stable(
      overflow_count
  ))
  else $error("overflow_count moved without a lost record");

  a_overflow_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_count >= overflow_previous)
  else $error("overflow_count decreased");

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow_count == SATURATED |=> overflow_count == SATURATED)
  else $error("overflow_count left saturation");

  // Report each record taken at the output a cycle later
  a_taken_after_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |=> $onehot(taken_valid) && taken_record == $past(out_record))
  else $error("record taken at the output without its taken pulse");

  a_taken_needs_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && out_ready) |=> taken_valid == '0)
  else $error("taken pulse without a record taken at the output");

  // Check the output handshake
  mbo_vr_sva #(
      .WIDTH(REC_W)
  ) u_out_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_record)
  );

  /* verilator lint_on SYNCASYNCNET */

endmodule
