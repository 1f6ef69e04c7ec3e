// Host port testbench

module tb_mbo_host_port;

  logic       clk;
  logic       rst_n;
  logic [1:0] done;

  tb_mbo_case_pair #(
      .BENCH          ("tb_mbo_host_port"),
      .WATCHDOG_CYCLES(2_000_000)
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done)
  );

  tb_mbo_host_port_case #(
      .NUM_FUNCS(mbo_pkg::PF_FUNCS),
      .NAME     ("pf")
  ) u_pf (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_mbo_host_port_case #(
      .NUM_FUNCS(mbo_pkg::SRIOV_FUNCS),
      .NAME     ("sriov")
  ) u_sriov (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

endmodule
