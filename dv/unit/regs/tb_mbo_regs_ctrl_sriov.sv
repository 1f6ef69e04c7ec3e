// Register and controller testbench, SR-IOV build

`timescale 1ps / 1ps

module tb_mbo_regs_ctrl_sriov;
  import mbo_pkg::*;

  tb_mbo_regs_ctrl_case #(
      .NUM_FUNCS   (SRIOV_FUNCS),
      .IOQ_PER_FUNC(SRIOV_IOQ_PER_FUNC),
      .NAME        ("tb_mbo_regs_ctrl_sriov")
  ) u_case ();

endmodule
