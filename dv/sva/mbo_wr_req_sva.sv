// Write mover request checker

module mbo_wr_req_sva #(
    parameter int CONTEXTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                walk_issue,
    input logic [CONTEXTS-1:0] walk_issue_ctx,
    input logic [CONTEXTS-1:0] ctx_walking,
    input logic                walk_ctx_ready,
    input logic                req_err_push,
    input logic                req_err_in_ready,
    input logic                desc_push,
    input logic                desc_in_ready
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Pushes that no ready guards find room
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_err_push |-> req_err_in_ready)
  else $error("error record pushed into a full queue");

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_in_ready)
  else $error("descriptor pushed into a full queue");

  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_issue |-> walk_ctx_ready)
  else $error("chunk request issued with every request slot taken");

  // One chunk request per context at a time
  a_walk_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_issue |-> (walk_issue_ctx & ctx_walking) == '0)
  else $error("second chunk request for a context in flight");

  /* verilator lint_on SYNCASYNCNET */

endmodule
