// Flop primitives of the cell models for Verilator

// Clocked flop
module mbo_gl_dff (
    output logic q,
    input  logic v,
    input  logic clk,
    input  logic d,
    input  logic xcr
);

  always_ff @(posedge clk) begin
    q <= d;
  end

endmodule

// Clocked flop with asynchronous set and reset, r over s as in the primitive
module mbo_gl_dff_sr (
    output logic q,
    input  logic v,
    input  logic clk,
    input  logic d,
    input  logic s,
    input  logic r,
    input  logic xcr
);

  always_ff @(posedge clk or posedge s or posedge r) begin
    if (r) begin
      q <= 1'b0;
    end else if (s) begin
      q <= 1'b1;
    end else begin
      q <= d;
    end
  end

endmodule
