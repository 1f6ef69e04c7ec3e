// Command parser testbench for the PF build

`timescale 1ps / 1ps

module tb_mbo_cmd_parse_pf;
  import mbo_pkg::*;

  tb_mbo_cmd_parse #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC)
  ) u_bench ();

endmodule
