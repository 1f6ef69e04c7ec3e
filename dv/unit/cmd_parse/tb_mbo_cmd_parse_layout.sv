// Command parser testbench at the layout size

`timescale 1ps / 1ps

module tb_mbo_cmd_parse_layout;
  import mbo_pkg::*;

  // Keep equal to the I/O tag count of the parser's layout parameters
  localparam int LAYOUT_IO_TAGS = 256;

  tb_mbo_cmd_parse #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .IO_TAG_COUNT(LAYOUT_IO_TAGS)
  ) u_bench ();

endmodule
