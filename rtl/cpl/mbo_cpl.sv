// Completion engine

module mbo_cpl
  import mbo_pkg::*;
  import mbo_cpl_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter int NUM_TAGS = num_tags_of(NUM_FUNCS)
) (
    input logic clk,
    input logic rst_n,

    // Completion port
    input  logic         cpl_req_valid,
    output logic         cpl_req_ready,
    input  mbo_cpl_req_t cpl_req,

    // Command table
    output logic                           cpl_parse_claim_valid,
    input  logic                           parse_cpl_claim_ready,
    output logic               [TAG_W-1:0] cpl_parse_claim_tag,
    input  logic                           parse_cpl_claim_rsp_valid,
    input  mbo_cpl_claim_rsp_t             parse_cpl_claim_rsp,
    output logic                           cpl_parse_free_valid,
    input  logic                           parse_cpl_free_ready,
    output logic               [TAG_W-1:0] cpl_parse_free_tag,
    output logic                           cpl_arb_tag_free_valid,
    output mbo_tag_free_t                  cpl_arb_tag_free,

    // Drain and close
    output logic     cpl_wr_drain_valid,
    input  logic     wr_cpl_drain_ready,
    output mbo_tag_t cpl_wr_drain,
    input  logic     wr_cpl_drain_done_valid,
    input  mbo_tag_t wr_cpl_drain_done,
    output logic     cpl_walk_close_valid,
    input  logic     walk_cpl_close_ready,
    output mbo_tag_t cpl_walk_close,
    output logic     cpl_rd_close_valid,
    input  logic     rd_cpl_close_ready,
    output mbo_tag_t cpl_rd_close,
    input  logic     rd_cpl_close_done_valid,
    input  mbo_tag_t rd_cpl_close_done,
    output logic     cpl_walk_stop_valid,
    output mbo_tag_t cpl_walk_stop,
    output logic     cpl_rd_stop_valid,
    output mbo_tag_t cpl_rd_stop,

    // Data errors
    input  logic          walk_cpl_derr_valid,
    output logic          cpl_walk_derr_ready,
    input  mbo_data_err_t walk_cpl_derr,
    input  logic          rd_cpl_derr_valid,
    output logic          cpl_rd_derr_ready,
    input  mbo_data_err_t rd_cpl_derr,
    input  logic          wr_cpl_derr_valid,
    output logic          cpl_wr_derr_ready,
    input  mbo_data_err_t wr_cpl_derr,

    // Queue context store
    output logic                         cpl_qctx_head_valid,
    input  logic                         qctx_cpl_head_ready,
    output logic          [    GQ_W-1:0] cpl_qctx_head_gq,
    input  logic                         qctx_cpl_head_rsp_valid,
    input  mbo_head_rsp_t                qctx_cpl_head_rsp,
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

    // Interrupt block
    output logic          cpl_intr_cqe_valid,
    input  logic          intr_cpl_cqe_ready,
    output mbo_cqe_done_t cpl_intr_cqe,

    // Controller
    input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    output logic          [MAX_FUNCS-1:0] cpl_ctrl_fn_idle,

    // Error records
    output logic         cpl_err_valid,
    input  logic         err_cpl_ready,
    output mbo_err_rec_t cpl_err_record
);


  localparam int CLAIM_DEPTH = 4;
  localparam int PEND_DEPTH = 16;
  localparam int PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int RETIRE_DEPTH = 4;

  // A layout run can lower NUM_TAGS and the queue count. The per-tag arrays then hold only the
  // tags below NUM_TAGS, and a larger tag must never reach the engine.
  localparam int TAGS = NUM_TAGS;
  localparam int TAG_INDEX_W = $clog2(TAGS);
  localparam int TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int CTX_W = $bits(mbo_cpl_ctx_t);

  // Claimed completion waiting for the drain queue
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             owned;
    logic [FN_W-1:0]  fn;
    logic [QID_W-1:0] qid;
  } pend_ent_t;

  // Claim at the command table

  logic                            req_in_fire;
  logic                            req_skid_ready;
  logic                            req_out_valid;
  logic                            req_out_ready;
  mbo_cpl_req_t                    req_out;
  logic                            flight_in_ready;
  // The table answers only the claims in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            flight_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  mbo_cpl_req_t                    flight_out;
  logic                            claim_fire;
  logic         [PEND_COUNT_W-1:0] claims_open;
  logic         [PEND_COUNT_W-1:0] claims_next;
  logic                            claim_room;
  logic                            pend_out_valid;
  logic                            pend_out_ready;
  pend_ent_t                       pend_in;
  pend_ent_t                       pend_out;

  // Accept a completion only while the pending queue has room for it
  // Every accepted completion is then claimed in the next cycle, so its stop never waits for
  // the drain and close queues. The room is registered to keep the port's ready at two flops.
  assign cpl_req_ready = req_skid_ready && claim_room;
  assign req_in_fire   = cpl_req_valid && cpl_req_ready;
  assign claims_next   = claims_open + PEND_COUNT_W'(req_in_fire) - PEND_COUNT_W'(pend_out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claims_open <= '0;
      claim_room  <= 1'b1;
    end else begin
      claims_open <= claims_next;
      claim_room  <= claims_next < PEND_COUNT_W'(PEND_DEPTH);
    end
  end

  mbo_skid #(
      .WIDTH($bits(mbo_cpl_req_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_in_fire),
      .in_ready (req_skid_ready),
      .in_data  (cpl_req),
      .out_valid(req_out_valid),
      .out_ready(req_out_ready),
      .out_data (req_out)
  );

  assign cpl_parse_claim_valid = req_out_valid && flight_in_ready;
  assign cpl_parse_claim_tag   = req_out.tag;
  assign claim_fire            = cpl_parse_claim_valid && parse_cpl_claim_ready;
  assign req_out_ready         = claim_fire;

  // Hold the requests of claims in flight
  // The table answers in claim order. The occupancy is not needed, because in_ready gates the
  // claims.
  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_req_t)),
      .DEPTH(CLAIM_DEPTH)
  ) u_claim_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_fire),
      .in_ready (flight_in_ready),
      .in_data  (req_out),
      .out_valid(flight_out_valid),
      .out_ready(parse_cpl_claim_rsp_valid),
      .out_data (flight_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take the claim reply

  // Opcode and length of the entry are not needed for the completion.
  /* verilator lint_off UNUSEDSIGNAL */
  mbo_cmd_ent_t               claim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       claim_owned;
  logic                       claim_stale;
  logic                       claim_write;
  logic                       drain_in_ready;
  logic                       early_in_valid;
  logic                       early_in_ready;
  mbo_cpl_retire_t            early_in;
  logic                       count_up;
  logic            [FN_W-1:0] count_up_fn;
  mbo_cpl_ctx_t               ctx_wdata;

  assign claim_entry = parse_cpl_claim_rsp.entry;
  assign claim_owned = parse_cpl_claim_rsp.owned;
  assign claim_write = parse_cpl_claim_rsp_valid && claim_owned;
  assign claim_stale = parse_cpl_claim_rsp.stale ||
      ctrl_all_fn_state[claim_entry.fn].disabling ||
      ctrl_all_fn_state[claim_entry.fn].epoch != claim_entry.epoch;

  // Stop the H2D data of a claimed tag
  // The stop leaves with the claim reply, ahead of the drain and close, so an early
  // completion ends the tag's host reads at once while the close still waits for the reads in
  // flight and for the commands ahead of it.
  logic     data_stop_valid;
  mbo_tag_t data_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_stop_valid <= 1'b0;
      data_stop       <= '0;
    end else begin
      data_stop_valid <= claim_write && claim_entry.dir == DIR_H2D;
      if (parse_cpl_claim_rsp_valid) begin
        data_stop.tag <= flight_out.tag;
      end
    end
  end

  assign cpl_walk_stop_valid = data_stop_valid;
  assign cpl_walk_stop = data_stop;
  assign cpl_rd_stop_valid = data_stop_valid;
  assign cpl_rd_stop = data_stop;

  assign count_up = claim_write;
  assign count_up_fn = claim_entry.fn;

  assign ctx_wdata = '{
          status: flight_out.status,
          dw0: flight_out.dw0,
          dw1: flight_out.dw1,
          fn: claim_entry.fn,
          epoch: claim_entry.epoch,
          qid: claim_entry.qid,
          cid: claim_entry.cid,
          cq: claim_entry.cq_gq,
          cq_gen: claim_entry.cq_gen,
          stale: claim_stale
      };

  // Queue the claimed tags for the drain
  assign pend_in = '{
          tag: flight_out.tag,
          owned: claim_owned,
          fn: claim_entry.fn,
          qid: claim_entry.qid
      };

  mbo_fifo #(
      .WIDTH($bits(pend_ent_t)),
      .DEPTH(PEND_DEPTH)
  ) u_claim_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (parse_cpl_claim_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the acceptance credit keeps room
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (pend_in),
      .out_valid(pend_out_valid),
      .out_ready(pend_out_ready),
      .out_data (pend_out),
      /* verilator lint_off PINCONNECTEMPTY */  // claims_open counts the entries
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Drain and close a stale completion too
  // Its tag can still have H2D beats queued at the read mover, and the tag is freed only
  // after the close answer has seen their last beat.
  assign pend_out_ready = pend_out_valid && (pend_out.owned ? drain_in_ready : early_in_ready);
  assign early_in_valid = pend_out_valid && !pend_out.owned;
  assign early_in = '{
          kind: RETIRE_TAG,
          tag: pend_out.tag,
          qid: pend_out.qid,
          cqe: '{fn: pend_out.fn, cq_gq: '0, vector: '0, ien: 1'b0}
      };

  // Per-tag completion context
  logic                     ctx_read;
  logic         [TAG_W-1:0] ctx_read_tag;
  mbo_cpl_ctx_t             ctx_rdata;
  logic                     cq_ctx_read;
  logic         [TAG_W-1:0] cq_ctx_read_tag;
  logic                     head_ctx_read;
  logic         [TAG_W-1:0] head_ctx_read_tag;

  assign ctx_read     = cq_ctx_read || head_ctx_read;
  assign ctx_read_tag = cq_ctx_read ? cq_ctx_read_tag : head_ctx_read_tag;

  // The write port is registered next to its banks to keep the claim decision off the
  // enables of every macro.
  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (CTX_W),
      .WRITE_STAGE(1'b1)
  ) u_ctx_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ctx_read),
      .raddr(ctx_read_tag[TAG_INDEX_W-1:0]),
      .rdata(ctx_rdata),
      .we   (claim_write),
      .waddr(flight_out.tag[TAG_INDEX_W-1:0]),
      .wdata(ctx_wdata)
  );

  // Hold retires of tags that were not owned
  logic            early_out_valid;
  logic            early_out_ready;
  mbo_cpl_retire_t early_out;

  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_early_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_in_valid),
      .in_ready (early_in_ready),
      .in_data  (early_in),
      .out_valid(early_out_valid),
      .out_ready(early_out_ready),
      .out_data (early_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Drain at the write mover, then close

  logic     closed_out_valid;
  logic     closed_out_ready;
  mbo_tag_t closed_out;

  mbo_cpl_close u_close (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .claim_close_valid      (pend_out_ready && pend_out.owned),
      .close_claim_ready      (drain_in_ready),
      .claim_close_tag        (pend_out.tag),
      .cpl_wr_drain_valid     (cpl_wr_drain_valid),
      .wr_cpl_drain_ready     (wr_cpl_drain_ready),
      .cpl_wr_drain           (cpl_wr_drain),
      .wr_cpl_drain_done_valid(wr_cpl_drain_done_valid),
      .wr_cpl_drain_done      (wr_cpl_drain_done),
      .cpl_walk_close_valid   (cpl_walk_close_valid),
      .walk_cpl_close_ready   (walk_cpl_close_ready),
      .cpl_walk_close         (cpl_walk_close),
      .cpl_rd_close_valid     (cpl_rd_close_valid),
      .rd_cpl_close_ready     (rd_cpl_close_ready),
      .cpl_rd_close           (cpl_rd_close),
      .rd_cpl_close_done_valid(rd_cpl_close_done_valid),
      .rd_cpl_close_done      (rd_cpl_close_done),
      .close_head_valid       (closed_out_valid),
      .head_close_ready       (closed_out_ready),
      .close_head_tag         (closed_out)
  );

  // SQ head read

  logic            append_out_valid;
  logic            append_out_ready;
  mbo_cpl_append_t append_out;
  logic            head_absent_out_valid;
  logic            head_absent_out_ready;
  mbo_cpl_retire_t head_absent_out;
  logic            closed_stale_out_valid;
  logic            closed_stale_out_ready;
  mbo_cpl_retire_t closed_stale_out;

  mbo_cpl_head #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_head (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_all_fn_state       (ctrl_all_fn_state),
      .close_head_valid        (closed_out_valid),
      .head_close_ready        (closed_out_ready),
      .close_head_tag          (closed_out),
      .cq_ctx_read             (cq_ctx_read),
      .head_ctx_read           (head_ctx_read),
      .head_ctx_read_tag       (head_ctx_read_tag),
      .ctx_head_rdata          (ctx_rdata),
      .cpl_qctx_head_valid     (cpl_qctx_head_valid),
      .qctx_cpl_head_ready     (qctx_cpl_head_ready),
      .cpl_qctx_head_gq        (cpl_qctx_head_gq),
      .qctx_cpl_head_rsp_valid (qctx_cpl_head_rsp_valid),
      .qctx_cpl_head_rsp       (qctx_cpl_head_rsp),
      .head_cq_append_valid    (append_out_valid),
      .cq_head_append_ready    (append_out_ready),
      .head_cq_append          (append_out),
      .head_retire_absent_valid(head_absent_out_valid),
      .retire_head_absent_ready(head_absent_out_ready),
      .head_retire_absent      (head_absent_out),
      .head_retire_stale_valid (closed_stale_out_valid),
      .retire_head_stale_ready (closed_stale_out_ready),
      .head_retire_stale       (closed_stale_out)
  );

  // Data error flags

  logic [TAG_W-1:0] derr_query_tag;
  logic             derr_query_list;
  logic             derr_query_transfer;

  mbo_cpl_derr #(
      .NUM_TAGS(NUM_TAGS)
  ) u_derr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walk_cpl_derr_valid   (walk_cpl_derr_valid),
      .cpl_walk_derr_ready   (cpl_walk_derr_ready),
      .walk_cpl_derr         (walk_cpl_derr),
      .rd_cpl_derr_valid     (rd_cpl_derr_valid),
      .cpl_rd_derr_ready     (cpl_rd_derr_ready),
      .rd_cpl_derr           (rd_cpl_derr),
      .wr_cpl_derr_valid     (wr_cpl_derr_valid),
      .cpl_wr_derr_ready     (cpl_wr_derr_ready),
      .wr_cpl_derr           (wr_cpl_derr),
      .retire_derr_free_valid(cpl_arb_tag_free_valid),
      .retire_derr_free_tag  (cpl_parse_free_tag),
      .cq_derr_query_tag     (derr_query_tag),
      .derr_cq_query_list    (derr_query_list),
      .derr_cq_query_transfer(derr_query_transfer)
  );

  // CQ lists, posting and CQE writes

  logic                          cq_retire_valid;
  logic                          cq_retire_ready;
  logic                          cq_retire_error;
  logic                          cq_retire_absent;
  logic                          cq_retire_stale;
  logic                          cq_pop_valid;
  logic          [     FN_W-1:0] cq_pop_fn;
  logic          [MAX_FUNCS-1:0] cq_fn_list_active;
  logic          [    TAG_W-1:0] cq_retire_tag;
  logic          [    QID_W-1:0] cq_retire_qid;
  mbo_cqe_done_t                 cq_retire_cqe;

  mbo_cpl_cq #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .NUM_TAGS    (NUM_TAGS)
  ) u_cq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_all_fn_state        (ctrl_all_fn_state),
      .append_valid             (append_out_valid),
      .append_ready             (append_out_ready),
      .append_tag               (append_out.tag),
      .append_cq                (append_out.cq),
      .append_sq_head           (append_out.sq_head),
      .ctx_read                 (cq_ctx_read),
      .ctx_read_tag             (cq_ctx_read_tag),
      .ctx_status               (ctx_rdata.status),
      .ctx_dw0                  (ctx_rdata.dw0),
      .ctx_dw1                  (ctx_rdata.dw1),
      .ctx_fn                   (ctx_rdata.fn),
      .ctx_qid                  (ctx_rdata.qid),
      .ctx_cid                  (ctx_rdata.cid),
      .ctx_epoch                (ctx_rdata.epoch),
      .ctx_cq_gen               (ctx_rdata.cq_gen),
      .derr_query_tag           (derr_query_tag),
      .derr_query_list          (derr_query_list),
      .derr_query_transfer      (derr_query_transfer),
      .cpl_qctx_post_valid      (cpl_qctx_post_valid),
      .qctx_cpl_post_ready      (qctx_cpl_post_ready),
      .cpl_qctx_post_gq         (cpl_qctx_post_gq),
      .cpl_qctx_post_gen        (cpl_qctx_post_gen),
      .qctx_cpl_post_rsp_valid  (qctx_cpl_post_rsp_valid),
      .qctx_cpl_post_rsp        (qctx_cpl_post_rsp),
      .qctx_cpl_cq_head_valid   (qctx_cpl_cq_head_valid),
      .qctx_cpl_cq_head_gq      (qctx_cpl_cq_head_gq),
      .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
      .qctx_cpl_cq_deleted_gq   (qctx_cpl_cq_deleted_gq),
      .cpl_hport_aw_valid       (cpl_hport_aw_valid),
      .hport_cpl_aw_ready       (hport_cpl_aw_ready),
      .cpl_hport_aw             (cpl_hport_aw),
      .cpl_hport_w_valid        (cpl_hport_w_valid),
      .hport_cpl_w_ready        (hport_cpl_w_ready),
      .cpl_hport_w              (cpl_hport_w),
      .hport_cpl_b_valid        (hport_cpl_b_valid),
      .hport_cpl_b              (hport_cpl_b),
      .retire_valid             (cq_retire_valid),
      .retire_ready             (cq_retire_ready),
      .retire_error             (cq_retire_error),
      .retire_absent            (cq_retire_absent),
      .retire_stale             (cq_retire_stale),
      .retire_tag               (cq_retire_tag),
      .retire_qid               (cq_retire_qid),
      .retire_cqe               (cq_retire_cqe),
      .pop_valid                (cq_pop_valid),
      .pop_fn                   (cq_pop_fn),
      .fn_list_active           (cq_fn_list_active)
  );


  // Retire the completion

  mbo_cpl_retire u_retire (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_all_fn_state       (ctrl_all_fn_state),
      .cq_retire_valid         (cq_retire_valid),
      .retire_cq_ready         (cq_retire_ready),
      .cq_retire_error         (cq_retire_error),
      .cq_retire_absent        (cq_retire_absent),
      .cq_retire_stale         (cq_retire_stale),
      .cq_retire_tag           (cq_retire_tag),
      .cq_retire_qid           (cq_retire_qid),
      .cq_retire_cqe           (cq_retire_cqe),
      .head_retire_absent_valid(head_absent_out_valid),
      .retire_head_absent_ready(head_absent_out_ready),
      .head_retire_absent      (head_absent_out),
      .head_retire_stale_valid (closed_stale_out_valid),
      .retire_head_stale_ready (closed_stale_out_ready),
      .head_retire_stale       (closed_stale_out),
      .claim_retire_early_valid(early_out_valid),
      .retire_claim_early_ready(early_out_ready),
      .claim_retire_early      (early_out),
      .cpl_parse_free_valid    (cpl_parse_free_valid),
      .parse_cpl_free_ready    (parse_cpl_free_ready),
      .cpl_parse_free_tag      (cpl_parse_free_tag),
      .cpl_arb_tag_free_valid  (cpl_arb_tag_free_valid),
      .cpl_arb_tag_free        (cpl_arb_tag_free),
      .cpl_intr_cqe_valid      (cpl_intr_cqe_valid),
      .intr_cpl_cqe_ready      (intr_cpl_cqe_ready),
      .cpl_intr_cqe            (cpl_intr_cqe),
      .cpl_err_valid           (cpl_err_valid),
      .err_cpl_ready           (err_cpl_ready),
      .cpl_err_record          (cpl_err_record)
  );

  // Function idle

  logic                   append_fire;
  logic [TAG_COUNT_W-1:0] fn_outside  [MAX_FUNCS];

  assign append_fire = append_out_valid && append_out_ready;

  // Count completions of a function outside its CQ lists, from claim to free
  // A listed completion is seen through its CQ's state instead, so completions parked on a
  // full CQ do not hold the function busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        fn_outside[f] <= '0;
      end
    end else begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        logic claimed;
        logic listed;
        logic popped;
        logic freed;
        claimed = count_up && count_up_fn == FN_W'(f);
        listed  = append_fire && append_out.fn == FN_W'(f);
        popped  = cq_pop_valid && cq_pop_fn == FN_W'(f);
        freed   = cpl_arb_tag_free_valid && cpl_arb_tag_free.fn == FN_W'(f);
        if (claimed || listed || popped || freed) begin
          fn_outside[f] <= fn_outside[f] + TAG_COUNT_W'(claimed) + TAG_COUNT_W'(popped)
              - TAG_COUNT_W'(listed) - TAG_COUNT_W'(freed);
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < MAX_FUNCS; f++) begin
      cpl_ctrl_fn_idle[f] = (f >= NUM_FUNCS) || (fn_outside[f] == '0 && !cq_fn_list_active[f]);
    end
  end

endmodule
