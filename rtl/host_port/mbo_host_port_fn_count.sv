// Outstanding accesses per function

module mbo_host_port_fn_count
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_valid,
    input  logic [     FN_W-1:0] start_fn,
    input  logic                 real_done_valid,
    input  logic [     FN_W-1:0] real_done_fn,
    input  logic                 internal_done_valid,
    input  logic [     FN_W-1:0] internal_done_fn,
    output logic [MAX_FUNCS-1:0] fn_idle
);

  logic [FN_COUNT_W-1:0] fn_count[NUM_FUNCS];

  // Apply one start and up to two finishes a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        fn_count[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        logic start;
        logic real_done;
        logic internal_done;
        start         = start_valid && (NUM_FUNCS == 1 || start_fn == FN_W'(f));
        real_done     = real_done_valid && (NUM_FUNCS == 1 || real_done_fn == FN_W'(f));
        internal_done = internal_done_valid && (NUM_FUNCS == 1 || internal_done_fn == FN_W'(f));
        if (start || real_done || internal_done) begin
          fn_count[f] <= fn_count[f] + FN_COUNT_W'(start) - FN_COUNT_W'(real_done)
              - FN_COUNT_W'(internal_done);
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
