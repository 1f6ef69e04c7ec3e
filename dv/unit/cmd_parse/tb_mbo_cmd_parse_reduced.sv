// Command parser testbench with fewer I/O tags

`timescale 1ps / 1ps

module tb_mbo_cmd_parse_reduced;
  import mbo_pkg::*;

  localparam int REDUCED_IO_TAGS = 256;

  tb_mbo_cmd_parse #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .IO_TAG_COUNT(REDUCED_IO_TAGS)
  ) u_bench ();

endmodule
