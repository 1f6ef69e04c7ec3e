// PRP walker list testbench at layout size

module tb_mbo_prp_walk_list_layout;

  // Run the list bench at the reduced size of the unit's layout
  tb_mbo_prp_walk_list #(
      .NUM_IO_TAGS   (192),
      .NUM_LIST_SLOTS(16)
  ) u_bench ();

endmodule
