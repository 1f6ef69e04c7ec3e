// Host write mover review cases

module tb_mbo_wr_mover_review;

  tb_mbo_wr_mover #(
      .REVIEW(1'b1)
  ) u_bench ();

endmodule
