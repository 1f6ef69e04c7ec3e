// Write mover and completion engine wires

  logic          cpl_wr_drain_valid;
  logic          wr_cpl_drain_ready;
  mbo_tag_t      cpl_wr_drain;
  logic          wr_cpl_drain_done_valid;
  mbo_tag_t      wr_cpl_drain_done;
  logic          wr_cpl_derr_valid;
  logic          cpl_wr_derr_ready;
  mbo_data_err_t wr_cpl_derr;
