// PRP walker disable sweep

module mbo_prp_walk_sweep
  import mbo_pkg::*;
#(
    parameter int NUM_IO_TAGS = IO_TAGS,
    parameter int NUM_ADMIN_TAGS = ADMIN_TAGS_PF
) (
    input logic clk,
    input logic rst_n,

    // Function state
    // verilator lint_off UNUSEDSIGNAL
    // Only the disabling bit of each function matters here.
    input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [MAX_FUNCS-1:0] list_fn_busy,
    output logic          [MAX_FUNCS-1:0] fn_disabling,
    output logic          [MAX_FUNCS-1:0] fn_disabling_q,
    output logic          [MAX_FUNCS-1:0] walk_ctrl_fn_idle,

    // Sweep steps
    input  logic                 sweep_in_flight,
    input  logic                 sweep_take,
    output logic                 sweep_active,
    output logic                 sweep_turn,
    output logic [    TAG_W-1:0] sweep_tag,
    output logic [MAX_FUNCS-1:0] sweep_mask
);

  logic [MAX_FUNCS-1:0] fn_disable_start;
  logic [MAX_FUNCS-1:0] sweep_pending;

  // Follow the function states
  always_comb begin
    for (int f = 0; f < MAX_FUNCS; f++) begin
      fn_disabling[f] = ctrl_all_fn_state[f].disabling;
    end
  end

  assign fn_disable_start = fn_disabling & ~fn_disabling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_disabling_q <= '0;
    end else begin
      fn_disabling_q <= fn_disabling;
    end
  end

  // Sweep the tags of disabled functions
  // A disabled function's tags must stay closed for data after the function is enabled again,
  // so every tag is visited once and cleared when its function is being swept. Registrations go
  // first. Otherwise a step is taken in each cycle in which no mover request can be taken, and
  // on alternate cycles while one can. The epoch is not used because it wraps. The admin tags
  // follow the last I/O tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_pending <= '0;
      sweep_mask    <= '0;
      sweep_active  <= 1'b0;
      sweep_turn    <= 1'b0;
      sweep_tag     <= '0;
    end else begin
      sweep_turn <= !sweep_turn;
      if (!sweep_active && !sweep_in_flight && sweep_pending != '0) begin
        sweep_active  <= 1'b1;
        sweep_mask    <= sweep_pending;
        sweep_pending <= fn_disable_start;
        sweep_tag     <= '0;
      end else begin
        sweep_pending <= sweep_pending | fn_disable_start;
        if (!sweep_active && !sweep_in_flight) begin
          sweep_mask <= '0;
        end
      end
      if (sweep_take) begin
        if (sweep_tag == TAG_W'(NUM_IO_TAGS - 1)) begin
          sweep_tag <= TAG_W'(ADMIN_TAG_BASE);
        end else begin
          sweep_tag <= sweep_tag + 1'b1;
        end
        if (sweep_tag == TAG_W'(ADMIN_TAG_BASE + NUM_ADMIN_TAGS - 1)) begin
          sweep_active <= 1'b0;
        end
      end
    end
  end

  // Report idle functions
  always_comb begin
    for (int f = 0; f < MAX_FUNCS; f++) begin
      walk_ctrl_fn_idle[f] = !list_fn_busy[f] && !sweep_pending[f] && !sweep_mask[f] &&
          !fn_disable_start[f];
    end
  end

endmodule
