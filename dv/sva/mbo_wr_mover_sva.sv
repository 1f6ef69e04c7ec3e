// Write mover checker

module mbo_wr_mover_sva
  import mbo_pkg::*;
#(
    parameter int CONTEXTS   = 8,
    parameter int RING_BEATS = 64,
    parameter int RING_W     = $clog2(RING_BEATS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               walk_wr_rsp_valid,
    input logic                               walk_wait,
    input logic                               wr_hport_aw_valid,
    input mbo_ax_t                            wr_hport_aw,
    input logic                               wr_hport_w_valid,
    input mbo_w_t                             wr_hport_w,
    input logic                               hport_wr_b_valid,
    input mbo_b_t                             hport_wr_b,
    input logic    [ID_WR_NUM-1:0]            id_busy,
    input logic    [ CONTEXTS-1:0]            ctx_valid_bits,
    input logic    [ CONTEXTS-1:0][TAG_W-1:0] ctx_tag_bits,
    input logic    [ CONTEXTS-1:0][ RING_W:0] ctx_used,
    input logic                               wr_cpl_drain_done_valid,
    input mbo_tag_t                           wr_cpl_drain_done,
    input logic                               wr_err_valid,
    input logic                               err_wr_ready,
    input mbo_err_rec_t                       wr_err_record,
    input logic                               err_wr_taken_valid,
    input mbo_err_rec_t                       err_wr_taken,
    input logic                               record_write_valid,
    input logic    [    TAG_W-1:0]            record_write_tag,
    input logic                               record_excess_valid,
    input logic    [    TAG_W-1:0]            record_excess_tag
);

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int LINE_BYTES = HBEAT_BYTES;

  logic [HADDR_W-1:0] aw_block_end;

  assign aw_block_end = {55'd0, wr_hport_aw.addr[8:0]} - {59'd0, wr_hport_aw.addr[4:0]} +
      LINE_BYTES * (64'(wr_hport_aw.len) + 1);

  // Walker replies only to an outstanding request
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wr_rsp_valid |-> walk_wait)
  else $error("walker response without a request");

  // Bursts stay inside one 512-byte block with fixed size and ID range
  a_aw_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_hport_aw_valid |-> aw_block_end <= 64'(CHUNK_BYTES))
  else
    $error("write burst at %h len %0d crosses a 512-byte block", wr_hport_aw.addr, wr_hport_aw.len);

  a_aw_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_hport_aw_valid |-> wr_hport_aw.id < HID_W'(ID_WR_BASE + ID_WR_NUM))
  else $error("write ID %0d outside the write mover range", wr_hport_aw.id);

  // Write responses belong to busy IDs
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      hport_wr_b_valid |-> hport_wr_b.id < HID_W'(ID_WR_NUM) && id_busy[hport_wr_b.id])
  else $error("B for idle write ID %0d", hport_wr_b.id);

  // Ring occupancy and one context per tag
  logic ring_over;
  logic tag_twice;

  always_comb begin
    ring_over = 1'b0;
    tag_twice = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_valid_bits[c] && 32'(ctx_used[c]) > RING_BEATS) ring_over = 1'b1;
      for (int j = 0; j < c; j++) begin
        if (ctx_valid_bits[c] && ctx_valid_bits[j] && ctx_tag_bits[c] == ctx_tag_bits[j]) begin
          tag_twice = 1'b1;
        end
      end
    end
  end

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_over)
  else $error("context ring overfilled");

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_twice)
  else $error("two open contexts hold one tag");

  // Masked lanes carry zero
  logic [HDATA_W-1:0] strobe_bits;

  always_comb begin
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      strobe_bits[8*lane+:8] = {8{wr_hport_w.strb[lane]}};
    end
  end

  a_w_masked_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_hport_w_valid |-> (wr_hport_w.data & ~strobe_bits) == '0)
  else $error("W beat carries data in masked lanes");

  a_w_strobe_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hport_w_valid |-> wr_hport_w.strb != '0)
  else $error("W beat without strobes");

  // Control fields are known when valid
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hport_aw_valid |-> !$isunknown(
      wr_hport_aw
  ))
  else $error("AW fields unknown");

  a_w_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hport_w_valid |-> !$isunknown(
      wr_hport_w.last
  ))
  else $error("WLAST unknown");

  a_b_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) hport_wr_b_valid |-> !$isunknown(
      hport_wr_b.resp
  ))
  else $error("BRESP unknown");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_cpl_drain_done_valid))
  else $error("drain done unknown");

  // Answer a drain only after the port has taken every record of its tag
  // The CQE follows the answer, and a record taken after it could name a later command.
  localparam int TAG_SPACE = 1 << TAG_W;

  logic [7:0] records_out [TAG_SPACE];
  logic       taken_tagged;
  logic       sent_tagged;

  assign taken_tagged = err_wr_taken_valid && err_wr_taken.tag_valid;
  assign sent_tagged  = wr_err_valid && err_wr_ready && wr_err_record.tag_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TAG_SPACE; t++) begin
        records_out[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TAG_SPACE; t++) begin
        records_out[t] <= records_out[t] +
            8'(sent_tagged && wr_err_record.tag == TAG_W'(t)) -
            8'(taken_tagged && err_wr_taken.tag == TAG_W'(t));
      end
    end
  end

  a_taken_known :
  assert property (@(posedge clk) disable iff (!rst_n) taken_tagged |->
      records_out[err_wr_taken.tag] != 8'd0)
  else $error("error port took a write mover record of tag %0d that was not sent",
              err_wr_taken.tag);

  a_close_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_drain_done_valid |->
      records_out[wr_cpl_drain_done.tag] == 8'd0 &&
      !(wr_err_valid && wr_err_record.tag_valid && wr_err_record.tag == wr_cpl_drain_done.tag))
  else $error("drain of tag %0d answered before the port took its record", wr_cpl_drain_done.tag);

  // Answer a drain only after the port has taken every record made for its tag
  // This counts from the record made inside the mover, so a record still in the queues or the
  // merge at the answer is caught too.
  logic [7:0] records_made[TAG_SPACE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TAG_SPACE; t++) begin
        records_made[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TAG_SPACE; t++) begin
        records_made[t] <= records_made[t] +
            8'(record_write_valid && record_write_tag == TAG_W'(t)) +
            8'(record_excess_valid && record_excess_tag == TAG_W'(t)) -
            8'(taken_tagged && err_wr_taken.tag == TAG_W'(t));
      end
    end
  end

  a_taken_made :
  assert property (@(posedge clk) disable iff (!rst_n) taken_tagged |->
      records_made[err_wr_taken.tag] != 8'd0)
  else $error("error port took a record of tag %0d that the write mover did not make",
              err_wr_taken.tag);

  a_drain_after_made :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_drain_done_valid |->
      records_made[wr_cpl_drain_done.tag] == 8'd0 &&
      !(record_write_valid && record_write_tag == wr_cpl_drain_done.tag) &&
      !(record_excess_valid && record_excess_tag == wr_cpl_drain_done.tag))
  else $error("drain of tag %0d answered with %0d of its records not taken",
              wr_cpl_drain_done.tag, records_made[wr_cpl_drain_done.tag]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
