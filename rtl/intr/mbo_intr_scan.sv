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
  logic [  BIT_INDEX_W-1:0] group_bit_index    [GROUPS];
  logic [  BIT_INDEX_W-1:0] bit_index;
  logic                     bit_found;

  // Cut the vectors into groups of one function each
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FN = g / GROUPS_PER_FN;
    localparam int FIRST = (g % GROUPS_PER_FN) * SCAN_GROUP;

    for (genvar b = 0; b < SCAN_GROUP; b++) begin : g_bit
      if (FIRST + b < QUEUES_PER_FUNC) begin : g_used
        assign group_bits[g][b] = eligible[FN*QUEUES_PER_FUNC+FIRST+b];
      end else begin : g_pad
        assign group_bits[g][b] = 1'b0;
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

  // Pick round robin inside the held group
  // Each group keeps its own pointer, because a shared one can skip a vector for ever when
  // picks alternate between groups. Pointer bits of the padding are held at zero, so their
  // flops can be removed.
  for (genvar g = 0; g < GROUPS; g++) begin : g_bit_arb
    localparam int FIRST = (g % GROUPS_PER_FN) * SCAN_GROUP;
    localparam int USED = (QUEUES_PER_FUNC - FIRST < SCAN_GROUP) ? QUEUES_PER_FUNC - FIRST :
        SCAN_GROUP;

    logic [SCAN_GROUP-1:0] unused_bit_grant;
    logic                  unused_bit_found;

    mbo_rr_arb #(
        .N         (SCAN_GROUP),
        .LIVE_WIDTH(USED)
    ) u_bit_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (group_bits[g]),
        .advance    (take && group_q == GROUP_INDEX_W'(g)),
        .grant      (unused_bit_grant),
        .grant_index(group_bit_index[g]),
        .grant_valid(unused_bit_found)
    );
  end

  assign bit_found   = group_valid_q && group_any[group_q];
  assign bit_index   = group_valid_q ? group_bit_index[group_q] : '0;

  assign pick_valid  = bit_found;
  assign pick_vector = group_base[group_q] + VEC_W'(bit_index);
  assign pick_fn     = group_fn[group_q];

endmodule
