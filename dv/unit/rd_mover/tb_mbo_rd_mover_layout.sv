// Host read mover testbench at the layout size

module tb_mbo_rd_mover_layout;

  tb_mbo_rd_mover #(
      .NUM_TAGS (128),
      .NUM_SLOTS(16)
  ) u_bench ();

endmodule
