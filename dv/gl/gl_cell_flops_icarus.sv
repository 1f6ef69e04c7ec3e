// Flop primitives of the cell models for Icarus Verilog

`timescale 1ns / 10ps

// Clocked flop
// The primitive keeps its own table, so unknown clocks and data act as in the library. Only its
// output reaches the cell late, in the nonblocking region, so that no flop or RTL block clocked at
// the same edge can see the new value.
module mbo_gl_primitive_dff (
    output reg q,
    input v,
    input clk,
    input d,
    input xcr
);

  wire q_primitive;

  altos_dff u_dff (q_primitive, v, clk, d, xcr);

  // Copy the output at time 0 and then on every change
  // A primitive can settle at time 0 before an always block waits on it, and a flop held in set or
  // reset from the start would then stay unknown.
  initial begin
    forever begin
      q <= q_primitive;
      @(q_primitive);
    end
  end

endmodule

// Clocked flop with asynchronous set and reset
module mbo_gl_primitive_dff_sr (
    output reg q,
    input v,
    input clk,
    input d,
    input s,
    input r,
    input xcr
);

  wire q_primitive;

  altos_dff_sr_0 u_dff (q_primitive, v, clk, d, s, r, xcr);

  // Copy the output at time 0 and then on every change
  initial begin
    forever begin
      q <= q_primitive;
      @(q_primitive);
    end
  end

endmodule
