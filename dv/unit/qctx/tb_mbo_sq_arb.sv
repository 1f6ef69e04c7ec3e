// Submission arbiter testbench

module tb_mbo_sq_arb;
  import mbo_pkg::*;

  localparam string BENCH = "tb_mbo_sq_arb";
  localparam int WATCHDOG_CYCLES = 3_000_000;

  logic              clk;
  logic              rst_n;
  logic        [1:0] done;
  int unsigned       seed;

  tb_mbo_sq_arb_case #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .NAME        ("pf")
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[0])
  );

  tb_mbo_sq_arb_case #(
      .NUM_FUNCS   (SRIOV_FUNCS),
      .IOQ_PER_FUNC(SRIOV_IOQ_PER_FUNC),
      .NAME        ("sriov")
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed + 1),
      .done (done[1])
  );

  `include "dv/unit/common/tb_mbo_case_pair_run.svh"

endmodule
