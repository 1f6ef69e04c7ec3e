// Dispatch head turn checker

module mbo_cmd_parse_dispatch_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] err_request,
    input logic [1:0] err_fire,
    input logic [1:0] reg_request,
    input logic [1:0] reg_fire,
    input logic [1:0] free_request,
    input logic [1:0] free_fire,
    input logic [1:0] rd_request,
    input logic [1:0] rd_fire
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int STEPS = 4;
  localparam int HEADS = 2;

  logic [STEPS-1:0][HEADS-1:0] request;
  logic [STEPS-1:0][HEADS-1:0] fire;
  logic [STEPS-1:0][HEADS-1:0] passed;

  assign request = {rd_request, free_request, reg_request, err_request};
  assign fire    = {rd_fire, free_fire, reg_fire, err_fire};

  // Note a head passed over by the other head during one wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int s = 0; s < STEPS; s++) begin
        for (int h = 0; h < HEADS; h++) begin
          if (!request[s][h] || fire[s][h]) begin
            passed[s][h] <= 1'b0;
          end else if (fire[s][1-h]) begin
            passed[s][h] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    for (genvar h = 0; h < HEADS; h++) begin : g_head
      a_one_fire :
      assert property (@(posedge clk) disable iff (!rst_n) fire[s][h] |-> request[s][h])
      else $error("step %0d served head %0d without a request", s, h);

      a_turn :
      assert property (@(posedge clk) disable iff (!rst_n)
          request[s][h] && passed[s][h] |-> !fire[s][1-h])
      else $error("step %0d served the other head twice while head %0d waited", s, h);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
