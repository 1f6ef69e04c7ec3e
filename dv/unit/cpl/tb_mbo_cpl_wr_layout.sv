// Write mover and completion engine bench at the layout size of the engine

module tb_mbo_cpl_wr_layout;

  tb_mbo_cpl_wr #(
      .IOQ_PER_FUNC(32),
      .NUM_TAGS    (512)
  ) u_bench ();

endmodule
