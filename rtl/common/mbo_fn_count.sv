// Work count per function

module mbo_fn_count
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int COUNT_W = 8,
    parameter int ADDS = 1,
    parameter int SUBS = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [     ADDS-1:0] add_valid,
    input  logic [     FN_W-1:0] add_fn   [ADDS],
    input  logic [     SUBS-1:0] sub_valid,
    input  logic [     FN_W-1:0] sub_fn   [SUBS],
    output logic [MAX_FUNCS-1:0] fn_idle
);

  logic [COUNT_W-1:0] fn_count[NUM_FUNCS];
  logic [COUNT_W-1:0] fn_next[NUM_FUNCS];
  logic [NUM_FUNCS-1:0] fn_change;

  // Decode the events of each function and sum them
  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_next[f]   = fn_count[f];
      fn_change[f] = 1'b0;
      for (int a = 0; a < ADDS; a++) begin
        if (add_valid[a] && (NUM_FUNCS == 1 || add_fn[a] == FN_W'(f))) begin
          fn_next[f]   = fn_next[f] + COUNT_W'(1);
          fn_change[f] = 1'b1;
        end
      end
      for (int s = 0; s < SUBS; s++) begin
        if (sub_valid[s] && (NUM_FUNCS == 1 || sub_fn[s] == FN_W'(f))) begin
          fn_next[f]   = fn_next[f] - COUNT_W'(1);
          fn_change[f] = 1'b1;
        end
      end
    end
  end

  // Update the counts
  // No overflow check is made, because the caller sizes COUNT_W for the largest count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        fn_count[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (fn_change[f]) begin
          fn_count[f] <= fn_next[f];
        end
      end
    end
  end

  // Report idle functions
  always_comb begin
    fn_idle = '1;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_idle[f] = fn_count[f] == '0;
    end
  end

endmodule
