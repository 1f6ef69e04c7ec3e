// Completion engine checker

module mbo_cpl_sva
  import mbo_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    cpl_parse_free_valid,
    input logic    parse_cpl_free_ready,
    input logic    cpl_arb_tag_free_valid,
    input logic    cpl_hport_aw_valid,
    input mbo_ax_t cpl_hport_aw,
    input logic    cpl_hport_w_valid,
    input mbo_w_t  cpl_hport_w,
    input logic    hport_cpl_b_valid,
    input mbo_b_t  hport_cpl_b,
    input logic    claim_rsp_push,
    input logic    claim_rsp_room,
    input logic    done_push,
    input logic    done_room,
    input logic    closed_push,
    input logic    closed_room,
    input logic    head_rsp_push,
    input logic    head_rsp_room,
    input logic    post_rsp_push,
    input logic    post_rsp_room
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Replies without a ready always find room
  a_claim_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) claim_rsp_push |-> claim_rsp_room)
  else $error("claim reply queue overflow");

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
