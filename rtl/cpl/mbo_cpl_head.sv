// Completion engine SQ head read

module mbo_cpl_head
  import mbo_pkg::*;
  import mbo_cpl_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // Closed tags
    input  logic     close_head_valid,
    output logic     head_close_ready,
    input  mbo_tag_t close_head_tag,

    // Context RAM read, shared with the CQ side
    input  logic                     cq_ctx_read,
    output logic                     head_ctx_read,
    output logic         [TAG_W-1:0] head_ctx_read_tag,
    // The head read needs only the routing fields of the context.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mbo_cpl_ctx_t             ctx_head_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue context store
    output logic                     cpl_qctx_head_valid,
    input  logic                     qctx_cpl_head_ready,
    output logic          [GQ_W-1:0] cpl_qctx_head_gq,
    input  logic                     qctx_cpl_head_rsp_valid,
    input  mbo_head_rsp_t            qctx_cpl_head_rsp,

    // Completions ready for their CQ
    output logic            head_cq_append_valid,
    input  logic            cq_head_append_ready,
    output mbo_cpl_append_t head_cq_append,

    // Completions retired without a CQE
    output logic            head_retire_absent_valid,
    input  logic            retire_head_absent_ready,
    output mbo_cpl_retire_t head_retire_absent,
    output logic            head_retire_stale_valid,
    input  logic            retire_head_stale_ready,
    output mbo_cpl_retire_t head_retire_stale
);

  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int RETIRE_DEPTH = 4;
  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);

  logic                                   head_valid_s1;
  logic              [         TAG_W-1:0] head_tag_s1;
  logic              [  HEAD_COUNT_W-1:0] head_wait_count;
  logic                                   head_wait_out_valid;
  mbo_cpl_head_req_t                      head_wait_out;
  mbo_cpl_head_req_t                      head_wait_in;
  logic                                   head_fire;
  logic                                   head_flight_in_ready;
  logic                                   head_flight_out_valid;
  logic                                   head_pair_ready;
  // The SQ index is spent once the read is issued.
  /* verilator lint_off UNUSEDSIGNAL */
  mbo_cpl_head_req_t                      head_flight_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   head_stale;
  logic                                   head_rsp_out_valid;
  // Only the SQ head of the reply is used.
  /* verilator lint_off UNUSEDSIGNAL */
  mbo_head_rsp_t                          head_rsp_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   head_pair;
  logic                                   head_cq_in_range;
  logic                                   append_in_valid;
  logic                                   append_in_ready;
  mbo_cpl_append_t                        append_in;
  logic                                   head_absent_ready;

  mbo_cpl_retire_t                        closed_stale_in;
  logic                                   closed_stale;
  logic              [RETIRE_COUNT_W-1:0] closed_stale_count;

  // Read the context when the CQ side leaves the RAM port free
  // Both the head read queue and the stale queue keep room, because the context read
  // decides which of them the completion takes.
  assign head_ctx_read = close_head_valid && !cq_ctx_read &&
      (head_wait_count + HEAD_COUNT_W'(head_valid_s1)) < HEAD_COUNT_W'(HEAD_DEPTH) &&
      (closed_stale_count + RETIRE_COUNT_W'(head_valid_s1)) < RETIRE_COUNT_W'(RETIRE_DEPTH);
  assign head_ctx_read_tag = close_head_tag.tag;
  assign head_close_ready = head_ctx_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_s1 <= 1'b0;
      head_tag_s1   <= '0;
    end else begin
      head_valid_s1 <= head_ctx_read;
      if (head_ctx_read) begin
        head_tag_s1 <= close_head_tag.tag;
      end
    end
  end

  assign head_wait_in = '{
          tag: head_tag_s1,
          fn: ctx_head_rdata.fn,
          epoch: ctx_head_rdata.epoch,
          gq: global_queue(ctx_head_rdata.fn, ctx_head_rdata.qid, QUEUES_PER_FUNC),
          qid: ctx_head_rdata.qid,
          cq: ctx_head_rdata.cq
      };

  // Retire a stale completion after its close, without a head read
  assign closed_stale = ctx_head_rdata.stale || ctrl_all_fn_state[ctx_head_rdata.fn].disabling ||
      ctrl_all_fn_state[ctx_head_rdata.fn].epoch != ctx_head_rdata.epoch;

  assign closed_stale_in = '{
          kind: RETIRE_STALE,
          tag: head_tag_s1,
          qid: ctx_head_rdata.qid,
          cqe: '{fn: ctx_head_rdata.fn, cq_gq: '0, vector: '0, ien: 1'b0}
      };

  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_closed_stale_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid_s1 && closed_stale),
      /* verilator lint_off PINCONNECTEMPTY */  // the read credit keeps room
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (closed_stale_in),
      .out_valid(head_retire_stale_valid),
      .out_ready(retire_head_stale_ready),
      .out_data (head_retire_stale),
      .count    (closed_stale_count)
  );

  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_head_req_t)),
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
      .WIDTH($bits(mbo_cpl_head_req_t)),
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

  // Queue the completion on the CQ bound at parse
  // The SQ may be gone or made again by now, so its context gives only the SQ head, which a
  // deleted SQ keeps until it is created again. A CQ deleted since the parse is found by its
  // generation at the post.
  assign head_pair = head_flight_out_valid && head_rsp_out_valid;
  assign head_cq_in_range = head_flight_out.cq < GQ_W'(NUM_QUEUES);
  assign append_in_valid = head_pair && head_cq_in_range;
  assign head_pair_ready = head_pair && (head_cq_in_range ? append_in_ready : head_absent_ready);

  assign append_in = '{
          tag: head_flight_out.tag,
          fn: head_flight_out.fn,
          cq: head_flight_out.cq,
          sq_head: head_rsp_out.head
      };

  // Register the append ahead of the list tail lookup
  mbo_skid #(
      .WIDTH($bits(mbo_cpl_append_t))
  ) u_append_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (append_in_valid),
      .in_ready (append_in_ready),
      .in_data  (append_in),
      .out_valid(head_cq_append_valid),
      .out_ready(cq_head_append_ready),
      .out_data (head_cq_append)
  );

  mbo_cpl_retire_t head_absent_in;

  assign head_stale = ctrl_all_fn_state[head_flight_out.fn].disabling ||
      ctrl_all_fn_state[head_flight_out.fn].epoch != head_flight_out.epoch;

  assign head_absent_in = '{
          kind: head_stale ? RETIRE_STALE : RETIRE_ABSENT,
          tag: head_flight_out.tag,
          qid: head_flight_out.qid,
          cqe: '{fn: head_flight_out.fn, cq_gq: head_flight_out.cq, vector: '0, ien: 1'b0}
      };

  mbo_fifo #(
      .WIDTH($bits(mbo_cpl_retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_absent_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_pair && !head_cq_in_range),
      .in_ready (head_absent_ready),
      .in_data  (head_absent_in),
      .out_valid(head_retire_absent_valid),
      .out_ready(retire_head_absent_ready),
      .out_data (head_retire_absent),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
