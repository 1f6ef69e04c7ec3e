// ASAP7 fakeregfile_32x46 simulation model

module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input logic [45:0] wdata_in,
    input logic [4:0] raddr_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wmask_in,
    input logic wen_in,
    input logic ren_in,
    input logic wclk,
    input logic rclk
);

  logic [45:0] memory[32];

  // Write selected bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register read data
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
