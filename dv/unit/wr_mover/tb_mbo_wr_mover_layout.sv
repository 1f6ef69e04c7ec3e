// Host write mover testbench at the layout size

module tb_mbo_wr_mover_layout;

  tb_mbo_wr_mover #(
      .CONTEXTS(16)
  ) u_bench ();

endmodule
