// ASAP7 fakeram_32x46 simulation model

module fakeram_32x46 (
    output logic [45:0] rd_out,
    input logic [45:0] wd_in,
    input logic [4:0] addr_in,
    input logic we_in,
    input logic ce_in,
    input logic clk
);

  logic [45:0] memory[32];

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
