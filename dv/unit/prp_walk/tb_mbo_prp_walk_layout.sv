// PRP walker testbench at layout size

module tb_mbo_prp_walk_layout;

  // Run the walker bench at the reduced size of the unit's layout
  tb_mbo_prp_walk #(
      .NUM_IO_TAGS   (192),
      .NUM_LIST_SLOTS(16)
  ) u_bench ();

endmodule
