// PRP walker under test

  logic                             clk;
  logic                             rst_n;

  logic                             parse_walk_reg_valid;
  logic                             walk_parse_reg_ready;
  mbo_prp_reg_t                     parse_walk_reg;
  logic                             walk_parse_release_valid;
  logic           [LIST_SLOT_W-1:0] walk_parse_release_slot;
  logic                             walk_parse_release_error;
  logic           [            7:0] walk_parse_release_code;
  logic                             walk_parse_slot_free_valid;
  logic           [LIST_SLOT_W-1:0] walk_parse_slot_free_slot;
  logic                             parse_walk_cmd_hand_valid;
  logic           [      TAG_W-1:0] parse_walk_cmd_hand_tag;
  logic                             parse_walk_mbx_hand_valid;
  logic           [      TAG_W-1:0] parse_walk_mbx_hand_tag;
  logic                             rd_walk_req_valid;
  logic                             walk_rd_req_ready;
  mbo_chunk_req_t                   rd_walk_req;
  logic                             walk_rd_rsp_valid;
  mbo_chunk_rsp_t                   walk_rd_rsp;
  logic                             wr_walk_req_valid;
  logic                             walk_wr_req_ready;
  mbo_chunk_req_t                   wr_walk_req;
  logic                             walk_wr_rsp_valid;
  mbo_chunk_rsp_t                   walk_wr_rsp;
  logic                             cpl_walk_close_valid;
  logic                             walk_cpl_close_ready;
  mbo_tag_t                         cpl_walk_close;
  logic                             cpl_walk_stop_valid;
  mbo_tag_t                         cpl_walk_stop;
  logic                             walk_cpl_derr_valid;
  logic                             cpl_walk_derr_ready;
  mbo_data_err_t                    walk_cpl_derr;
  mbo_fn_state_t  [  MAX_FUNCS-1:0] ctrl_all_fn_state;
  logic           [  MAX_FUNCS-1:0] walk_ctrl_fn_idle;
  logic                             walk_hport_ar_valid;
  logic                             hport_walk_ar_ready;
  mbo_ax_t                          walk_hport_ar;
  logic                             hport_walk_r_valid;
  mbo_r_t                           hport_walk_r;
  logic                             walk_err_valid;
  logic                             err_walk_ready;
  mbo_err_rec_t                     walk_err_record;
  logic                             err_walk_taken_valid;
  mbo_tag_t                         err_walk_taken;

  int                               errors;
  int                               checked;

  mbo_prp_walk #(
      .NUM_FUNCS     (FUNCS),
      .IOQ_PER_FUNC  (IOQ_PER_FUNC),
      .NUM_IO_TAGS   (NUM_IO_TAGS),
      .NUM_LIST_SLOTS(NUM_LIST_SLOTS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .parse_walk_reg_valid      (parse_walk_reg_valid),
      .walk_parse_reg_ready      (walk_parse_reg_ready),
      .parse_walk_reg            (parse_walk_reg),
      .walk_parse_release_valid  (walk_parse_release_valid),
      .walk_parse_release_slot   (walk_parse_release_slot),
      .walk_parse_release_error  (walk_parse_release_error),
      .walk_parse_release_code   (walk_parse_release_code),
      .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
      .walk_parse_slot_free_slot (walk_parse_slot_free_slot),
      .parse_walk_cmd_hand_valid (parse_walk_cmd_hand_valid),
      .parse_walk_cmd_hand_tag   (parse_walk_cmd_hand_tag),
      .parse_walk_mbx_hand_valid (parse_walk_mbx_hand_valid),
      .parse_walk_mbx_hand_tag   (parse_walk_mbx_hand_tag),
      .rd_walk_req_valid         (rd_walk_req_valid),
      .walk_rd_req_ready         (walk_rd_req_ready),
      .rd_walk_req               (rd_walk_req),
      .walk_rd_rsp_valid         (walk_rd_rsp_valid),
      .walk_rd_rsp               (walk_rd_rsp),
      .wr_walk_req_valid         (wr_walk_req_valid),
      .walk_wr_req_ready         (walk_wr_req_ready),
      .wr_walk_req               (wr_walk_req),
      .walk_wr_rsp_valid         (walk_wr_rsp_valid),
      .walk_wr_rsp               (walk_wr_rsp),
      .cpl_walk_close_valid      (cpl_walk_close_valid),
      .walk_cpl_close_ready      (walk_cpl_close_ready),
      .cpl_walk_close            (cpl_walk_close),
      .cpl_walk_stop_valid       (cpl_walk_stop_valid),
      .cpl_walk_stop             (cpl_walk_stop),
      .walk_cpl_derr_valid       (walk_cpl_derr_valid),
      .cpl_walk_derr_ready       (cpl_walk_derr_ready),
      .walk_cpl_derr             (walk_cpl_derr),
      .ctrl_all_fn_state         (ctrl_all_fn_state),
      .walk_ctrl_fn_idle         (walk_ctrl_fn_idle),
      .walk_hport_ar_valid       (walk_hport_ar_valid),
      .hport_walk_ar_ready       (hport_walk_ar_ready),
      .walk_hport_ar             (walk_hport_ar),
      .hport_walk_r_valid        (hport_walk_r_valid),
      .hport_walk_r              (hport_walk_r),
      .walk_err_valid            (walk_err_valid),
      .err_walk_ready            (err_walk_ready),
      .walk_err_record           (walk_err_record),
      .err_walk_taken_valid      (err_walk_taken_valid),
      .err_walk_taken            (err_walk_taken)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL %s: watchdog expired after %0d cycles", BENCH, WATCHDOG_CYCLES);
  end

  function automatic int unsigned pick(input int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic int unsigned min2(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Flag an answer that no request waits for
  function automatic bit unrequested(input string client, input mbo_chunk_rsp_t got,
                                     input int waiting);
    if (waiting != 0) return 1'b0;
    $display("ERROR %s response with no request outstanding: tag %0d", client, got.tag);
    errors++;
    return 1'b1;
  endfunction

  // Compare a chunk answer with the model
  // The address, last flag and function count only for a chunk the model serves.
  function automatic bit chunk_differs(input mbo_chunk_rsp_t got, input mbo_chunk_rsp_t want);
    if (got.tag != want.tag || got.status != want.status || got.length != want.length) begin
      return 1'b1;
    end
    return want.status == CHUNK_OK &&
        (got.addr != want.addr || got.last != want.last || got.fn != want.fn);
  endfunction

  // Seed the random draws from +SEED
  task automatic seed_bench();
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %0d I/O tags, %0d list slots", BENCH, seed, NUM_IO_TAGS,
             NUM_LIST_SLOTS);
  endtask

  // Reset the walker with every input idle
  task automatic reset_walker();
    rst_n                     = 1'b0;
    parse_walk_reg_valid      = 1'b0;
    parse_walk_reg            = '0;
    parse_walk_cmd_hand_valid = 1'b0;
    parse_walk_cmd_hand_tag   = '0;
    parse_walk_mbx_hand_valid = 1'b0;
    parse_walk_mbx_hand_tag   = '0;
    rd_walk_req_valid         = 1'b0;
    rd_walk_req               = '0;
    wr_walk_req_valid         = 1'b0;
    wr_walk_req               = '0;
    cpl_walk_close_valid      = 1'b0;
    cpl_walk_close            = '0;
    cpl_walk_stop_valid       = 1'b0;
    cpl_walk_stop             = '0;
    cpl_walk_derr_ready       = 1'b1;
    ctrl_all_fn_state         = '0;
    hport_walk_ar_ready       = 1'b1;
    hport_walk_r_valid        = 1'b0;
    hport_walk_r              = '0;
    err_walk_ready            = 1'b1;
    err_walk_taken_valid      = 1'b0;
    err_walk_taken            = '0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Require an answer to every request
  task automatic check_answered(input int rd_left, input int wr_left);
    if (rd_left != 0 || wr_left != 0) begin
      $display("ERROR %0d rd and %0d wr responses missing", rd_left, wr_left);
      errors++;
    end
  endtask

  // Print the verdict and end the run
  task automatic finish_bench(input bit coverage_missed);
    if (coverage_missed) begin
      $display("ERROR coverage target missed");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", BENCH, errors);
    end
    $display("PASS %s", BENCH);
    $finish;
  endtask
