// Completion engine parked list checker

module mbo_cpl_park_sva
  import mbo_pkg::*;
#(
    parameter int NUM_QUEUES = 129,
    parameter int BOUND      = 2 * NUM_QUEUES + 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_QUEUES-1:0] list_nonempty,
    input logic [NUM_QUEUES-1:0] cq_busy,
    input logic [NUM_QUEUES-1:0] cq_blocked,
    input logic [NUM_QUEUES-1:0] cq_dropping,
    input logic [NUM_QUEUES-1:0] cq_disabling,
    input logic                  post_credit,
    input logic                  post_valid,
    input logic                  post_fire,
    input logic                  post_drop,
    input logic                  post_fn_disabling,
    input logic [      GQ_W-1:0] post_gq,
    input logic                  post_rsp_valid,
    input logic                  post_rsp_full,
    input logic                  cq_head_valid,
    input logic [      GQ_W-1:0] cq_head_gq,
    input logic                  cq_deleted_valid,
    input logic [      GQ_W-1:0] cq_deleted_gq,
    input logic                  pick,
    input logic [NUM_QUEUES-1:0] pick_select,
    input logic [NUM_QUEUES-1:0] eligible
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int COUNT_W = $clog2(BOUND + 2);

  logic [      GQ_W-1:0] posts_in_flight[         $];
  logic [NUM_QUEUES-1:0] room;
  logic [   COUNT_W-1:0] waited         [NUM_QUEUES];
  logic                  overdue;
  int                    overdue_cq;

  // Follow CQ room in context order
  // The post replies and the head pulses both leave the context pipeline from S3, so their
  // order is the order in which the CQ context saw them. Room appears with a head commit
  // applied after the failing post, whatever the engine has done with its list by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posts_in_flight.delete();
      room <= '0;
    end else begin
      logic [GQ_W-1:0] replied;
      if (post_fire && !post_drop) begin
        posts_in_flight.push_back(post_gq);
      end
      if (post_rsp_valid) begin
        replied = posts_in_flight.pop_front();
        if (post_rsp_full && int'(replied) < NUM_QUEUES) begin
          room[replied] <= 1'b0;
        end
      end
      if (cq_head_valid && int'(cq_head_gq) < NUM_QUEUES) begin
        room[cq_head_gq] <= 1'b1;
      end
      if (cq_deleted_valid && int'(cq_deleted_gq) < NUM_QUEUES) begin
        room[cq_deleted_gq] <= 1'b0;
      end
    end
  end

  // Count the cycles a parked list with room could have been picked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        waited[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        if (!(list_nonempty[c] && cq_blocked[c] && !cq_busy[c] && !cq_dropping[c] && room[c] &&
              !cq_disabling[c])) begin
          waited[c] <= '0;
        end else if (post_credit && waited[c] <= COUNT_W'(BOUND)) begin
          waited[c] <= waited[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    overdue    = 1'b0;
    overdue_cq = 0;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (waited[c] > COUNT_W'(BOUND)) begin
        overdue    = 1'b1;
        overdue_cq = c;
      end
    end
  end

  // A parked completion leaves its list once its CQ has room
  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else $error("CQ %0d has room but its parked completions were not retried", overdue_cq);

  // A pick selects exactly one eligible CQ
  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|pick_select) == pick) && ((pick_select & (pick_select - 1'b1)) == '0))
  else $error("CQ pick selects %0d CQs", $countones(pick_select));

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_select & ~eligible) == '0)
  else $error("CQ pick selects a CQ that is not eligible");

  // The decoded drop check agrees with the CQ and function numbers of the head
  a_drop_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid |-> post_drop == (cq_dropping[post_gq] || post_fn_disabling))
  else $error("post drop of CQ %0d disagrees with its dropping and disabling flags", post_gq);

  /* verilator lint_on SYNCASYNCNET */

endmodule
