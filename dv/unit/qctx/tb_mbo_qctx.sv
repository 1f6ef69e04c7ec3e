// Queue context store testbench

module tb_mbo_qctx;
  import mbo_pkg::*;

  localparam string BENCH = "tb_mbo_qctx";
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic              clk;
  logic              rst_n;
  logic        [1:0] done;
  int unsigned       seed;

  tb_mbo_qctx_case #(
      .NUM_FUNCS   (PF_FUNCS),
      .IOQ_PER_FUNC(PF_IOQ_PER_FUNC),
      .NAME        ("pf"),
      .OPS         (40000),
      .QUEUE_0     (1),
      .QUEUE_1     (2),
      .QUEUE_2     (77),
      .QUEUE_3     (128),
      .SPARE_QUEUE (3)
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[0])
  );

  tb_mbo_qctx_case #(
      .NUM_FUNCS   (SRIOV_FUNCS),
      .IOQ_PER_FUNC(SRIOV_IOQ_PER_FUNC),
      .NAME        ("sriov"),
      .OPS         (40000),
      .QUEUE_0     (10),
      .QUEUE_1     (9),
      .QUEUE_2     (150),
      .QUEUE_3     (287),
      .SPARE_QUEUE (20)
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed + 1),
      .done (done[1])
  );

  `include "dv/unit/common/tb_mbo_case_pair_run.svh"

endmodule
