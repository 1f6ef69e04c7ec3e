// PRP walker checker

// Waive unused bits of the port payloads. The checker takes whole structs and reads the fields
// it needs.
/* verilator lint_off UNUSEDSIGNAL */
module mbo_prp_walk_sva
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int NUM_IO_TAGS = IO_TAGS,
    parameter int NUM_LIST_SLOTS = LIST_SLOTS
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     parse_walk_reg_valid,
    input logic                     walk_parse_reg_ready,
    input mbo_prp_reg_t             parse_walk_reg,
    input logic                     walk_parse_release_valid,
    input logic                     walk_parse_release_error,
    input logic           [    7:0] walk_parse_release_code,
    input logic                     walk_parse_slot_free_valid,
    input logic                     rd_walk_req_valid,
    input logic                     walk_rd_req_ready,
    input mbo_chunk_req_t           rd_walk_req,
    input logic                     walk_rd_rsp_valid,
    input mbo_chunk_rsp_t           walk_rd_rsp,
    input logic                     wr_walk_req_valid,
    input logic                     walk_wr_req_ready,
    input mbo_chunk_req_t           wr_walk_req,
    input logic                     walk_wr_rsp_valid,
    input mbo_chunk_rsp_t           walk_wr_rsp,
    input logic                     cpl_walk_close_valid,
    input logic                     walk_cpl_close_ready,
    input mbo_tag_t                 cpl_walk_close,
    input logic                     walk_cpl_derr_valid,
    input logic                     cpl_walk_derr_ready,
    input mbo_data_err_t            walk_cpl_derr,
    input logic                     walk_hport_ar_valid,
    input logic                     hport_walk_ar_ready,
    input mbo_ax_t                  walk_hport_ar,
    input logic                     walk_err_valid,
    input logic                     err_walk_ready,
    input mbo_err_rec_t             walk_err_record,
    input logic                     err_walk_taken_valid,
    input mbo_tag_t                 err_walk_taken,
    input logic                     advance_s2,
    input logic           [LEN_W:0] cursor_s2,
    input logic           [LEN_W:0] finish_s2,
    input logic           [LEN_W:0] next_cursor_s2,
    input logic         [CHUNK_W-1:0] max_bytes_s2
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int BLOCK_MASK = CHUNK_BYTES - 1;

  logic [(1 << TAG_W)-1:0] record_out;
  logic                    close_taken;
  logic                    record_sent;

  // Check the handshakes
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
      .WIDTH($bits(mbo_chunk_req_t))
  ) u_rd_req_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_walk_req_valid),
      .ready(walk_rd_req_ready),
      .data (rd_walk_req)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_chunk_req_t))
  ) u_wr_req_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wr_walk_req_valid),
      .ready(walk_wr_req_ready),
      .data (wr_walk_req)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_tag_t))
  ) u_close_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cpl_walk_close_valid),
      .ready(walk_cpl_close_ready),
      .data (cpl_walk_close)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_data_err_t))
  ) u_derr_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(walk_cpl_derr_valid),
      .ready(cpl_walk_derr_ready),
      .data (walk_cpl_derr)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_ax_t))
  ) u_ar_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(walk_hport_ar_valid),
      .ready(hport_walk_ar_ready),
      .data (walk_hport_ar)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_err_rec_t))
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(walk_err_valid),
      .ready(err_walk_ready),
      .data (walk_err_record)
  );

  // Follow walker records until the error port takes them
  assign close_taken = cpl_walk_close_valid && walk_cpl_close_ready;
  assign record_sent = walk_err_valid && err_walk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_out <= '0;
    end else begin
      if (err_walk_taken_valid) begin
        record_out[err_walk_taken.tag] <= 1'b0;
      end
      if (record_sent) begin
        record_out[walk_err_record.tag] <= 1'b1;
      end
    end
  end

  a_taken_record_out :
  assume property (@(posedge clk) disable iff (!rst_n)
      err_walk_taken_valid |-> record_out[err_walk_taken.tag])
  else $error("error port took a walker record of tag %0d that was not sent", err_walk_taken.tag);

  // Close a tag only after the error port has its record
  a_close_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) close_taken |->
      !record_out[cpl_walk_close.tag] &&
      !(walk_err_valid && walk_err_record.tag == cpl_walk_close.tag))
  else $error("close of tag %0d taken before the error port took its list record",
              cpl_walk_close.tag);

  // Constrain the requests
  a_rd_max_bytes :
  assume property (@(posedge clk) disable iff (!rst_n) rd_walk_req_valid |->
      rd_walk_req.max_bytes != '0 && rd_walk_req.max_bytes <= CHUNK_W'(CHUNK_BYTES))
  else $error("read mover asked for %0d bytes", rd_walk_req.max_bytes);

  // The write mover asks for zero bytes to learn whether a held part's tag is still open
  a_wr_max_bytes :
  assume property (@(posedge clk) disable iff (!rst_n) wr_walk_req_valid |->
      wr_walk_req.max_bytes <= CHUNK_W'(CHUNK_BYTES))
  else $error("write mover asked for %0d bytes", wr_walk_req.max_bytes);

  a_reg_tag_range :
  assume property (@(posedge clk) disable iff (!rst_n) parse_walk_reg_valid |->
      parse_walk_reg.tag < TAG_W'(NUM_IO_TAGS) || (parse_walk_reg.tag >= TAG_W'(ADMIN_TAG_BASE) &&
      parse_walk_reg.tag < TAG_W'(ADMIN_TAG_BASE + admin_tags_of(
      NUM_FUNCS
  ))))
  else $error("registration for tag %0d out of range", parse_walk_reg.tag);

  a_reg_slot_range :
  assume property (@(posedge clk) disable iff (!rst_n) parse_walk_reg_valid &&
      parse_walk_reg.list |-> 32'(parse_walk_reg.list_slot) < NUM_LIST_SLOTS)
  else $error("registration for list slot %0d out of range", parse_walk_reg.list_slot);

  a_reg_close_apart :
  assume property (@(posedge clk) disable iff (!rst_n) parse_walk_reg_valid &&
      cpl_walk_close_valid |-> parse_walk_reg.tag != cpl_walk_close.tag)
  else $error("registration and close of tag %0d in one cycle", parse_walk_reg.tag);

  // Answer one mover a cycle
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_rd_rsp_valid && walk_wr_rsp_valid))
  else $error("both movers answered in one cycle");

  // Check the chunk shape
  a_rd_chunk_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rd_rsp_valid &&
      walk_rd_rsp.status == CHUNK_OK |->
      (32'(walk_rd_rsp.addr) & BLOCK_MASK) + 32'(walk_rd_rsp.length) <= CHUNK_BYTES)
  else
    $error(
        "read chunk at %h of %0d bytes crosses a 512-byte boundary",
        walk_rd_rsp.addr,
        walk_rd_rsp.length
    );

  a_wr_chunk_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wr_rsp_valid &&
      walk_wr_rsp.status == CHUNK_OK |->
      (32'(walk_wr_rsp.addr) & BLOCK_MASK) + 32'(walk_wr_rsp.length) <= CHUNK_BYTES)
  else
    $error(
        "write chunk at %h of %0d bytes crosses a 512-byte boundary",
        walk_wr_rsp.addr,
        walk_wr_rsp.length
    );

  a_rd_closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rd_rsp_valid &&
      walk_rd_rsp.status != CHUNK_OK |-> walk_rd_rsp.length == '0 && !walk_rd_rsp.last)
  else $error("refused read chunk carries a length");

  a_wr_closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wr_rsp_valid &&
      walk_wr_rsp.status != CHUNK_OK |-> walk_wr_rsp.length == '0 && !walk_wr_rsp.last)
  else $error("refused write chunk carries a length");

  // Keep the cursor inside the transfer
  a_cursor_bound :
  assert property (@(posedge clk) disable iff (!rst_n) advance_s2 |->
      next_cursor_s2 <= finish_s2 &&
      ((max_bytes_s2 == '0) ? next_cursor_s2 == cursor_s2 : next_cursor_s2 > cursor_s2))
  else $error("cursor %0d moved to %0d with finish %0d", cursor_s2, next_cursor_s2, finish_s2);

  // Check the list outputs
  a_release_code :
  assert property (@(posedge clk) disable iff (!rst_n) walk_parse_release_valid &&
      walk_parse_release_error |->
      walk_parse_release_code == ERR_LIST_READ || walk_parse_release_code == ERR_LIST_ENTRY)
  else $error("release error with code %h", walk_parse_release_code);

  a_err_record :
  assert property (@(posedge clk) disable iff (!rst_n) walk_err_valid |->
      walk_err_record.tag_valid &&
      (walk_err_record.code == ERR_LIST_READ || walk_err_record.code == ERR_LIST_ENTRY))
  else $error("walker error record code %h without a list error", walk_err_record.code);

  a_derr_kind :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cpl_derr_valid |->
      walk_cpl_derr.kind == DERR_LIST || walk_cpl_derr.kind == DERR_TRANSFER)
  else $error("walker data error of kind %0d", walk_cpl_derr.kind);

  a_list_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n) walk_hport_ar_valid |->
      walk_hport_ar.id >= HID_W'(ID_WALK_BASE) && walk_hport_ar.addr[4:0] == '0 &&
      32'(walk_hport_ar.addr[8:5]) + 32'(walk_hport_ar.len) < 32'(CHUNK_BYTES / HBEAT_BYTES))
  else
    $error(
        "list read %h of %0d beats on id %0d",
        walk_hport_ar.addr,
        walk_hport_ar.len + 1,
        walk_hport_ar.id
    );

  /* verilator lint_on SYNCASYNCNET */

endmodule
