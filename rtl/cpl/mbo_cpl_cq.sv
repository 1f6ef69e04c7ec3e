// Completion engine CQ lists and CQE writes

module mbo_cpl_cq
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int IOQ_PER_FUNC    = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // Completions ready for their CQ
    input  logic              append_valid,
    output logic              append_ready,
    input  logic [ TAG_W-1:0] append_tag,
    // Only queue indices below NUM_QUEUES reach this port.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  GQ_W-1:0] append_cq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [QPTR_W-1:0] append_sq_head,

    // Context RAM read port (one cycle latency, always granted)
    output logic                ctx_read,
    output logic [   TAG_W-1:0] ctx_read_tag,
    input  logic [STATUS_W-1:0] ctx_status,
    input  logic [        31:0] ctx_dw0,
    input  logic [        31:0] ctx_dw1,
    input  logic [    FN_W-1:0] ctx_fn,
    input  logic [   QID_W-1:0] ctx_qid,
    input  logic [        15:0] ctx_cid,
    input  logic [ EPOCH_W-1:0] ctx_epoch,

    // Data error flags of a tag, answered in the same cycle
    output logic [TAG_W-1:0] derr_query_tag,
    input  logic             derr_query_list,
    input  logic             derr_query_transfer,

    // CQ post
    output logic                     cpl_qctx_post_valid,
    input  logic                     qctx_cpl_post_ready,
    output logic          [GQ_W-1:0] cpl_qctx_post_gq,
    input  logic                     qctx_cpl_post_rsp_valid,
    input  mbo_post_rsp_t            qctx_cpl_post_rsp,
    input  logic                     qctx_cpl_cq_head_valid,
    input  logic          [GQ_W-1:0] qctx_cpl_cq_head_gq,
    input  logic                     qctx_cpl_cq_deleted_valid,
    input  logic          [GQ_W-1:0] qctx_cpl_cq_deleted_gq,

    // Host port CQE writes
    output logic    cpl_hport_aw_valid,
    input  logic    hport_cpl_aw_ready,
    output mbo_ax_t cpl_hport_aw,
    output logic    cpl_hport_w_valid,
    input  logic    hport_cpl_w_ready,
    output mbo_w_t  cpl_hport_w,
    input  logic    hport_cpl_b_valid,
    input  mbo_b_t  hport_cpl_b,

    // Finished completions
    output logic                      retire_valid,
    input  logic                      retire_ready,
    output logic                      retire_error,
    output logic                      retire_absent,
    output logic                      retire_stale,
    output logic          [TAG_W-1:0] retire_tag,
    output logic          [QID_W-1:0] retire_qid,
    output mbo_cqe_done_t             retire_cqe,

    // List moves and per-function activity for the idle count
    output logic                 pop_valid,
    output logic [     FN_W-1:0] pop_fn,
    output logic [MAX_FUNCS-1:0] fn_list_active
);

  localparam int CQ_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int POST_DEPTH = 4;
  localparam int WAIT_DEPTH = POST_DEPTH + 1;
  localparam int POST_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int CQE_IDS = ID_CPL_NUM;
  localparam int CQE_ID_W = $clog2(CQE_IDS);
  localparam int HALF_BITS = HDATA_W / 2;
  localparam int HALF_LANES = HSTRB_W / 2;
  localparam int HALF_LANE_BIT = $clog2(HALF_LANES);
  localparam int GROUP_CQS = 32;
  localparam int MEMBER_W = $clog2(GROUP_CQS);
  localparam int GROUPS = (NUM_QUEUES + GROUP_CQS - 1) / GROUP_CQS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Completion waiting for its post reply
  typedef struct packed {
    logic [CQ_W-1:0]     cq;
    logic [TAG_W-1:0]    tag;
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
    logic [FN_W-1:0]     fn;
    logic [EPOCH_W-1:0]  epoch;
    logic [QID_W-1:0]    qid;
    logic [15:0]         cid;
    logic [QPTR_W-1:0]   sq_head;
    logic                drop;
  } post_ent_t;

  // CQE write in flight
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] qid;
    mbo_cqe_done_t    cqe;
  } cqe_ent_t;

  // ------------------------------------------------------------------
  // Per-CQ lists
  // ------------------------------------------------------------------

  logic [     TAG_W-1:0] list_head     [NUM_QUEUES];
  logic [     TAG_W-1:0] list_tail     [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] list_nonempty;
  logic [NUM_QUEUES-1:0] cq_busy;
  logic [NUM_QUEUES-1:0] cq_blocked;
  logic [NUM_QUEUES-1:0] cq_kick;
  logic [NUM_QUEUES-1:0] cq_dropping;
  logic [NUM_QUEUES-1:0] cq_disabling;
  logic [NUM_QUEUES-1:0] cq_emptied;
  logic [NUM_QUEUES-1:0] cq_drop_done;
  logic [NUM_QUEUES-1:0][TAG_W-1:0] drop_last;
  logic [      CQ_W-1:0] append_index;
  logic                  append_fire;
  logic                  append_link;
  logic                  pop_start;
  logic [      CQ_W-1:0] pop_start_cq;
  logic [     TAG_W-1:0] pop_start_tag;
  logic                  pop_finish_q;
  logic [      CQ_W-1:0] pop_cq_q;
  logic [     TAG_W-1:0] pop_tag_q;
  logic [     TAG_W-1:0] next_rdata;
  logic                  list_busy;
  logic                  link_read;
  logic [     TAG_W-1:0] link_read_tag;

  assign append_index = CQ_W'(append_cq);
  assign list_busy    = pop_finish_q;
  assign append_ready = !pop_start && !pop_finish_q;
  assign append_fire  = append_valid && append_ready;
  assign append_link  = list_nonempty[append_index];

  // Link behind the current tail
  // The write port is registered next to its banks, because the tail select fans out to
  // every macro of the array. The link is read for any result, which is a superset of the
  // pops, so the read enable does not wait for the CQE issue decision.
  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (TAG_W),
      .WRITE_STAGE(1'b1)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (link_read),
      .raddr(link_read_tag),
      .rdata(next_rdata),
      .we   (append_fire && append_link),
      .waddr(list_tail[append_index]),
      .wdata(append_tag)
  );

  // Remember the SQ head read for each queued completion
  logic              head_ram_read;
  logic [ TAG_W-1:0] head_ram_read_tag;
  logic [QPTR_W-1:0] sq_head_rdata;

  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (QPTR_W),
      .WRITE_STAGE(1'b1)
  ) u_sq_head_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (head_ram_read),
      .raddr(head_ram_read_tag),
      .rdata(sq_head_rdata),
      .we   (append_fire),
      .waddr(append_tag),
      .wdata(append_sq_head)
  );

  // Append and pop
  // A pop reads the link first and holds off appends for two cycles. The popped tag is
  // the list head that was read at the pick, because a busy CQ keeps its head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty <= '0;
      pop_finish_q  <= 1'b0;
      pop_cq_q      <= '0;
      pop_tag_q     <= '0;
      for (int c = 0; c < NUM_QUEUES; c++) begin
        list_head[c] <= '0;
        list_tail[c] <= '0;
      end
    end else begin
      pop_finish_q <= pop_start;
      if (pop_start) begin
        pop_cq_q  <= pop_start_cq;
        pop_tag_q <= pop_start_tag;
      end
      if (append_fire) begin
        list_tail[append_index]     <= append_tag;
        list_nonempty[append_index] <= 1'b1;
        if (!append_link) begin
          list_head[append_index] <= append_tag;
        end
      end
      if (pop_finish_q) begin
        if (list_tail[pop_cq_q] == pop_tag_q) begin
          list_nonempty[pop_cq_q] <= 1'b0;
        end else begin
          list_head[pop_cq_q] <= next_rdata;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Pick a CQ to post its list head
  // ------------------------------------------------------------------

  logic [  NUM_QUEUES-1:0] eligible;
  logic [   GROUP_CQS-1:0] group_eligible   [GROUPS];
  logic [   GROUP_CQS-1:0] group_member_grant [GROUPS];
  logic [    MEMBER_W-1:0] group_member_index [GROUPS];
  logic [      GROUPS-1:0] group_any;
  logic [      GROUPS-1:0] group_grant;
  logic [     GROUP_W-1:0] group_index;
  logic                    group_found;
  logic                    group_load;
  logic                    group_valid_q;
  logic [     GROUP_W-1:0] group_q;
  logic [      GROUPS-1:0] group_select_q;
  logic [   GROUP_CQS-1:0] member_eligible;
  logic [   GROUP_CQS-1:0] member_grant;
  logic [    MEMBER_W-1:0] member_index;
  logic [  NUM_QUEUES-1:0] pick_select;
  logic                    pick_any;
  logic [        CQ_W-1:0] pick_cq;
  logic                    pick;
  logic                    pick_valid_s1;
  logic [        CQ_W-1:0] pick_cq_s1;
  logic                    read_valid_s2;
  logic [        CQ_W-1:0] read_cq_s2;
  logic [       TAG_W-1:0] read_tag_s2;
  logic                    post_valid_s3;
  logic [        CQ_W-1:0] post_cq_s3;
  logic [       TAG_W-1:0] post_tag_s3;
  logic                    derr_list_s3;
  logic                    derr_transfer_s3;
  logic [    STATUS_W-1:0] post_status_s3;
  logic [POST_COUNT_W-1:0] post_wait_count;
  logic                    post_credit;
  logic                    result_full;
  logic                    result_take;
  logic [        CQ_W-1:0] result_cq;

  // Decode the function of every CQ
  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_cq_state
    assign cq_disabling[c] = ctrl_all_fn_state[c/QUEUES_PER_FUNC].disabling;
    assign cq_emptied[c]   = pop_finish_q && pop_cq_q == CQ_W'(c) && list_tail[c] == pop_tag_q;
    assign cq_drop_done[c] = pop_finish_q && pop_cq_q == CQ_W'(c) && drop_last[c] == pop_tag_q;
  end

  // A blocked CQ is retried after a head commit, except while its function is disabling,
  // and a deleted CQ drains its list without posting.
  assign eligible = list_nonempty & ~cq_busy &
      (~cq_blocked | (cq_kick & ~cq_disabling) | cq_dropping);
  assign post_credit = (post_wait_count + POST_COUNT_W'(pick_valid_s1) +
      POST_COUNT_W'(read_valid_s2) + POST_COUNT_W'(post_valid_s3)) < POST_COUNT_W'(WAIT_DEPTH);
  assign pick = pick_any && post_credit;

  // Cut the CQs into groups of 32
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar m = 0; m < GROUP_CQS; m++) begin : g_member
      if (g * GROUP_CQS + m < NUM_QUEUES) begin : g_used
        assign group_eligible[g][m] = eligible[g*GROUP_CQS+m];
      end else begin : g_pad
        assign group_eligible[g][m] = 1'b0;
      end
    end

    assign group_any[g] = |group_eligible[g];
  end

  // Choose a group, then hold it until it picks or runs dry
  // The group choice is registered to keep the pick to a group mux and one 32-way round robin.
  mbo_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_any),
      .advance    (group_load),
      .grant      (group_grant),
      .grant_index(group_index),
      .grant_valid(group_found)
  );

  assign group_load = !group_valid_q || !pick_any || pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q  <= 1'b0;
      group_q        <= '0;
      group_select_q <= '0;
    end else if (group_load) begin
      group_valid_q  <= group_found;
      group_q        <= group_index;
      group_select_q <= group_found ? group_grant : '0;
    end
  end

  // Pick round robin inside the held group
  // Each group keeps its own pointer, because a shared one can skip a CQ for ever when picks
  // alternate between groups.
  for (genvar g = 0; g < GROUPS; g++) begin : g_member_arb
    /* verilator lint_off PINCONNECTEMPTY */  // the group's own request says it has work
    mbo_rr_arb #(
        .N(GROUP_CQS)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (group_eligible[g]),
        .advance    (pick && group_select_q[g]),
        .grant      (group_member_grant[g]),
        .grant_index(group_member_index[g]),
        .grant_valid()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign member_eligible = group_valid_q ? group_eligible[group_q] : '0;
  assign member_grant    = group_valid_q ? group_member_grant[group_q] : '0;
  assign member_index    = group_member_index[group_q];
  assign pick_any = |member_eligible;
  assign pick_cq = CQ_W'({group_q, member_index});

  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_pick_select
    assign pick_select[c] = pick && group_select_q[c/GROUP_CQS] && member_grant[c%GROUP_CQS];
  end

  // Track which CQs have a post in flight or wait for a head commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_busy     <= '0;
      cq_blocked  <= '0;
      cq_kick     <= '0;
      cq_dropping <= '0;
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        if (pick_select[c]) begin
          cq_busy[c]    <= 1'b1;
          cq_blocked[c] <= 1'b0;
        end else if (result_take && result_full && result_cq == CQ_W'(c)) begin
          cq_busy[c]    <= 1'b0;
          cq_blocked[c] <= 1'b1;
        end else if (pop_finish_q && pop_cq_q == CQ_W'(c)) begin
          cq_busy[c] <= 1'b0;
        end
        if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c)) begin
          cq_kick[c] <= 1'b0;
        end else if (qctx_cpl_cq_head_valid && qctx_cpl_cq_head_gq == GQ_W'(c) &&
                     !cq_disabling[c]) begin
          cq_kick[c] <= 1'b1;
        end else if (pick_select[c]) begin
          cq_kick[c] <= 1'b0;
        end
        if (cq_drop_done[c]) begin
          cq_dropping[c] <= 1'b0;
        end else if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c) &&
                     list_nonempty[c] && !cq_emptied[c]) begin
          cq_dropping[c] <= 1'b1;
        end
      end
    end
  end

  // Remember the last completion listed before the delete
  // Completions listed later go to the CQ context, which may hold a new CQ by then.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c)) begin
        drop_last[c] <= list_tail[c];
      end
    end
  end

  // Report CQs that still move completions of each function
  always_comb begin
    fn_list_active = '0;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (cq_busy[c] || (list_nonempty[c] &&
          (!cq_blocked[c] || cq_dropping[c] || (cq_kick[c] && !cq_disabling[c])))) begin
        fn_list_active[c/QUEUES_PER_FUNC] = 1'b1;
      end
    end
  end

  // Read the context, SQ head and data error flags of the registered list head
  assign ctx_read          = read_valid_s2;
  assign ctx_read_tag      = read_tag_s2;
  assign head_ram_read     = read_valid_s2;
  assign head_ram_read_tag = read_tag_s2;
  assign derr_query_tag    = read_tag_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1    <= 1'b0;
      pick_cq_s1       <= '0;
      read_valid_s2    <= 1'b0;
      read_cq_s2       <= '0;
      read_tag_s2      <= '0;
      post_valid_s3    <= 1'b0;
      post_cq_s3       <= '0;
      post_tag_s3      <= '0;
      derr_list_s3     <= 1'b0;
      derr_transfer_s3 <= 1'b0;
    end else begin
      pick_valid_s1 <= pick;
      read_valid_s2 <= pick_valid_s1;
      post_valid_s3 <= read_valid_s2;
      if (pick) begin
        pick_cq_s1 <= pick_cq;
      end
      if (pick_valid_s1) begin
        read_cq_s2  <= pick_cq_s1;
        read_tag_s2 <= list_head[pick_cq_s1];
      end
      if (read_valid_s2) begin
        post_cq_s3       <= read_cq_s2;
        post_tag_s3      <= read_tag_s2;
        derr_list_s3     <= derr_query_list;
        derr_transfer_s3 <= derr_query_transfer;
      end
    end
  end

  // Substitute the status of a success that saw a data error
  always_comb begin
    post_status_s3 = ctx_status;
    if (ctx_status == STATUS_SUCCESS) begin
      if (derr_list_s3) begin
        post_status_s3 = STATUS_PRP_OFFSET_INVALID;
      end else if (derr_transfer_s3) begin
        post_status_s3 = STATUS_DATA_XFER_ERROR;
      end
    end
  end

  // ------------------------------------------------------------------
  // Post to the CQ
  // ------------------------------------------------------------------

  post_ent_t     post_wait_in;
  logic          post_queue_out_valid;
  logic          post_queue_out_ready;
  post_ent_t     post_queue_out;
  logic          post_wait_out_valid;
  post_ent_t     post_wait_out;
  post_ent_t     post_flight_in;
  logic          post_drop;
  logic          post_fire;
  logic          post_flight_in_ready;
  logic          post_flight_out_valid;
  post_ent_t     post_flight_out;
  logic          post_rsp_out_valid;
  mbo_post_rsp_t post_rsp_out;
  logic          result_valid;

  assign post_wait_in = '{
          cq: post_cq_s3,
          tag: post_tag_s3,
          status: post_status_s3,
          dw0: ctx_dw0,
          dw1: ctx_dw1,
          fn: ctx_fn,
          epoch: ctx_epoch,
          qid: ctx_qid,
          cid: ctx_cid,
          sq_head: sq_head_rdata,
          drop: 1'b0
      };

  mbo_fifo #(
      .WIDTH($bits(post_ent_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_post_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_valid_s3),
      /* verilator lint_off PINCONNECTEMPTY */  // the pick credit keeps room
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (post_wait_in),
      .out_valid(post_queue_out_valid),
      .out_ready(post_queue_out_ready),
      .out_data (post_queue_out),
      .count    (post_wait_count)
  );

  // Register the head of the wait queue
  // The drop check indexes every CQ with the head's number, so the number must come from a flop
  // and not through the queue's read mux.
  mbo_skid #(
      .WIDTH($bits(post_ent_t))
  ) u_post_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_queue_out_valid),
      .in_ready (post_queue_out_ready),
      .in_data  (post_queue_out),
      .out_valid(post_wait_out_valid),
      .out_ready(post_fire),
      .out_data (post_wait_out)
  );

  // Skip the post of a deleted CQ or a disabling function
  // A deleted CQ can be created again before its list has drained, so the completions
  // parked on it must never take a slot.
  assign post_drop = cq_dropping[post_wait_out.cq] || ctrl_all_fn_state[post_wait_out.fn].disabling;
  assign cpl_qctx_post_valid = post_wait_out_valid && post_flight_in_ready && !post_drop;
  assign cpl_qctx_post_gq = GQ_W'(post_wait_out.cq);
  assign post_fire = post_wait_out_valid && post_flight_in_ready &&
      (post_drop || qctx_cpl_post_ready);

  always_comb begin
    post_flight_in      = post_wait_out;
    post_flight_in.drop = post_drop;
  end

  mbo_fifo #(
      .WIDTH($bits(post_ent_t)),
      .DEPTH(POST_DEPTH)
  ) u_post_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_fire),
      .in_ready (post_flight_in_ready),
      .in_data  (post_flight_in),
      .out_valid(post_flight_out_valid),
      .out_ready(result_take),
      .out_data (post_flight_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the posts
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mbo_fifo #(
      .WIDTH($bits(mbo_post_rsp_t)),
      .DEPTH(POST_DEPTH)
  ) u_post_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qctx_cpl_post_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the posts in flight
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (qctx_cpl_post_rsp),
      .out_valid(post_rsp_out_valid),
      .out_ready(result_take && !post_flight_out.drop),
      .out_data (post_rsp_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the posts in flight
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ------------------------------------------------------------------
  // Post result
  // ------------------------------------------------------------------

  logic     [  CQE_IDS-1:0] id_busy;
  logic     [  CQE_IDS-1:0] id_done;
  logic     [  CQE_IDS-1:0] id_error;
  cqe_ent_t                 id_ent           [CQE_IDS];
  logic                     id_available;
  logic     [ CQE_ID_W-1:0] id_next;
  logic                     aw_in_ready;
  logic                     w_in_ready;
  logic                     result_ok;
  logic                     result_absent;
  logic                     result_stale;
  logic                     result_discard;
  logic                     result_disabling;
  logic     [  EPOCH_W-1:0] result_epoch;
  logic                     cqe_issue;
  logic                     absent_load;
  logic                     retire_load;
  logic                     done_any;
  logic     [ CQE_ID_W-1:0] done_id;
  logic     [HALF_BITS-1:0] cqe_bits;
  mbo_ax_t                  aw_in;
  mbo_w_t                   w_in;
  logic                     retire_valid_q;

  assign result_valid = post_flight_out_valid && (post_flight_out.drop || post_rsp_out_valid);
  assign result_cq = post_flight_out.cq;
  assign result_disabling = ctrl_all_fn_state[post_flight_out.fn].disabling;
  assign result_epoch = ctrl_all_fn_state[post_flight_out.fn].epoch;
  assign result_absent = post_flight_out.drop || !post_rsp_out.valid;
  assign result_full = !post_flight_out.drop && post_rsp_out.valid && post_rsp_out.full;
  assign result_ok = !post_flight_out.drop && post_rsp_out.valid && !post_rsp_out.full;
  assign result_stale = result_disabling || result_epoch != post_flight_out.epoch;

  // Free without a CQE when the CQ is gone or the function is disabling
  assign result_discard = result_absent || (result_ok && result_disabling);

  // Discards wait behind B retires for the output register
  assign retire_load = !retire_valid_q || retire_ready;
  assign absent_load = result_valid && result_discard && !list_busy && retire_load && !done_any;
  assign cqe_issue = result_valid && result_ok && !result_disabling && !list_busy &&
      id_available && aw_in_ready && w_in_ready;
  assign result_take = (result_valid && result_full) || absent_load || cqe_issue;
  assign pop_start = absent_load || cqe_issue;
  assign pop_start_cq = result_cq;
  assign pop_start_tag = post_flight_out.tag;
  assign link_read = result_valid;
  assign link_read_tag = post_flight_out.tag;
  assign pop_valid = pop_start;
  assign pop_fn = post_flight_out.fn;

  assign cqe_bits = {
    post_flight_out.status,
    post_rsp_out.phase,
    post_flight_out.cid,
    QPTR_W'(post_flight_out.qid),
    post_flight_out.sq_head,
    post_flight_out.dw1,
    post_flight_out.dw0
  };

  // Place the 16-byte entry in its half of the beat
  always_comb begin
    aw_in = '{
        id: HID_W'(ID_CPL_BASE) + HID_W'(id_next),
        addr: post_rsp_out.addr,
        len: '0,
        fn: post_flight_out.fn
    };
    w_in = '0;
    w_in.last = 1'b1;
    if (post_rsp_out.addr[HALF_LANE_BIT]) begin
      w_in.data[HDATA_W-1:HALF_BITS]  = cqe_bits;
      w_in.strb[HSTRB_W-1:HALF_LANES] = '1;
    end else begin
      w_in.data[HALF_BITS-1:0]  = cqe_bits;
      w_in.strb[HALF_LANES-1:0] = '1;
    end
  end

  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_issue),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(cpl_hport_aw_valid),
      .out_ready(hport_cpl_aw_ready),
      .out_data (cpl_hport_aw)
  );

  mbo_skid #(
      .WIDTH($bits(mbo_w_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_issue),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(cpl_hport_w_valid),
      .out_ready(hport_cpl_w_ready),
      .out_data (cpl_hport_w)
  );

  // ------------------------------------------------------------------
  // CQE write IDs and B responses
  // ------------------------------------------------------------------

  logic [CQE_ID_W-1:0] b_index;

  assign b_index = CQE_ID_W'(hport_cpl_b.id - HID_W'(ID_CPL_BASE));

  always_comb begin
    id_available = 1'b0;
    id_next      = '0;
    done_any     = 1'b0;
    done_id      = '0;
    for (int i = CQE_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_available = 1'b1;
        id_next      = CQE_ID_W'(i);
      end
      if (id_done[i]) begin
        done_any = 1'b1;
        done_id  = CQE_ID_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy  <= '0;
      id_done  <= '0;
      id_error <= '0;
    end else begin
      for (int i = 0; i < CQE_IDS; i++) begin
        if (cqe_issue && id_next == CQE_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (retire_load && done_any && done_id == CQE_ID_W'(i)) begin
          id_busy[i] <= 1'b0;
          id_done[i] <= 1'b0;
        end
        if (hport_cpl_b_valid && b_index == CQE_ID_W'(i)) begin
          id_done[i]  <= 1'b1;
          id_error[i] <= hport_cpl_b.resp != RESP_OKAY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_issue) begin
      id_ent[id_next] <= '{
          tag: post_flight_out.tag,
          qid: post_flight_out.qid,
          cqe: '{
              fn: post_flight_out.fn,
              cq_gq: GQ_W'(post_flight_out.cq),
              vector: post_rsp_out.vector,
              ien: post_rsp_out.ien
          }
      };
    end
  end

  // Retire register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_error   <= 1'b0;
      retire_absent  <= 1'b0;
      retire_stale   <= 1'b0;
      retire_tag     <= '0;
      retire_qid     <= '0;
      retire_cqe     <= '0;
    end else if (retire_load) begin
      retire_valid_q <= done_any || absent_load;
      if (done_any) begin
        retire_error  <= id_error[done_id];
        retire_absent <= 1'b0;
        retire_stale  <= 1'b0;
        retire_tag    <= id_ent[done_id].tag;
        retire_qid    <= id_ent[done_id].qid;
        retire_cqe    <= id_ent[done_id].cqe;
      end else if (absent_load) begin
        retire_error <= 1'b0;
        retire_absent <= !result_stale;
        retire_stale <= result_stale;
        retire_tag <= post_flight_out.tag;
        retire_qid <= post_flight_out.qid;
        retire_cqe <= '{
            fn: post_flight_out.fn,
            cq_gq: GQ_W'(post_flight_out.cq),
            vector: '0,
            ien: 1'b0
        };
      end
    end
  end

  assign retire_valid = retire_valid_q;

endmodule
