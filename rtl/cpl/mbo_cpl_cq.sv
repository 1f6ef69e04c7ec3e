// Completion engine CQE build and writes

module mbo_cpl_cq
  import mbo_pkg::*;
  import mbo_cpl_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int IOQ_PER_FUNC    = PF_IOQ_PER_FUNC,
    parameter  int NUM_TAGS        = num_tags_of(NUM_FUNCS),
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
    input  logic [CQ_GEN_W-1:0] ctx_cq_gen,

    // Data error flags of a tag, answered in the next cycle
    output logic [TAG_W-1:0] derr_query_tag,
    input  logic             derr_query_list,
    input  logic             derr_query_transfer,

    // CQ post
    output logic                         cpl_qctx_post_valid,
    input  logic                         qctx_cpl_post_ready,
    output logic          [    GQ_W-1:0] cpl_qctx_post_gq,
    output logic          [CQ_GEN_W-1:0] cpl_qctx_post_gen,
    input  logic                         qctx_cpl_post_rsp_valid,
    input  mbo_post_rsp_t                qctx_cpl_post_rsp,
    input  logic                         qctx_cpl_cq_head_valid,
    input  logic          [    GQ_W-1:0] qctx_cpl_cq_head_gq,
    input  logic                         qctx_cpl_cq_deleted_valid,
    input  logic          [    GQ_W-1:0] qctx_cpl_cq_deleted_gq,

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
  localparam int POST_DEPTH = 4;
  localparam int WAIT_DEPTH = POST_DEPTH + 1;
  localparam int POST_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int CQE_ID_W = $clog2(ID_CPL_NUM);
  localparam int HALF_BITS = HDATA_W / 2;
  localparam int HALF_LANES = HSTRB_W / 2;
  localparam int HALF_LANE_BIT = $clog2(HALF_LANES);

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
    logic [CQ_GEN_W-1:0] cq_gen;
    logic                drop;
  } post_ent_t;

  // Head of the wait queue with its CQ and function decoded
  typedef struct packed {
    logic [NUM_QUEUES-1:0] cq_select;
    logic [NUM_FUNCS-1:0]  fn_select;
    post_ent_t             ent;
  } post_head_t;

  // Per-CQ lists

  logic [NUM_QUEUES-1:0] list_nonempty;
  logic [NUM_QUEUES-1:0] cq_dropping;
  logic                  pop_start;
  logic [      CQ_W-1:0] pop_start_cq;
  logic [     TAG_W-1:0] pop_start_tag;
  logic                  pop_finish;
  logic [      CQ_W-1:0] pop_finish_cq;
  logic                  list_busy;
  logic                  link_read;
  logic [     TAG_W-1:0] link_read_tag;
  logic                  pick_valid_s1;
  logic [      CQ_W-1:0] pick_cq_s1;
  logic [     TAG_W-1:0] pick_head_tag_s1;
  logic                  read_valid_s2;
  logic [      CQ_W-1:0] read_cq_s2;
  logic [     TAG_W-1:0] read_tag_s2;
  logic [    QPTR_W-1:0] sq_head_rdata;

  assign list_busy = pop_finish;

  mbo_cpl_cq_list #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .NUM_TAGS    (NUM_TAGS)
  ) u_list (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .head_list_append_valid   (append_valid),
      .list_head_append_ready   (append_ready),
      .head_list_append_tag     (append_tag),
      .head_list_append_cq      (CQ_W'(append_cq)),
      .head_list_append_sq_head (append_sq_head),
      .post_list_pop_valid      (pop_start),
      .post_list_pop_cq         (pop_start_cq),
      .post_list_pop_tag        (pop_start_tag),
      .post_list_link_read      (link_read),
      .post_list_link_read_tag  (link_read_tag),
      .list_post_pop_done_valid (pop_finish),
      .list_post_pop_done_cq    (pop_finish_cq),
      .pick_list_head_cq        (pick_cq_s1),
      .list_pick_head_tag       (pick_head_tag_s1),
      .pick_list_sq_head_read   (read_valid_s2),
      .pick_list_sq_head_tag    (read_tag_s2),
      .list_post_sq_head        (sq_head_rdata),
      .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
      .qctx_cpl_cq_deleted_gq   (qctx_cpl_cq_deleted_gq),
      .list_pick_nonempty       (list_nonempty),
      .list_pick_dropping       (cq_dropping)
  );

  // Pick a CQ to post its list head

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

  assign post_credit = (post_wait_count + POST_COUNT_W'(pick_valid_s1) +
      POST_COUNT_W'(read_valid_s2) + POST_COUNT_W'(post_valid_s3)) < POST_COUNT_W'(WAIT_DEPTH);

  mbo_cpl_cq_pick #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_pick (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_all_fn_state        (ctrl_all_fn_state),
      .list_pick_nonempty       (list_nonempty),
      .list_pick_dropping       (cq_dropping),
      .list_pick_pop_done_valid (pop_finish),
      .list_pick_pop_done_cq    (pop_finish_cq),
      .post_pick_credit         (post_credit),
      .post_pick_full_valid     (result_take && result_full),
      .post_pick_full_cq        (result_cq),
      .qctx_cpl_cq_head_valid   (qctx_cpl_cq_head_valid),
      .qctx_cpl_cq_head_gq      (qctx_cpl_cq_head_gq),
      .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
      .qctx_cpl_cq_deleted_gq   (qctx_cpl_cq_deleted_gq),
      .pick_post_valid_s1       (pick_valid_s1),
      .pick_post_cq_s1          (pick_cq_s1),
      .pick_all_fn_list_active  (fn_list_active)
  );

  // Read the context, SQ head and data error flags of the registered list head
  // The flags come back from the data error register in the cycle of the context RAM data.
  assign ctx_read         = read_valid_s2;
  assign ctx_read_tag     = read_tag_s2;
  assign derr_query_tag   = read_tag_s2;
  assign derr_list_s3     = derr_query_list;
  assign derr_transfer_s3 = derr_query_transfer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2    <= 1'b0;
      read_cq_s2       <= '0;
      read_tag_s2      <= '0;
      post_valid_s3    <= 1'b0;
      post_cq_s3       <= '0;
      post_tag_s3      <= '0;
    end else begin
      read_valid_s2 <= pick_valid_s1;
      post_valid_s3 <= read_valid_s2;
      if (pick_valid_s1) begin
        read_cq_s2  <= pick_cq_s1;
        read_tag_s2 <= pick_head_tag_s1;
      end
      if (read_valid_s2) begin
        post_cq_s3  <= read_cq_s2;
        post_tag_s3 <= read_tag_s2;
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

  // Post to the CQ

  post_ent_t                     post_wait_in;
  logic                          post_queue_out_valid;
  logic                          post_queue_out_ready;
  post_ent_t                     post_queue_out;
  post_head_t                    post_head_in;
  logic                          post_wait_out_valid;
  post_head_t                    post_head_out;
  post_ent_t                     post_wait_out;
  logic          [NUM_FUNCS-1:0] fn_disabling;
  post_ent_t                     post_flight_in;
  logic                          post_drop;
  logic                          post_fire;
  logic                          post_flight_in_ready;
  logic                          post_flight_out_valid;
  // The generation is spent once the post is issued.
  /* verilator lint_off UNUSEDSIGNAL */
  post_ent_t                     post_flight_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          post_rsp_out_valid;
  mbo_post_rsp_t                 post_rsp_out;
  logic                          result_valid;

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
          cq_gen: ctx_cq_gen,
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

  // Decode the head's CQ and function ahead of its register
  // The drop check is then an AND-OR of flops, where an index of every CQ's dropping bit by the
  // registered number would sit in front of the post valid and its fan-out in the CQ context.
  always_comb begin
    post_head_in.ent = post_queue_out;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      post_head_in.cq_select[c] = post_queue_out.cq == CQ_W'(c);
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      post_head_in.fn_select[f] = post_queue_out.fn == FN_W'(f);
    end
  end

  // Register the head of the wait queue
  mbo_skid #(
      .WIDTH($bits(post_head_t))
  ) u_post_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_queue_out_valid),
      .in_ready (post_queue_out_ready),
      .in_data  (post_head_in),
      .out_valid(post_wait_out_valid),
      .out_ready(post_fire),
      .out_data (post_head_out)
  );

  assign post_wait_out = post_head_out.ent;

  // Skip the post of a deleted CQ or a disabling function
  // A deleted CQ can be created again before its list has drained, so the completions
  // parked on it must never take a slot.
  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_disabling[f] = ctrl_all_fn_state[f].disabling;
    end
  end

  assign post_drop = ((post_head_out.cq_select & cq_dropping) != '0) ||
      ((post_head_out.fn_select & fn_disabling) != '0);
  assign cpl_qctx_post_valid = post_wait_out_valid && post_flight_in_ready && !post_drop;
  assign cpl_qctx_post_gq = GQ_W'(post_wait_out.cq);
  assign cpl_qctx_post_gen = post_wait_out.cq_gen;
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

  // Post result

  logic                    id_available;
  logic    [ CQE_ID_W-1:0] id_next;
  logic                    aw_in_ready;
  logic                    w_in_ready;
  logic                    result_ok;
  logic                    result_absent;
  logic                    result_stale;
  logic                    result_discard;
  logic                    result_disabling;
  logic    [  EPOCH_W-1:0] result_epoch;
  logic                    cqe_issue;
  logic                    absent_load;
  logic                    retire_load;
  logic                    done_any;
  logic    [HALF_BITS-1:0] cqe_bits;
  mbo_ax_t                 aw_in;
  mbo_w_t                  w_in;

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


  // CQE write IDs and B responses

  mbo_cpl_cqe_ent_t cqe_ent;
  mbo_cpl_cqe_ent_t absent_ent;

  assign cqe_ent = '{
          tag: post_flight_out.tag,
          qid: post_flight_out.qid,
          cqe: '{
              fn: post_flight_out.fn,
              cq_gq: GQ_W'(post_flight_out.cq),
              vector: post_rsp_out.vector,
              ien: post_rsp_out.ien
          }
      };

  assign absent_ent = '{
          tag: post_flight_out.tag,
          qid: post_flight_out.qid,
          cqe: '{
              fn: post_flight_out.fn,
              cq_gq: GQ_W'(post_flight_out.cq),
              vector: '0,
              ien: 1'b0
          }
      };

  mbo_cpl_cq_ids u_ids (
      .clk                  (clk),
      .rst_n                (rst_n),
      .post_ids_issue       (cqe_issue),
      .post_ids_issue_ent   (cqe_ent),
      .ids_post_available   (id_available),
      .ids_post_next        (id_next),
      .post_ids_absent      (absent_load),
      .post_ids_absent_stale(result_stale),
      .post_ids_absent_ent  (absent_ent),
      .ids_post_done        (done_any),
      .ids_post_retire_load (retire_load),
      .hport_cpl_b_valid    (hport_cpl_b_valid),
      .hport_cpl_b          (hport_cpl_b),
      .retire_valid         (retire_valid),
      .retire_ready         (retire_ready),
      .retire_error         (retire_error),
      .retire_absent        (retire_absent),
      .retire_stale         (retire_stale),
      .retire_tag           (retire_tag),
      .retire_qid           (retire_qid),
      .retire_cqe           (retire_cqe)
  );

endmodule
