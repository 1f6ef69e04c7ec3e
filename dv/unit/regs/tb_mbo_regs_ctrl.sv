// Register and controller testbench, PF build

`timescale 1ps / 1ps

module tb_mbo_regs_ctrl;
  import mbo_pkg::*;

  tb_mbo_regs_ctrl_case #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .NAME        ("tb_mbo_regs_ctrl")
  ) u_case ();

endmodule
