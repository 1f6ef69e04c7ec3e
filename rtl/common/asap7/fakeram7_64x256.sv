// ASAP7 fakeram7_64x256 simulation model

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input logic [255:0] wd_in,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic ce_in,
    input logic clk
);

  logic [255:0] memory[64];

  // Write on enabled edge
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Register read data
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
