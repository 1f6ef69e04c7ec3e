// Command parser checker

module mbo_cmd_parse_sva
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS    = PF_FUNCS,
    parameter  int IO_TAG_COUNT = IO_TAGS,
    localparam int TAGS         = num_tags_of(NUM_FUNCS),
    localparam int STATE_TAGS   = IO_TAG_COUNT + admin_tags_of(NUM_FUNCS)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             fetch_parse_sqe_valid,
    input logic                                             parse_fetch_sqe_ready,
    input logic                                             parse_arb_entry_done_valid,
    input logic               [     TAG_W-1:0]              parse_all_io_free,
    input logic               [ MAX_FUNCS-1:0][        6:0] parse_all_admin_free,
    input logic                                             cmd_valid,
    input logic                                             cmd_ready,
    input mbo_cmd_t                                         cmd,
    input logic                                             mbx_valid,
    input logic                                             mbx_ready,
    input mbo_mbx_t                                         mbx,
    input logic                                             parse_walk_reg_valid,
    input logic                                             walk_parse_reg_ready,
    input mbo_prp_reg_t                                     parse_walk_reg,
    input logic                                             parse_rd_release_valid,
    input logic                                             rd_parse_release_ready,
    input mbo_h2d_release_t                                 parse_rd_release,
    input logic                                             cpl_parse_claim_valid,
    input logic               [     TAG_W-1:0]              cpl_parse_claim_tag,
    input logic                                             parse_cpl_claim_rsp_valid,
    input mbo_cpl_claim_rsp_t                               parse_cpl_claim_rsp,
    input logic                                             cpl_parse_free_valid,
    input logic                                             parse_cpl_free_ready,
    input logic               [     TAG_W-1:0]              cpl_parse_free_tag,
    input logic                                             parse_err_valid,
    input logic                                             err_parse_ready,
    input mbo_err_rec_t                                     parse_err_record,
    input logic                                             alloc_s5,
    input logic               [     TAG_W-1:0]              alloc_tag_s5,
    input logic                                             alloc_ready_s5,
    input logic                                             alloc_pick_match_s5,
    input logic                                             disp_push,
    input logic                                             disp_in_ready,
    input mbo_fn_state_t      [ MAX_FUNCS-1:0]              ctrl_all_fn_state,
    input logic               [      FN_W-1:0]              alloc_fn_s5,
    input logic               [   EPOCH_W-1:0]              alloc_epoch_s5,
    input logic               [STATE_TAGS-1:0]              tag_stale,
    input logic                                             front_free_valid,
    input logic               [     TAG_W-1:0]              front_free_tag,
    input logic               [           1:0]              main_release,
    input logic               [           1:0][   FN_W-1:0] main_release_fn,
    input logic               [           1:0][EPOCH_W-1:0] main_release_epoch,
    input logic                                             held_release,
    input logic               [      FN_W-1:0]              held_release_fn,
    input logic               [   EPOCH_W-1:0]              held_release_epoch
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_FRONT = 2'd1;
  localparam logic [1:0] STATE_BACK = 2'd2;
  localparam logic [1:0] STATE_CPL = 2'd3;
  localparam int ADMIN_PER_FUNC = admin_tags_of(NUM_FUNCS) / NUM_FUNCS;
  localparam int PENDING_W = 4;
  localparam int PIPELINE_ENTRIES = 5;
  localparam int CLAIM_LATENCY = 3;

  logic [PENDING_W-1:0]              entries_pending;
  logic [     TAGS-1:0]              registered;
  logic [     TAGS-1:0][        1:0] tag_state;
  logic                              claim_expect;
  logic                              cpl_free;
  logic [MAX_FUNCS-1:0][EPOCH_W-1:0] epoch_d1;

  // Tags of the build at this I/O tag count
  function automatic logic tag_known(input logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(IO_TAG_COUNT))
        || ((tag >= TAG_W'(ADMIN_TAG_BASE)) && (tag < TAG_W'(TAGS)));
  endfunction

  // Place of a tag in the parser's state, admin tags right after the I/O tags
  function automatic int unsigned state_index(input logic [TAG_W-1:0] tag);
    return (tag >= TAG_W'(ADMIN_TAG_BASE)) ? IO_TAG_COUNT + int'(tag) - ADMIN_TAG_BASE : int'(tag);
  endfunction

  // Handshakes
  mbo_vr_sva #(
      .WIDTH($bits(mbo_cmd_t))
  ) u_cmd_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data (cmd)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_mbx_t))
  ) u_mbx_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mbx_valid),
      .ready(mbx_ready),
      .data (mbx)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_prp_reg_t))
  ) u_reg_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(parse_walk_reg_valid),
      .ready(walk_parse_reg_ready),
      .data (parse_walk_reg)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_h2d_release_t))
  ) u_rd_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(parse_rd_release_valid),
      .ready(rd_parse_release_ready),
      .data (parse_rd_release)
  );

  mbo_vr_sva #(
      .WIDTH(ERR_REC_W)
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(parse_err_valid),
      .ready(err_parse_ready),
      .data (parse_err_record)
  );

  // Model the tag states from the port events
  // A claim owns the tag if it finds it in BACK, and the later moves of the same cycle win.
  assign claim_expect = cpl_parse_claim_valid && (cpl_parse_claim_tag < TAG_W'(TAGS))
      && (tag_state[cpl_parse_claim_tag] == STATE_BACK);
  assign cpl_free = cpl_parse_free_valid && parse_cpl_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_state <= '0;
    end else begin
      if (alloc_s5) begin
        tag_state[alloc_tag_s5] <= STATE_FRONT;
      end
      if (cmd_valid && cmd_ready) begin
        tag_state[cmd.tag] <= STATE_BACK;
      end
      if (mbx_valid && mbx_ready) begin
        tag_state[mbx.tag] <= STATE_BACK;
      end
      if (parse_err_valid && err_parse_ready && parse_err_record.tag_valid) begin
        tag_state[parse_err_record.tag] <= STATE_BACK;
      end
      if (claim_expect) begin
        tag_state[cpl_parse_claim_tag] <= STATE_CPL;
      end
      if (cpl_free) begin
        tag_state[cpl_parse_free_tag] <= STATE_FREE;
      end
      if (front_free_valid) begin
        tag_state[front_free_tag] <= STATE_FREE;
      end
    end
  end

  // Count entries between intake and their done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_pending <= '0;
    end else begin
      entries_pending <= entries_pending
          + PENDING_W'(fetch_parse_sqe_valid && parse_fetch_sqe_ready)
          - PENDING_W'(parse_arb_entry_done_valid);
    end
  end

  a_entry_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entries_pending <= PENDING_W'(PIPELINE_ENTRIES + 1))
        && !(parse_arb_entry_done_valid && (entries_pending == '0)))
  else $error("entry done pulses do not match the entries taken (%0d pending)", entries_pending);

  // Track registration ahead of release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      registered <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        registered[cmd.tag] <= 1'b0;
      end
      if (mbx_valid && mbx_ready) begin
        registered[mbx.tag] <= 1'b0;
      end
      if (parse_walk_reg_valid && walk_parse_reg_ready) begin
        registered[parse_walk_reg.tag] <= 1'b1;
      end
    end
  end

  a_cmd_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && (cmd.length != '0) |-> registered[cmd.tag])
  else $error("command tag %0d released before its PRP registration", cmd.tag);

  a_mbx_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbx_valid && (mbx.length != '0) && (mbx.check == ERR_NONE) |-> registered[mbx.tag])
  else $error("admin tag %0d released before its PRP registration", mbx.tag);

  // A completion can claim the tag while its release still waits here, because the command was
  // handed over with it. The read mover then holds the tag's close until it has the release.
  a_rd_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_rd_release_valid |-> (parse_rd_release.length != '0)
        && (registered[parse_rd_release.tag] || (tag_state[parse_rd_release.tag] == STATE_BACK)
        || (tag_state[parse_rd_release.tag] == STATE_CPL)))
  else $error("read release for tag %0d without data or registration, tag state %0d",
              parse_rd_release.tag, tag_state[parse_rd_release.tag]);

  // Tag ownership
  a_cmd_tag_io :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> (cmd.tag < TAG_W'(IO_TAG_COUNT)) && (tag_state[cmd.tag] == STATE_FRONT))
  else $error("command stream tag %0d not an I/O tag owned by the parser", cmd.tag);

  a_mbx_tag_admin :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbx_valid |-> (mbx.tag >= TAG_W'(ADMIN_TAG_BASE)) && (mbx.tag < TAG_W'(TAGS))
        && (tag_state[mbx.tag] == STATE_FRONT))
  else $error("mailbox tag %0d not an admin tag owned by the parser", mbx.tag);

  a_err_tag_front :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_err_valid && parse_err_record.tag_valid |-> tag_state[parse_err_record.tag] == STATE_FRONT)
  else $error("error record tag %0d not owned by the parser", parse_err_record.tag);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s5 |-> tag_known(
      alloc_tag_s5
  ) && (tag_state[alloc_tag_s5] == STATE_FREE))
  else $error("allocated tag %0d is not free", alloc_tag_s5);

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s5 |-> alloc_ready_s5)
  else $error("tag allocated from an empty pool");

  a_alloc_pick :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s5 |-> alloc_pick_match_s5)
  else $error("admin tag picked in S4 is not the head of its pool");

  // Every tag is freed once, by its owner
  a_free_from_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_free |-> tag_state[cpl_parse_free_tag] == STATE_CPL)
  else $error("freed tag %0d is not held by the completion engine", cpl_parse_free_tag);

  a_front_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) front_free_valid |-> tag_known(
      front_free_tag
  ) && (tag_state[front_free_tag] == STATE_FRONT))
  else $error("front end freed tag %0d that it does not own", front_free_tag);

  a_one_free_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_free && front_free_valid))
  else $error("completion and front-end frees in one cycle");

  // Stale marks and epochs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_d1 <= '0;
    end else begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        epoch_d1[f] <= ctrl_all_fn_state[f].epoch;
      end
    end
  end

  a_alloc_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s5 |-> !tag_stale[state_index(
      alloc_tag_s5
  )])
  else $error("tag %0d handed out while it carries a stale mark", alloc_tag_s5);

  a_stale_only_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_cpl_claim_rsp_valid && parse_cpl_claim_rsp.stale |-> parse_cpl_claim_rsp.owned)
  else $error("stale answer for a claim that was refused");

  a_alloc_epoch_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_s5 |-> alloc_epoch_s5 == epoch_d1[alloc_fn_s5])
  else $error("tag %0d allocated for an entry of an older epoch", alloc_tag_s5);

  for (genvar q = 0; q < 2; q++) begin : g_release_epoch
    a_release_epoch_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      main_release[q] |-> main_release_epoch[q] == ctrl_all_fn_state[main_release_fn[q]].epoch)
    else $error("command of function %0d released after its disable began", main_release_fn[q]);
  end

  a_held_release_epoch_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_release |-> held_release_epoch == ctrl_all_fn_state[held_release_fn].epoch)
  else $error("held list command of function %0d released after its disable began",
              held_release_fn);

  a_claim_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_parse_claim_valid |-> ##CLAIM_LATENCY parse_cpl_claim_rsp_valid)
  else $error("claim not answered %0d cycles later", CLAIM_LATENCY);

  a_claim_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n) parse_cpl_claim_rsp_valid |-> $past(
      cpl_parse_claim_valid, CLAIM_LATENCY
  ))
  else $error("claim response without a claim");

  a_claim_owned :
  assert property (@(posedge clk) disable iff (!rst_n) parse_cpl_claim_rsp_valid |->
      parse_cpl_claim_rsp.owned == $past(
      claim_expect, CLAIM_LATENCY
  ))
  else $error("claim answer owned %0b does not match the tag state", parse_cpl_claim_rsp.owned);

  a_claim_refused_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_cpl_claim_rsp_valid && !parse_cpl_claim_rsp.owned |-> parse_cpl_claim_rsp.entry == '0)
  else $error("refused claim carries a command table entry");

  // Pool counts
  a_io_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) parse_all_io_free <= TAG_W'(IO_TAG_COUNT))
  else $error("I/O free count %0d above the pool size", parse_all_io_free);

  for (genvar f = 0; f < MAX_FUNCS; f++) begin : g_admin_bound
    a_admin_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      parse_all_admin_free[f] <= 7'((f < NUM_FUNCS) ? ADMIN_PER_FUNC : 0))
    else $error("admin free count of function %0d out of range", f);
  end

  a_disp_room :
  assert property (@(posedge clk) disable iff (!rst_n) disp_push |-> disp_in_ready)
  else $error("dispatch queue overflow");

  /* verilator lint_on SYNCASYNCNET */

endmodule
