// Round-robin arbiter

module mbo_rr_arb #(
    parameter  int N           = 4,
    // Low positions that can ever request
    parameter  int LIVE_WIDTH  = N,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid
);

  // Leave the ring outputs open
  /* verilator lint_off PINCONNECTEMPTY */
  mbo_rr_arb_core #(
      .N         (N),
      .LIVE_WIDTH(LIVE_WIDTH)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid),
      .grant_above(),
      .first_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule

// Round-robin arbiter with the outputs of a ring of arbiters
// A ring stays on one arbiter while it has a request at or past its pointer, and otherwise
// starts the next one at its lowest request, so grant_above and first_index are given as well.
/* verilator lint_off DECLFILENAME */
module mbo_rr_arb_core #(
    parameter  int N           = 4,
    parameter  int LIVE_WIDTH  = N,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid,
    output logic                   grant_above,
    output logic [INDEX_WIDTH-1:0] first_index
);
  /* verilator lint_on DECLFILENAME */

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] unmasked_grant;
  logic [N-1:0] next_mask;

  // Mark the positions that can request
  function automatic logic [N-1:0] live_mask();
    logic [N-1:0] mask;
    mask = '0;
    for (int i = 0; i < LIVE_WIDTH && i < N; i++) begin
      mask[i] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [N-1:0] LIVE = live_mask();

  // OR all lower bits in log2(N) levels
  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [N-1:0] below;
    below = '0;
    for (int i = 1; i < N; i++) begin
      below[i] = bits[i-1];
    end
    for (int span = 1; span < N; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Encode a one-hot vector
  function automatic logic [INDEX_WIDTH-1:0] encode(input logic [N-1:0] onehot);
    logic [INDEX_WIDTH-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) begin
        index = index | INDEX_WIDTH'(i);
      end
    end
    return index;
  endfunction

  // Prefer requests at or above the pointer, then wrap
  assign masked_req     = req & priority_mask;
  assign masked_grant   = masked_req & ~any_below(masked_req);
  assign unmasked_grant = req & ~any_below(req);
  assign grant_above    = |masked_req;
  assign grant          = grant_above ? masked_grant : unmasked_grant;
  assign grant_valid    = |req;
  assign grant_index    = encode(grant);
  assign first_index    = encode(unmasked_grant);

  // Point just past the granted index
  // Mask bits of positions that never request are held at zero, so their flops can be removed.
  assign next_mask = any_below(grant) & LIVE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= LIVE;
    end else if (advance && grant_valid) begin
      priority_mask <= next_mask;
    end
  end

endmodule
