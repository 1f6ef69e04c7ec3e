// Host read mover checker

// Waive unused bits of the port payloads. The checker takes whole structs and reads the fields
// it needs.
/* verilator lint_off UNUSEDSIGNAL */
module mbo_rd_mover_sva
  import mbo_pkg::*;
#(
    parameter int SLOTS = ID_RD_NUM,
    parameter int TAGS  = NUM_TAGS_MAX
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           parse_rd_release_valid,
    input logic                           rd_parse_release_ready,
    input mbo_h2d_release_t               parse_rd_release,
    input logic                           rd_walk_req_valid,
    input logic                           walk_rd_req_ready,
    input mbo_chunk_req_t                 rd_walk_req,
    input logic                           walk_rd_rsp_valid,
    input mbo_chunk_rsp_t                 walk_rd_rsp,
    input logic                           rd_hport_ar_valid,
    input logic                           hport_rd_ar_ready,
    input mbo_ax_t                        rd_hport_ar,
    input logic                           hport_rd_r_valid,
    input mbo_r_t                         hport_rd_r,
    input logic                           h2d_tvalid,
    input logic                           h2d_tready,
    input logic             [HDATA_W-1:0] h2d_tdata,
    input logic             [HSTRB_W-1:0] h2d_tkeep,
    input logic                           h2d_tlast,
    input logic             [  TAG_W-1:0] h2d_tid,
    input logic                           h2d_tuser,
    input logic                           cpl_rd_close_valid,
    input logic                           rd_cpl_close_ready,
    input mbo_tag_t                       cpl_rd_close,
    input logic                           rd_cpl_close_done_valid,
    input mbo_tag_t                       rd_cpl_close_done,
    input logic                           rd_cpl_derr_valid,
    input logic                           cpl_rd_derr_ready,
    input mbo_data_err_t                  rd_cpl_derr,
    input logic                           rd_err_valid,
    input logic                           err_rd_ready,
    input mbo_err_rec_t                   rd_err_record,
    input logic                           err_rd_taken_valid,
    input mbo_tag_t                       err_rd_taken
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int SLOT_BEATS = CHUNK_BYTES / HBEAT_BYTES;

  logic [HSTRB_W:0] keep_plus_one;

  assign keep_plus_one = {1'b0, h2d_tkeep} + 1'b1;

  // Check the handshakes
  mbo_vr_sva #(
      .WIDTH($bits(mbo_h2d_release_t))
  ) u_release_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(parse_rd_release_valid),
      .ready(rd_parse_release_ready),
      .data (parse_rd_release)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_chunk_req_t))
  ) u_req_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_walk_req_valid),
      .ready(walk_rd_req_ready),
      .data (rd_walk_req)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_ax_t))
  ) u_ar_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_hport_ar_valid),
      .ready(hport_rd_ar_ready),
      .data (rd_hport_ar)
  );

  mbo_vr_sva #(
      .WIDTH(HDATA_W + HSTRB_W + 1 + TAG_W + 1)
  ) u_h2d_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(h2d_tvalid),
      .ready(h2d_tready),
      .data ({h2d_tdata, h2d_tkeep, h2d_tlast, h2d_tid, h2d_tuser})
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_tag_t))
  ) u_close_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cpl_rd_close_valid),
      .ready(rd_cpl_close_ready),
      .data (cpl_rd_close)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_data_err_t))
  ) u_derr_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_cpl_derr_valid),
      .ready(cpl_rd_derr_ready),
      .data (rd_cpl_derr)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_err_rec_t))
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_err_valid),
      .ready(err_rd_ready),
      .data (rd_err_record)
  );

  // Check the reads
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hport_ar_valid |->
      rd_hport_ar.id < HID_W'(ID_RD_BASE + SLOTS) && rd_hport_ar.addr[4:0] == '0 &&
      32'(rd_hport_ar.addr[8:5]) + 32'(rd_hport_ar.len) < SLOT_BEATS)
  else
    $error(
        "read of %0d beats at %h leaves its 512-byte block", rd_hport_ar.len + 1, rd_hport_ar.addr
    );

  a_r_id_range :
  assume property (@(posedge clk) disable iff (!rst_n) hport_rd_r_valid |->
      hport_rd_r.id < HID_W'(ID_RD_BASE + SLOTS))
  else $error("read data for ID %0d outside the read mover range", hport_rd_r.id);

  // Check the stream beats
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid && !h2d_tlast |-> h2d_tkeep == '1)
  else $error("partial tkeep %h before the last beat", h2d_tkeep);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid |->
      h2d_tkeep != '0 && (keep_plus_one & {1'b0, h2d_tkeep}) == '0)
  else $error("tkeep %h is not a run of low bytes", h2d_tkeep);

  a_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid && h2d_tuser |-> h2d_tdata == '0)
  else $error("flagged beat carries data");

  // Ask no chunk for a tag between its close answer and its next release
  // A request then would be answered for the next command that reuses the tag.
  logic [NUM_TAGS_MAX-1:0] tag_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_closed <= '0;
    end else begin
      if (rd_cpl_close_done_valid) begin
        tag_closed[rd_cpl_close_done.tag] <= 1'b1;
      end
      if (parse_rd_release_valid && rd_parse_release_ready) begin
        tag_closed[parse_rd_release.tag] <= 1'b0;
      end
    end
  end

  a_no_request_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) rd_walk_req_valid |->
      !tag_closed[rd_walk_req.tag])
  else $error("chunk request for tag %0d after its close was answered", rd_walk_req.tag);

  // Answer a close only after its tag's release and last beat were accepted
  // The answer frees the tag, so a release or a beat still owed would later move data under a
  // free tag. A tag at or above TAGS has no busy state, and its close does not wait for beats.
  localparam int TAG_SPACE = 1 << TAG_W;
  localparam int CLOSE_DEPTH = 4;
  localparam int CLOSE_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);

  logic [    TAG_SPACE-1:0] release_offered;
  logic [    TAG_SPACE-1:0] release_taken;
  logic [    TAG_SPACE-1:0] beats_owed;
  logic [        TAG_W-1:0] close_accepted  [CLOSE_DEPTH];
  logic [  CLOSE_PTR_W-1:0] close_head;
  logic [CLOSE_COUNT_W-1:0] close_count;
  logic                     release_take;
  logic                     close_take;
  logic                     tlast_take;
  logic [        TAG_W-1:0] answer_tag;

  assign release_take = parse_rd_release_valid && rd_parse_release_ready;
  assign close_take   = cpl_rd_close_valid && rd_cpl_close_ready;
  assign tlast_take   = h2d_tvalid && h2d_tready && h2d_tlast;
  assign answer_tag   = rd_cpl_close_done.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_offered <= '0;
      release_taken   <= '0;
      beats_owed      <= '0;
      close_head      <= '0;
      close_count     <= '0;
    end else begin
      // Clear the closed tag's record, then apply this cycle's releases and beats
      if (rd_cpl_close_done_valid) begin
        release_offered[answer_tag] <= 1'b0;
        release_taken[answer_tag]   <= 1'b0;
      end
      if (tlast_take) begin
        beats_owed[h2d_tid] <= 1'b0;
      end
      if (parse_rd_release_valid) begin
        release_offered[parse_rd_release.tag] <= 1'b1;
      end
      if (release_take) begin
        release_taken[parse_rd_release.tag] <= 1'b1;
        if (parse_rd_release.length != '0) begin
          beats_owed[parse_rd_release.tag] <= 1'b1;
        end
      end

      // Queue the accepted closes in order
      close_head <= close_head + CLOSE_PTR_W'(rd_cpl_close_done_valid);
      close_count <= close_count + CLOSE_COUNT_W'(close_take) -
          CLOSE_COUNT_W'(rd_cpl_close_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (close_take) begin
      close_accepted[close_head+CLOSE_PTR_W'(close_count)] <= cpl_rd_close.tag;
    end
  end

  a_close_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cpl_close_done_valid |->
      close_count != '0 && close_accepted[close_head] == answer_tag)
  else $error("close answer for tag %0d that was not the oldest close taken", answer_tag);

  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_take |-> close_count < CLOSE_COUNT_W'(CLOSE_DEPTH))
  else $error("more closes taken than answered");

  a_close_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cpl_close_done_valid |->
      !(release_offered[answer_tag] && !release_taken[answer_tag]) &&
      !(parse_rd_release_valid && parse_rd_release.tag == answer_tag))
  else $error("close of tag %0d answered before its release was taken", answer_tag);

  a_close_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cpl_close_done_valid &&
      answer_tag < TAG_W'(TAGS) |-> !beats_owed[answer_tag])
  else $error("close of tag %0d answered before its tlast beat was taken", answer_tag);

  // Answer a close only after the port has taken its tag's record
  // The CQE follows the answer, and a record taken after it could name a later command.
  logic [TAG_SPACE-1:0] record_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_out <= '0;
    end else begin
      if (err_rd_taken_valid) begin
        record_out[err_rd_taken.tag] <= 1'b0;
      end
      if (rd_err_valid && err_rd_ready) begin
        record_out[rd_err_record.tag] <= 1'b1;
      end
    end
  end

  a_taken_known :
  assert property (@(posedge clk) disable iff (!rst_n) err_rd_taken_valid |->
      record_out[err_rd_taken.tag])
  else $error("error port took a read mover record of tag %0d that was not sent", err_rd_taken.tag);

  a_close_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cpl_close_done_valid &&
      answer_tag < TAG_W'(TAGS) |-> !record_out[answer_tag] &&
      !(rd_err_valid && rd_err_record.tag == answer_tag))
  else $error("close of tag %0d answered before the port took its record", answer_tag);

  // Send beats only for a released tag that still owes them
  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid |-> beats_owed[h2d_tid])
  else $error("H2D beat for tag %0d, which has no release owing beats", h2d_tid);

  /* verilator lint_on SYNCASYNCNET */

endmodule
