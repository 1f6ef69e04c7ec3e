// Skid register slice

module mbo_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid;
  logic [WIDTH-1:0] main_data;
  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             main_load;
  logic             skid_load;

  assign in_ready  = !skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

  // Refill the output stage whenever it is empty or drained
  assign main_load = !main_valid || out_ready;
  assign skid_load = in_valid && in_ready && !main_load;

  // Update valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid <= skid_valid || in_valid;
      end
      if (main_load || skid_load) begin
        skid_valid <= skid_load;
      end
    end
  end

  // Load data registers
  always_ff @(posedge clk) begin
    if (main_load && (skid_valid || in_valid)) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (skid_load) begin
      skid_data <= in_data;
    end
  end

endmodule
