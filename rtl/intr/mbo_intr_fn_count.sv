// Interrupt work per function

module mbo_intr_fn_count
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 event_valid,
    input  logic [     FN_W-1:0] event_fn,
    input  logic                 pending_valid,
    input  logic [     FN_W-1:0] pending_fn,
    input  logic                 retire_valid,
    input  logic [     FN_W-1:0] retire_fn,
    input  logic                 done_valid,
    input  logic [     FN_W-1:0] done_fn,
    output logic [MAX_FUNCS-1:0] fn_idle
);

  logic [FN_COUNT_W-1:0] fn_count[NUM_FUNCS];

  // Add queued work and remove finished work
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        fn_count[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        logic add_event;
        logic add_pending;
        logic remove_retire;
        logic remove_done;
        add_event     = event_valid && (NUM_FUNCS == 1 || event_fn == FN_W'(f));
        add_pending   = pending_valid && (NUM_FUNCS == 1 || pending_fn == FN_W'(f));
        remove_retire = retire_valid && (NUM_FUNCS == 1 || retire_fn == FN_W'(f));
        remove_done   = done_valid && (NUM_FUNCS == 1 || done_fn == FN_W'(f));
        if (add_event || add_pending || remove_retire || remove_done) begin
          fn_count[f] <= fn_count[f] + FN_COUNT_W'(add_event) + FN_COUNT_W'(add_pending)
              - FN_COUNT_W'(remove_retire) - FN_COUNT_W'(remove_done);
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
