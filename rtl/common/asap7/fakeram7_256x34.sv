// ASAP7 fakeram7_256x34 simulation model

module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input logic [33:0] wd_in,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic ce_in,
    input logic clk
);

  logic [33:0] memory[256];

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
