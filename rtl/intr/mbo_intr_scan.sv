// Pending vector picker

module mbo_intr_scan
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int QUEUES_PER_FUNC = PF_IOQ_PER_FUNC + 1,
    localparam int NUM_VECTORS     = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [NUM_VECTORS-1:0] eligible,
    input  logic                   take,
    output logic                   pick_valid,
    output logic [      VEC_W-1:0] pick_vector,
    output logic [       FN_W-1:0] pick_fn
);

  localparam int GROUPS_PER_FN = (QUEUES_PER_FUNC + SCAN_GROUP - 1) / SCAN_GROUP;
  localparam int GROUPS = NUM_FUNCS * GROUPS_PER_FN;
  localparam int GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int BIT_INDEX_W = $clog2(SCAN_GROUP);

  logic [   SCAN_GROUP-1:0] group_bits         [GROUPS];
  logic [       GROUPS-1:0] group_any;
  logic [        VEC_W-1:0] group_base         [GROUPS];
  logic [         FN_W-1:0] group_fn           [GROUPS];
  logic [       GROUPS-1:0] unused_group_grant;
  logic [GROUP_INDEX_W-1:0] group_index;
  logic                     group_found;
  logic                     group_load;
  logic                     group_valid_q;
  logic [GROUP_INDEX_W-1:0] group_q;
  logic [   SCAN_GROUP-1:0] bits;
  logic [   SCAN_GROUP-1:0] group_used         [GROUPS];
  logic [   SCAN_GROUP-1:0] bit_pointer        [GROUPS];
  logic [   SCAN_GROUP-1:0] bit_grant;
  logic [  BIT_INDEX_W-1:0] bit_index;
  logic                     bit_found;

  // Cut the vectors into groups of one function each
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FN = g / GROUPS_PER_FN;
    localparam int FIRST = (g % GROUPS_PER_FN) * SCAN_GROUP;

    for (genvar b = 0; b < SCAN_GROUP; b++) begin : g_bit
      if (FIRST + b < QUEUES_PER_FUNC) begin : g_used
        assign group_bits[g][b] = eligible[FN*QUEUES_PER_FUNC+FIRST+b];
        assign group_used[g][b] = 1'b1;
      end else begin : g_pad
        assign group_bits[g][b] = 1'b0;
        assign group_used[g][b] = 1'b0;
      end
    end

    assign group_any[g]  = |group_bits[g];
    assign group_base[g] = VEC_W'(FN * QUEUES_PER_FUNC + FIRST);
    assign group_fn[g]   = FN_W'(FN);
  end

  // Choose a group, then hold it while it has work
  mbo_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_any),
      .advance    (group_load),
      .grant      (unused_group_grant),
      .grant_index(group_index),
      .grant_valid(group_found)
  );

  assign group_load = !group_valid_q || !bit_found || take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_q       <= '0;
    end else if (group_load) begin
      group_valid_q <= group_found;
      group_q       <= group_index;
    end
  end

  // Flag every bit with a set bit below it, in log2 levels
  function automatic logic [SCAN_GROUP-1:0] any_below(input logic [SCAN_GROUP-1:0] request);
    logic [SCAN_GROUP-1:0] below;
    below = request << 1;
    for (int span = 1; span < SCAN_GROUP; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Pick a vector of the held group
  // Each group keeps its own pointer, because a shared one can skip a vector for ever when
  // picks alternate between groups.
  assign bits = group_valid_q ? group_bits[group_q] : '0;

  always_comb begin
    logic [SCAN_GROUP-1:0] masked;
    masked = bits & bit_pointer[group_q];
    bit_grant = (|masked) ? (masked & ~any_below(masked)) : (bits & ~any_below(bits));
    bit_index = '0;
    for (int b = 0; b < SCAN_GROUP; b++) begin
      if (bit_grant[b]) begin
        bit_index = bit_index | BIT_INDEX_W'(b);
      end
    end
  end

  assign bit_found = |bits;

  // Keep pointer bits of padding at zero so that their flops can be removed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        bit_pointer[g] <= group_used[g];
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (take && group_q == GROUP_INDEX_W'(g)) begin
          bit_pointer[g] <= any_below(bit_grant) & group_used[g];
        end
      end
    end
  end

  assign pick_valid  = bit_found;
  assign pick_vector = group_base[group_q] + VEC_W'(bit_index);
  assign pick_fn     = group_fn[group_q];

endmodule
