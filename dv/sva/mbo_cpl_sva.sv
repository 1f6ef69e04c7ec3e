// Completion engine checker

module mbo_cpl_sva
  import mbo_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                cpl_parse_free_valid,
    input logic                parse_cpl_free_ready,
    input logic    [TAG_W-1:0] cpl_parse_free_tag,
    input logic                cpl_arb_tag_free_valid,
    input logic                cpl_hport_aw_valid,
    input mbo_ax_t             cpl_hport_aw,
    input logic                cpl_hport_w_valid,
    input mbo_w_t              cpl_hport_w,
    input logic                hport_cpl_b_valid,
    input mbo_b_t              hport_cpl_b,
    input logic                claim_rsp_push,
    input logic                claim_rsp_room,
    input logic                claim_rsp_flight,
    input logic                done_push,
    input logic                done_room,
    input logic                closed_push,
    input logic                closed_room,
    input logic                head_rsp_push,
    input logic                head_rsp_room,
    input logic                post_rsp_push,
    input logic                post_rsp_room,
    input logic                pop_start,
    input logic    [TAG_W-1:0] pop_start_tag,
    input logic    [TAG_W-1:0] pop_head_tag,
    input logic                derr_query_valid,
    input logic    [TAG_W-1:0] derr_query_tag,
    input logic                derr_answer_list,
    input logic                derr_answer_transfer,
    input logic                walk_cpl_derr_valid,
    input logic    [TAG_W-1:0] walk_cpl_derr_tag,
    input logic    [      1:0] walk_cpl_derr_kind,
    input logic                rd_cpl_derr_valid,
    input logic    [TAG_W-1:0] rd_cpl_derr_tag,
    input logic    [      1:0] rd_cpl_derr_kind,
    input logic                wr_cpl_derr_valid,
    input logic    [TAG_W-1:0] wr_cpl_derr_tag,
    input logic    [      1:0] wr_cpl_derr_kind
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Replies without a ready always find room
  a_claim_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) claim_rsp_push |-> claim_rsp_room)
  else $error("claim reply queue overflow");

  a_claim_rsp_flight :
  assert property (@(posedge clk) disable iff (!rst_n) claim_rsp_push |-> claim_rsp_flight)
  else $error("claim reply without a claim in flight");

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_room)
  else $error("drain done queue overflow");

  a_closed_room :
  assert property (@(posedge clk) disable iff (!rst_n) closed_push |-> closed_room)
  else $error("close done queue overflow");

  a_head_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_rsp_push |-> head_rsp_room)
  else $error("head reply queue overflow");

  a_post_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) post_rsp_push |-> post_rsp_room)
  else $error("post reply queue overflow");

  // A pop takes the list head that was read at the pick
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_start |-> pop_start_tag == pop_head_tag)
  else $error("popped tag is not the list head");

  // Data errors of a tag arrive before its flags are read for the CQE
  // A tag counts as read from its first query to its free, so a report in the query cycle or
  // after it, up to and including the free, is late. A query repeats for a CQE that found its CQ
  // full, and the mark stays from the first one.
  localparam int TAG_SPACE = 1 << TAG_W;

  logic [TAG_SPACE-1:0] tag_queried;
  logic                 free_take;

  assign free_take = cpl_parse_free_valid && parse_cpl_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_queried <= '0;
    end else begin
      if (free_take) begin
        tag_queried[cpl_parse_free_tag] <= 1'b0;
      end
      if (derr_query_valid) begin
        tag_queried[derr_query_tag] <= 1'b1;
      end
    end
  end

  function automatic logic report_late(input logic [TAG_SPACE-1:0] queried, input logic query_valid,
                                       input logic [TAG_W-1:0] query_tag,
                                       input logic [TAG_W-1:0] tag);
    return queried[tag] || (query_valid && query_tag == tag);
  endfunction

  logic walk_late;
  logic rd_late;
  logic wr_late;

  assign walk_late = report_late(tag_queried, derr_query_valid, derr_query_tag, walk_cpl_derr_tag);
  assign rd_late   = report_late(tag_queried, derr_query_valid, derr_query_tag, rd_cpl_derr_tag);
  assign wr_late   = report_late(tag_queried, derr_query_valid, derr_query_tag, wr_cpl_derr_tag);

  a_derr_walk_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cpl_derr_valid |-> !walk_late)
  else $error("walker data error for tag %0d after its CQE status was read", walk_cpl_derr_tag);

  a_derr_rd_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cpl_derr_valid |-> !rd_late)
  else $error("read mover data error for tag %0d after its CQE status was read", rd_cpl_derr_tag);

  a_derr_wr_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_derr_valid |-> !wr_late)
  else $error("write mover data error for tag %0d after its CQE status was read", wr_cpl_derr_tag);

  // Data error answer against a model of the reports and frees
  // The answer of a query, registered a cycle later, must hold every report and free seen up to
  // the cycle before the query, and a free beats a report of the same cycle.
  logic [TAG_SPACE-1:0] model_list;
  logic [TAG_SPACE-1:0] model_transfer;
  logic [          2:0] report_valid;
  logic [    TAG_W-1:0] report_tag     [3];
  logic [          1:0] report_kind    [3];
  logic                 expect_valid;
  logic                 expect_list;
  logic                 expect_transfer;

  assign report_valid = {wr_cpl_derr_valid, rd_cpl_derr_valid, walk_cpl_derr_valid};
  assign report_tag   = '{walk_cpl_derr_tag, rd_cpl_derr_tag, wr_cpl_derr_tag};
  assign report_kind  = '{walk_cpl_derr_kind, rd_cpl_derr_kind, wr_cpl_derr_kind};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_list     <= '0;
      model_transfer <= '0;
    end else begin
      for (int p = 0; p < 3; p++) begin
        if (report_valid[p] && report_kind[p] == DERR_LIST) begin
          model_list[report_tag[p]] <= 1'b1;
        end
        if (report_valid[p] && report_kind[p] == DERR_TRANSFER) begin
          model_transfer[report_tag[p]] <= 1'b1;
        end
      end
      if (cpl_arb_tag_free_valid) begin
        model_list[cpl_parse_free_tag]     <= 1'b0;
        model_transfer[cpl_parse_free_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid    <= 1'b0;
      expect_list     <= 1'b0;
      expect_transfer <= 1'b0;
    end else begin
      expect_valid    <= derr_query_valid;
      expect_list     <= model_list[derr_query_tag];
      expect_transfer <= model_transfer[derr_query_tag];
    end
  end

  a_derr_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid |-> derr_answer_list == expect_list && derr_answer_transfer == expect_transfer)
  else $error("data error answer list %0b transfer %0b, model %0b %0b", derr_answer_list,
              derr_answer_transfer, expect_list, expect_transfer);

  // Pool free goes with the table free
  a_free_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_arb_tag_free_valid == (cpl_parse_free_valid && parse_cpl_free_ready))
  else $error("pool free without table free");

  // CQE writes are single beats of 16 aligned bytes
  a_cqe_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_hport_aw_valid |-> cpl_hport_aw.len == '0 && cpl_hport_aw.addr[3:0] == '0 &&
      cpl_hport_aw.id >= HID_W'(ID_CPL_BASE) && cpl_hport_aw.id < HID_W'(ID_CPL_BASE + ID_CPL_NUM))
  else $error("malformed CQE write address");

  a_cqe_w_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_hport_w_valid |-> cpl_hport_w.last &&
      (cpl_hport_w.strb == {16'h0000, 16'hFFFF} || cpl_hport_w.strb == {16'hFFFF, 16'h0000}))
  else $error("malformed CQE write data");

  // Fields are known when valid
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_hport_aw_valid |-> !$isunknown(
      cpl_hport_aw
  ))
  else $error("CQE AW fields unknown");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_hport_w_valid |-> !$isunknown(
      cpl_hport_w
  ))
  else $error("CQE W beat unknown");

  a_b_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) hport_cpl_b_valid |-> !$isunknown(
      hport_cpl_b.resp
  ))
  else $error("BRESP unknown");

  a_b_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hport_cpl_b_valid |-> hport_cpl_b.id >= HID_W'(ID_CPL_BASE) &&
      hport_cpl_b.id < HID_W'(ID_CPL_BASE + ID_CPL_NUM))
  else $error("B outside the CQE ID range");

  /* verilator lint_on SYNCASYNCNET */

endmodule
