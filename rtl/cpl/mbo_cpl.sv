// Completion engine

module mbo_cpl
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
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
    output logic                     cpl_qctx_head_valid,
    input  logic                     qctx_cpl_head_ready,
    output logic          [GQ_W-1:0] cpl_qctx_head_gq,
    input  logic                     qctx_cpl_head_rsp_valid,
    input  mbo_head_rsp_t            qctx_cpl_head_rsp,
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
  localparam int DRAIN_DEPTH = 4;
  localparam int DONE_DEPTH = 16;
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int RETIRE_DEPTH = 4;
  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int DERR_PORTS = 3;
  localparam int LOW_W = 5;
  localparam int LOW_TAGS = 1 << LOW_W;
  localparam int HIGH_W = TAG_W - LOW_W;
  localparam int HIGH_TAGS = (TAGS + LOW_TAGS - 1) / LOW_TAGS;

  // Retire kinds
  typedef enum logic [2:0] {
    RETIRE_TAG     = 3'd0,
    RETIRE_STALE   = 3'd1,
    RETIRE_ABSENT  = 3'd2,
    RETIRE_CQE     = 3'd3,
    RETIRE_CQE_ERR = 3'd4
  } retire_kind_e;

  // Completion context kept per tag
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
    logic [FN_W-1:0]     fn;
    logic [EPOCH_W-1:0]  epoch;
    logic [GQ_W-1:0]     gq;
    logic [QID_W-1:0]    qid;
    logic [15:0]         cid;
    logic                stale;
  } cpl_ctx_t;

  // Work that ends in a tag free or a record
  typedef struct packed {
    logic [2:0]       kind;
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] qid;
    mbo_cqe_done_t    cqe;
  } retire_t;

  // Head read in flight
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    logic [EPOCH_W-1:0] epoch;
    logic [GQ_W-1:0]    gq;
    logic [QID_W-1:0]   qid;
  } head_req_t;

  // Completion ready for its CQ list
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [FN_W-1:0]   fn;
    logic [GQ_W-1:0]   cq;
    logic [QPTR_W-1:0] sq_head;
  } append_t;

  localparam int CTX_W = $bits(cpl_ctx_t);

  // ------------------------------------------------------------------
  // Claim at the command table
  // ------------------------------------------------------------------

  logic               req_out_valid;
  logic               req_out_ready;
  mbo_cpl_req_t       req_out;
  logic               pend_in_ready;
  logic               pend_out_valid;
  logic               pend_out_ready;
  mbo_cpl_req_t       pend_out;
  logic               claim_rsp_out_valid;
  mbo_cpl_claim_rsp_t claim_rsp_out;
  logic               claim_fire;

  mbo_skid #(
      .WIDTH($bits(mbo_cpl_req_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_req_valid),
      .in_ready (cpl_req_ready),
      .in_data  (cpl_req),
      .out_valid(req_out_valid),
      .out_ready(req_out_ready),
      .out_data (req_out)
  );

  assign cpl_parse_claim_valid = req_out_valid && pend_in_ready;
  assign cpl_parse_claim_tag   = req_out.tag;
  assign claim_fire            = cpl_parse_claim_valid && parse_cpl_claim_ready;
  assign req_out_ready         = claim_fire;

  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_req_t)),
      .DEPTH(CLAIM_DEPTH)
  ) u_claim_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_fire),
      .in_ready (pend_in_ready),
      .in_data  (req_out),
      .out_valid(pend_out_valid),
      .out_ready(pend_out_ready),
      .out_data (pend_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the claims
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold claim replies; there are never more than claims pending
  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_claim_rsp_t)),
      .DEPTH(CLAIM_DEPTH)
  ) u_claim_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (parse_cpl_claim_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the pending claims
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (parse_cpl_claim_rsp),
      .out_valid(claim_rsp_out_valid),
      .out_ready(pend_out_ready),
      .out_data (claim_rsp_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the pending claims
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ------------------------------------------------------------------
  // Dispatch claimed tags
  // ------------------------------------------------------------------

  // Opcode and length of the entry are not needed for the completion.
  /* verilator lint_off UNUSEDSIGNAL */
  mbo_cmd_ent_t            claim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    claim_pair;
  logic                    claim_stale;
  logic                    claim_owned;
  logic                    drain_in_ready;
  logic                    early_in_valid;
  logic                    early_in_ready;
  retire_t                 early_in;
  logic                    count_up;
  logic         [FN_W-1:0] count_up_fn;
  cpl_ctx_t                ctx_wdata;

  assign claim_entry = claim_rsp_out.entry;
  assign claim_pair = pend_out_valid && claim_rsp_out_valid;
  assign claim_stale = claim_rsp_out.owned && (claim_rsp_out.stale ||
      ctrl_all_fn_state[claim_entry.fn].disabling ||
      ctrl_all_fn_state[claim_entry.fn].epoch != claim_entry.epoch);
  assign claim_owned = claim_rsp_out.owned;

  // Drain and close a stale completion too
  // Its tag can still have H2D beats queued at the read mover, and the tag is freed only
  // after the close answer has seen their last beat.
  assign pend_out_ready = claim_pair && (claim_owned ? drain_in_ready : early_in_ready);
  assign early_in_valid = claim_pair && !claim_owned;
  assign early_in = '{
          kind: RETIRE_TAG,
          tag: pend_out.tag,
          qid: claim_entry.qid,
          cqe: '{fn: claim_entry.fn, cq_gq: '0, vector: '0, ien: 1'b0}
      };

  // Stop the H2D data of a claimed tag
  // The stop is sent at the claim, ahead of the drain and close, so an early completion ends
  // the tag's host reads at once while the close still waits for the reads in flight.
  logic     data_stop_valid;
  mbo_tag_t data_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_stop_valid <= 1'b0;
      data_stop       <= '0;
    end else begin
      data_stop_valid <= pend_out_ready && claim_owned && claim_entry.dir == DIR_H2D;
      if (pend_out_ready) begin
        data_stop.tag <= pend_out.tag;
      end
    end
  end

  assign cpl_walk_stop_valid = data_stop_valid;
  assign cpl_walk_stop = data_stop;
  assign cpl_rd_stop_valid = data_stop_valid;
  assign cpl_rd_stop = data_stop;

  assign count_up = pend_out_ready && claim_rsp_out.owned;
  assign count_up_fn = claim_entry.fn;

  assign ctx_wdata = '{
          status: pend_out.status,
          dw0: pend_out.dw0,
          dw1: pend_out.dw1,
          fn: claim_entry.fn,
          epoch: claim_entry.epoch,
          gq: claim_entry.gq,
          qid: claim_entry.qid,
          cid: claim_entry.cid,
          stale: claim_stale
      };

  // Per-tag completion context
  logic                 ctx_read;
  logic     [TAG_W-1:0] ctx_read_tag;
  cpl_ctx_t             ctx_rdata;
  logic                 cq_ctx_read;
  logic     [TAG_W-1:0] cq_ctx_read_tag;
  logic                 head_ctx_read;
  logic     [TAG_W-1:0] head_ctx_read_tag;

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
      .raddr(ctx_read_tag),
      .rdata(ctx_rdata),
      .we   (pend_out_ready && claim_owned),
      .waddr(pend_out.tag),
      .wdata(ctx_wdata)
  );

  // ------------------------------------------------------------------
  // Drain at the write mover, then close
  // ------------------------------------------------------------------

  logic                        drain_out_valid;
  mbo_tag_t                    drain_out;
  logic                        drain_fire;
  logic     [DONE_COUNT_W-1:0] drains_out;
  logic                        done_out_valid;
  logic                        done_out_ready;
  mbo_tag_t                    done_out;
  logic                        walk_sent;
  logic                        rd_sent;
  logic                        walk_fire;
  logic                        rd_fire;
  logic     [DONE_COUNT_W-1:0] closes_out;
  logic                        close_room;
  logic                        closed_out_valid;
  logic                        closed_out_ready;
  mbo_tag_t                    closed_out;

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_out_ready && claim_owned),
      .in_ready (drain_in_ready),
      .in_data  (pend_out.tag),
      .out_valid(drain_out_valid),
      .out_ready(drain_fire),
      .out_data (drain_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep drains outstanding within the done queue
  assign cpl_wr_drain_valid = drain_out_valid && drains_out < DONE_COUNT_W'(DONE_DEPTH);
  assign cpl_wr_drain       = drain_out;
  assign drain_fire         = cpl_wr_drain_valid && wr_cpl_drain_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drains_out <= '0;
    end else if (drain_fire != done_out_ready) begin
      drains_out <= drain_fire ? drains_out + 1'b1 : drains_out - 1'b1;
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_cpl_drain_done_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by drains_out
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (wr_cpl_drain_done),
      .out_valid(done_out_valid),
      .out_ready(done_out_ready),
      .out_data (done_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by drains_out
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Close at the walker and the read mover
  // The read mover is closed only once the walker has taken the close, because the walker holds
  // it while list reads of the tag are in flight and the CQE follows the read mover's answer.
  assign close_room = closes_out < DONE_COUNT_W'(DONE_DEPTH);
  assign cpl_walk_close_valid = done_out_valid && close_room && !walk_sent;
  assign cpl_walk_close = done_out;
  assign cpl_rd_close_valid   = done_out_valid && close_room && !rd_sent &&
      (walk_sent || walk_cpl_close_ready);
  assign cpl_rd_close = done_out;
  assign walk_fire = cpl_walk_close_valid && walk_cpl_close_ready;
  assign rd_fire = cpl_rd_close_valid && rd_cpl_close_ready;
  assign done_out_ready = done_out_valid && (walk_sent || walk_fire) && (rd_sent || rd_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sent  <= 1'b0;
      rd_sent    <= 1'b0;
      closes_out <= '0;
    end else begin
      if (done_out_ready) begin
        walk_sent <= 1'b0;
        rd_sent   <= 1'b0;
      end else begin
        if (walk_fire) begin
          walk_sent <= 1'b1;
        end
        if (rd_fire) begin
          rd_sent <= 1'b1;
        end
      end
      if (done_out_ready != closed_out_ready) begin
        closes_out <= done_out_ready ? closes_out + 1'b1 : closes_out - 1'b1;
      end
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DONE_DEPTH)
  ) u_closed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_cpl_close_done_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by closes_out
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (rd_cpl_close_done),
      .out_valid(closed_out_valid),
      .out_ready(closed_out_ready),
      .out_data (closed_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by closes_out
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ------------------------------------------------------------------
  // SQ head read
  // ------------------------------------------------------------------

  logic                               head_valid_s1;
  logic          [         TAG_W-1:0] head_tag_s1;
  logic          [  HEAD_COUNT_W-1:0] head_wait_count;
  logic                               head_wait_out_valid;
  head_req_t                          head_wait_out;
  head_req_t                          head_wait_in;
  logic                               head_fire;
  logic                               head_flight_in_ready;
  logic                               head_flight_out_valid;
  logic                               head_pair_ready;
  // The SQ index is spent once the read is issued.
  /* verilator lint_off UNUSEDSIGNAL */
  head_req_t                          head_flight_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               head_stale;
  logic                               head_rsp_out_valid;
  mbo_head_rsp_t                      head_rsp_out;
  logic                               head_pair;
  logic                               head_cq_in_range;
  logic                               append_in_valid;
  logic                               append_in_ready;
  append_t                            append_in;
  logic                               append_out_valid;
  logic                               append_out_ready;
  append_t                            append_out;
  logic                               head_absent_ready;

  retire_t                            closed_stale_in;
  logic                               closed_stale;
  logic          [RETIRE_COUNT_W-1:0] closed_stale_count;
  logic                               closed_stale_out_valid;
  logic                               closed_stale_out_ready;
  retire_t                            closed_stale_out;

  // Read the context when the CQ side leaves the RAM port free
  // Both the head read queue and the stale queue keep room, because the context read
  // decides which of them the completion takes.
  assign head_ctx_read = closed_out_valid && !cq_ctx_read &&
      (head_wait_count + HEAD_COUNT_W'(head_valid_s1)) < HEAD_COUNT_W'(HEAD_DEPTH) &&
      (closed_stale_count + RETIRE_COUNT_W'(head_valid_s1)) < RETIRE_COUNT_W'(RETIRE_DEPTH);
  assign head_ctx_read_tag = closed_out.tag;
  assign closed_out_ready = head_ctx_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_s1 <= 1'b0;
      head_tag_s1   <= '0;
    end else begin
      head_valid_s1 <= head_ctx_read;
      if (head_ctx_read) begin
        head_tag_s1 <= closed_out.tag;
      end
    end
  end

  assign head_wait_in = '{
          tag: head_tag_s1,
          fn: ctx_rdata.fn,
          epoch: ctx_rdata.epoch,
          gq: ctx_rdata.gq,
          qid: ctx_rdata.qid
      };

  // Retire a stale completion after its close, without a head read
  assign closed_stale = ctx_rdata.stale || ctrl_all_fn_state[ctx_rdata.fn].disabling ||
      ctrl_all_fn_state[ctx_rdata.fn].epoch != ctx_rdata.epoch;

  assign closed_stale_in = '{
          kind: RETIRE_STALE,
          tag: head_tag_s1,
          qid: ctx_rdata.qid,
          cqe: '{fn: ctx_rdata.fn, cq_gq: '0, vector: '0, ien: 1'b0}
      };

  mbo_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_closed_stale_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid_s1 && closed_stale),
      /* verilator lint_off PINCONNECTEMPTY */  // the read credit keeps room
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (closed_stale_in),
      .out_valid(closed_stale_out_valid),
      .out_ready(closed_stale_out_ready),
      .out_data (closed_stale_out),
      .count    (closed_stale_count)
  );

  mbo_fifo #(
      .WIDTH($bits(head_req_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid_s1 && !closed_stale),
      /* verilator lint_off PINCONNECTEMPTY */  // the read credit keeps room
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (head_wait_in),
      .out_valid(head_wait_out_valid),
      .out_ready(head_fire),
      .out_data (head_wait_out),
      .count    (head_wait_count)
  );

  assign cpl_qctx_head_valid = head_wait_out_valid && head_flight_in_ready;
  assign cpl_qctx_head_gq    = head_wait_out.gq;
  assign head_fire           = cpl_qctx_head_valid && qctx_cpl_head_ready;

  mbo_fifo #(
      .WIDTH($bits(head_req_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_fire),
      .in_ready (head_flight_in_ready),
      .in_data  (head_wait_out),
      .out_valid(head_flight_out_valid),
      .out_ready(head_pair_ready),
      .out_data (head_flight_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the reads
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mbo_fifo #(
      .WIDTH($bits(mbo_head_rsp_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qctx_cpl_head_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the reads in flight
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (qctx_cpl_head_rsp),
      .out_valid(head_rsp_out_valid),
      .out_ready(head_pair_ready),
      .out_data (head_rsp_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by the reads in flight
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Queue the completion on its CQ, or retire it when the SQ is gone
  assign head_pair = head_flight_out_valid && head_rsp_out_valid;
  assign head_cq_in_range = head_rsp_out.valid && head_rsp_out.cq_gq < GQ_W'(NUM_QUEUES);
  assign append_in_valid = head_pair && head_cq_in_range;
  assign head_pair_ready = head_pair && (head_cq_in_range ? append_in_ready : head_absent_ready);

  assign append_in = '{
          tag: head_flight_out.tag,
          fn: head_flight_out.fn,
          cq: head_rsp_out.cq_gq,
          sq_head: head_rsp_out.head
      };

  // Register the append ahead of the list tail lookup
  mbo_skid #(
      .WIDTH($bits(append_t))
  ) u_append_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (append_in_valid),
      .in_ready (append_in_ready),
      .in_data  (append_in),
      .out_valid(append_out_valid),
      .out_ready(append_out_ready),
      .out_data (append_out)
  );

  retire_t head_absent_in;
  logic    head_absent_out_valid;
  logic    head_absent_out_ready;
  retire_t head_absent_out;

  assign head_stale = ctrl_all_fn_state[head_flight_out.fn].disabling ||
      ctrl_all_fn_state[head_flight_out.fn].epoch != head_flight_out.epoch;

  assign head_absent_in = '{
          kind: head_stale ? RETIRE_STALE : RETIRE_ABSENT,
          tag: head_flight_out.tag,
          qid: head_flight_out.qid,
          cqe: '{fn: head_flight_out.fn, cq_gq: head_rsp_out.cq_gq, vector: '0, ien: 1'b0}
      };

  mbo_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_absent_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_pair && !head_cq_in_range),
      .in_ready (head_absent_ready),
      .in_data  (head_absent_in),
      .out_valid(head_absent_out_valid),
      .out_ready(head_absent_out_ready),
      .out_data (head_absent_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic    early_out_valid;
  logic    early_out_ready;
  retire_t early_out;

  mbo_fifo #(
      .WIDTH($bits(retire_t)),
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

  // ------------------------------------------------------------------
  // Data error flags
  // ------------------------------------------------------------------

  logic                           free_fire;
  logic          [     TAG_W-1:0] free_tag;
  logic          [DERR_PORTS-1:0] derr_in_valid;
  mbo_data_err_t [DERR_PORTS-1:0] derr_in;
  logic          [DERR_PORTS-1:0] derr_valid_s1;
  mbo_data_err_t [DERR_PORTS-1:0] derr_s1;
  logic                           free_valid_s1;
  logic          [     TAG_W-1:0] free_tag_s1;
  logic          [ HIGH_TAGS-1:0] list_high_s1        [DERR_PORTS];
  logic          [ HIGH_TAGS-1:0] transfer_high_s1    [DERR_PORTS];
  logic          [  LOW_TAGS-1:0] set_low_s1          [DERR_PORTS];
  logic          [ HIGH_TAGS-1:0] free_high_s1;
  logic          [  LOW_TAGS-1:0] free_low_s1;
  logic          [      TAGS-1:0] derr_list;
  logic          [      TAGS-1:0] derr_transfer;
  logic          [     TAG_W-1:0] derr_query_tag;
  logic                           derr_query_list;
  logic                           derr_query_transfer;

  assign cpl_walk_derr_ready = 1'b1;
  assign cpl_rd_derr_ready   = 1'b1;
  assign cpl_wr_derr_ready   = 1'b1;

  assign derr_in_valid       = {wr_cpl_derr_valid, rd_cpl_derr_valid, walk_cpl_derr_valid};
  assign derr_in             = {wr_cpl_derr, rd_cpl_derr, walk_cpl_derr};

  // Register the reports and the free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_valid_s1 <= '0;
      derr_s1       <= '0;
      free_valid_s1 <= 1'b0;
      free_tag_s1   <= '0;
    end else begin
      derr_valid_s1 <= derr_in_valid;
      for (int p = 0; p < DERR_PORTS; p++) begin
        if (derr_in_valid[p]) begin
          derr_s1[p] <= derr_in[p];
        end
      end
      free_valid_s1 <= free_fire;
      if (free_fire) begin
        free_tag_s1 <= free_tag;
      end
    end
  end

  // Decode each registered tag into a row and a column
  always_comb begin
    for (int p = 0; p < DERR_PORTS; p++) begin
      set_low_s1[p] = LOW_TAGS'(1) << derr_s1[p].tag[LOW_W-1:0];
      for (int h = 0; h < HIGH_TAGS; h++) begin
        list_high_s1[p][h] = derr_valid_s1[p] && derr_s1[p].kind == DERR_LIST &&
            derr_s1[p].tag[TAG_W-1:LOW_W] == HIGH_W'(h);
        transfer_high_s1[p][h] = derr_valid_s1[p] && derr_s1[p].kind == DERR_TRANSFER &&
            derr_s1[p].tag[TAG_W-1:LOW_W] == HIGH_W'(h);
      end
    end
    free_low_s1 = LOW_TAGS'(1) << free_tag_s1[LOW_W-1:0];
    for (int h = 0; h < HIGH_TAGS; h++) begin
      free_high_s1[h] = free_valid_s1 && free_tag_s1[TAG_W-1:LOW_W] == HIGH_W'(h);
    end
  end

  // Set from any reporter, clear when the tag goes back to its pool
  // A clear in the same cycle as a set of one tag wins, as the tag is already free.
  for (genvar h = 0; h < HIGH_TAGS; h++) begin : g_row
    for (genvar l = 0; l < LOW_TAGS; l++) begin : g_column
      if (h * LOW_TAGS + l < TAGS) begin : g_flag
        logic list_set;
        logic transfer_set;
        logic clear;

        always_comb begin
          list_set     = 1'b0;
          transfer_set = 1'b0;
          for (int p = 0; p < DERR_PORTS; p++) begin
            list_set     = list_set || (list_high_s1[p][h] && set_low_s1[p][l]);
            transfer_set = transfer_set || (transfer_high_s1[p][h] && set_low_s1[p][l]);
          end
        end

        assign clear = free_high_s1[h] && free_low_s1[l];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            derr_list[h*LOW_TAGS+l]     <= 1'b0;
            derr_transfer[h*LOW_TAGS+l] <= 1'b0;
          end else begin
            if (clear || list_set) begin
              derr_list[h*LOW_TAGS+l] <= !clear;
            end
            if (clear || transfer_set) begin
              derr_transfer[h*LOW_TAGS+l] <= !clear;
            end
          end
        end
      end
    end
  end

  // Answer a query from the flags and the registered updates
  // The bypass lets a report seen up to the cycle before the query reach the CQE.
  always_comb begin
    derr_query_list     = derr_list[derr_query_tag];
    derr_query_transfer = derr_transfer[derr_query_tag];
    for (int p = 0; p < DERR_PORTS; p++) begin
      if (derr_valid_s1[p] && derr_s1[p].tag == derr_query_tag) begin
        if (derr_s1[p].kind == DERR_LIST) begin
          derr_query_list = 1'b1;
        end
        if (derr_s1[p].kind == DERR_TRANSFER) begin
          derr_query_transfer = 1'b1;
        end
      end
    end
    if (free_valid_s1 && free_tag_s1 == derr_query_tag) begin
      derr_query_list     = 1'b0;
      derr_query_transfer = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // CQ lists, posting and CQE writes
  // ------------------------------------------------------------------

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
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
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
      .derr_query_tag           (derr_query_tag),
      .derr_query_list          (derr_query_list),
      .derr_query_transfer      (derr_query_transfer),
      .cpl_qctx_post_valid      (cpl_qctx_post_valid),
      .qctx_cpl_post_ready      (qctx_cpl_post_ready),
      .cpl_qctx_post_gq         (cpl_qctx_post_gq),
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

  // ------------------------------------------------------------------
  // Retire: free the tag, report the CQE and the error
  // ------------------------------------------------------------------

  retire_t retire_q;
  logic    retire_valid_q;
  logic    free_todo;
  logic    intr_todo;
  logic    err_todo;
  logic    intr_fire;
  logic    intr_skip;
  logic    err_fire;
  logic    retire_load;
  retire_t retire_next;
  logic    retire_next_valid;

  assign free_fire = cpl_parse_free_valid && parse_cpl_free_ready;
  assign free_tag = retire_q.tag;
  assign intr_fire = cpl_intr_cqe_valid && intr_cpl_cqe_ready;
  assign err_fire = cpl_err_valid && err_cpl_ready;

  // Hand no CQE to the interrupt block while its function is disabling
  assign intr_skip = ctrl_all_fn_state[retire_q.cqe.fn].disabling;

  assign retire_load = !retire_valid_q || ((!free_todo || free_fire) &&
      (!intr_todo || intr_fire || intr_skip) && (!err_todo || err_fire));

  // Take CQE retires first, they hold host write IDs
  always_comb begin
    retire_next_valid      = 1'b1;
    cq_retire_ready        = 1'b0;
    head_absent_out_ready  = 1'b0;
    closed_stale_out_ready = 1'b0;
    early_out_ready        = 1'b0;
    retire_next            = early_out;
    if (cq_retire_valid) begin
      cq_retire_ready = retire_load;
      retire_next = '{
          kind:
          cq_retire_stale
          ?
          RETIRE_STALE
          : (
          cq_retire_absent ? RETIRE_ABSENT : (cq_retire_error ? RETIRE_CQE_ERR : RETIRE_CQE)
          ),
          tag: cq_retire_tag,
          qid: cq_retire_qid,
          cqe: cq_retire_cqe
      };
    end else if (head_absent_out_valid) begin
      head_absent_out_ready = retire_load;
      retire_next           = head_absent_out;
    end else if (closed_stale_out_valid) begin
      closed_stale_out_ready = retire_load;
      retire_next            = closed_stale_out;
    end else if (early_out_valid) begin
      early_out_ready = retire_load;
    end else begin
      retire_next_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_q       <= '0;
      free_todo      <= 1'b0;
      intr_todo      <= 1'b0;
      err_todo       <= 1'b0;
    end else if (retire_load) begin
      retire_valid_q <= retire_next_valid;
      retire_q <= retire_next;
      free_todo <= retire_next_valid && retire_next.kind != RETIRE_TAG;
      intr_todo      <= retire_next_valid &&
          (retire_next.kind == RETIRE_CQE || retire_next.kind == RETIRE_CQE_ERR);
      err_todo <= retire_next_valid && retire_next.kind != RETIRE_CQE;
    end else begin
      if (free_fire) begin
        free_todo <= 1'b0;
      end
      if (intr_fire) begin
        intr_todo <= 1'b0;
      end
      if (err_fire) begin
        err_todo <= 1'b0;
      end
    end
  end

  assign cpl_parse_free_valid   = retire_valid_q && free_todo;
  assign cpl_parse_free_tag     = retire_q.tag;
  assign cpl_arb_tag_free_valid = free_fire;
  assign cpl_arb_tag_free       = '{tag: retire_q.tag, fn: retire_q.cqe.fn};

  assign cpl_intr_cqe_valid     = retire_valid_q && intr_todo && !intr_skip;
  assign cpl_intr_cqe           = retire_q.cqe;

  // Build the error record of the retire
  always_comb begin
    cpl_err_valid = retire_valid_q && err_todo;
    cpl_err_record = '0;
    cpl_err_record.fn = retire_q.cqe.fn;
    cpl_err_record.qid = retire_q.qid;
    cpl_err_record.info = 32'(retire_q.tag);
    case (retire_q.kind)
      RETIRE_TAG: begin
        cpl_err_record.code = ERR_CPL_TAG;
        cpl_err_record.fn   = '0;
        cpl_err_record.qid  = '0;
      end
      RETIRE_STALE: begin
        cpl_err_record.code = ERR_CPL_STALE;
        cpl_err_record.tag  = retire_q.tag;
      end
      RETIRE_ABSENT: begin
        cpl_err_record.code = ERR_CPL_CQ_ABSENT;
        cpl_err_record.tag  = retire_q.tag;
      end
      default: begin
        cpl_err_record.code      = ERR_CQE_WRITE;
        cpl_err_record.tag       = retire_q.tag;
        cpl_err_record.tag_valid = 1'b1;
      end
    endcase
  end

  // ------------------------------------------------------------------
  // Function idle
  // ------------------------------------------------------------------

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
        freed   = free_fire && retire_q.cqe.fn == FN_W'(f);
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
