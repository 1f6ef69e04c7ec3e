// Host write mover record hold and held part cases

module tb_mbo_wr_mover_hold;

  tb_mbo_wr_mover #(
      .HOLD_CASES(1'b1)
  ) u_bench ();

endmodule
