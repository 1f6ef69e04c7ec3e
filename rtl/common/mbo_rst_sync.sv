// Reset synchronizer

module mbo_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] sync_chain;

  // Assert at once, release through the chain
  // Keep the chain behind this wrapper so a library synchronizer cell can replace it.
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_chain <= '0;
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_chain[STAGES-1];

endmodule
