// Group pick of the submission arbiter

module mbo_sq_arb_pick #(
    parameter  int N           = 64,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid,
    output logic                   grant_above,
    output logic [INDEX_WIDTH-1:0] first_index
);

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] first_grant;
  logic [N-1:0] grant;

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
  // The lowest request is given apart, because the ring starts a group it hands over to from
  // its lowest SQ.
  assign masked_req   = req & priority_mask;
  assign masked_grant = masked_req & ~any_below(masked_req);
  assign first_grant  = req & ~any_below(req);
  assign grant_above  = |masked_req;
  assign grant        = grant_above ? masked_grant : first_grant;
  assign grant_valid  = |req;
  assign grant_index  = encode(grant);
  assign first_index  = encode(first_grant);

  // Point just past the granted index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= any_below(grant);
    end
  end

endmodule
