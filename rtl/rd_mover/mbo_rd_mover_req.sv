// Read mover chunk requests

module mbo_rd_mover_req
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
#(
    parameter  int SLOTS        = RD_SLOTS,
    localparam int SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Released H2D commands
    input  logic             parse_rd_release_valid,
    output logic             rd_parse_release_ready,
    input  mbo_h2d_release_t parse_rd_release,

    // Chunk requests
    output logic           rd_walk_req_valid,
    input  logic           walk_rd_req_ready,
    output mbo_chunk_req_t rd_walk_req,

    // Slot table and registered responses
    input  logic [SLOT_COUNT_W-1:0] slot_req_used,
    input  logic [  AR_COUNT_W-1:0] slot_req_ar_count,
    input  logic                    slot_req_rsp_valid_s1,
    input  logic [       TAG_W-1:0] slot_req_rsp_tag_s1,
    input  logic                    slot_req_rsp_end_s1,
    output logic                    req_slot_first_s1,

    // Drained commands
    output logic             req_drain_command_valid,
    output mbo_h2d_release_t req_drain_command,
    input  logic             drain_command_load,

    // Close of a tag
    input  logic [TAG_W-1:0] tag_req_close_tag,
    output logic             req_tag_close_quiet
);

  // Drain FIFO as deep as the slot table
  localparam int COMMAND_DEPTH = SLOTS;
  localparam int COMMAND_COUNT_W = $clog2(COMMAND_DEPTH + 1);
  localparam int CREDIT_W = SLOT_COUNT_W + 1;

  logic                                   release_push;
  logic                                   release_in_ready;
  logic                                   release_valid;
  mbo_h2d_release_t                       release_head;
  // verilator lint_off UNUSEDSIGNAL
  // These occupancies and ready flags are only watched by the bound assertions.
  logic             [RELEASE_COUNT_W-1:0] release_count;
  logic             [COMMAND_COUNT_W-1:0] command_count;
  logic             [     AR_COUNT_W-1:0] track_count;
  logic                                   track_in_ready;
  logic                                   track_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   command_in_ready;

  logic                                   req_active;
  logic             [          TAG_W-1:0] req_tag;
  logic             [  CHUNK_COUNT_W-1:0] req_remaining;
  logic                                   req_first;
  logic                                   req_issue;
  logic                                   req_final;
  logic                                   req_load;
  logic                                   req_stop;
  logic                                   req_stop_seen;
  logic                                   req_stop_q;
  logic             [          TAG_W-1:0] issued_tag;
  logic             [     AR_COUNT_W-1:0] issued_inflight;
  logic             [     AR_COUNT_W-1:0] req_inflight;
  logic             [       CREDIT_W-1:0] slot_credit;
  logic             [       CREDIT_W-1:0] ar_credit;

  // Queue released commands
  // A release with no data is accepted and dropped, because it owes no H2D beat.
  assign release_push = parse_rd_release_valid && parse_rd_release.length != '0;
  assign rd_parse_release_ready = release_in_ready;

  mbo_fifo #(
      .WIDTH($bits(mbo_h2d_release_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_push),
      .in_ready (release_in_ready),
      .in_data  (parse_rd_release),
      .out_valid(release_valid),
      .out_ready(req_load),
      .out_data (release_head),
      .count    (release_count)
  );

  // Request chunks for the command at the head
  // The first chunk's length depends on PRP1 mod 512, which the mover learns only from the
  // walker, so one request more than the length needs at offset zero is sent. The spare
  // request comes back closed and is dropped.
  assign slot_credit = CREDIT_W'(slot_req_used) + CREDIT_W'(req_inflight);
  assign ar_credit = CREDIT_W'(req_inflight) + CREDIT_W'(slot_req_ar_count);
  assign rd_walk_req_valid = req_active && slot_credit < CREDIT_W'(SLOTS) &&
      ar_credit < CREDIT_W'(AR_DEPTH);
  assign rd_walk_req.tag = req_tag;
  assign rd_walk_req.max_bytes = CHUNK_W'(CHUNK_BYTES);
  assign req_issue = rd_walk_req_valid && walk_rd_req_ready;
  assign req_final = req_remaining == CHUNK_COUNT_W'(1);
  assign req_load = release_valid && command_in_ready &&
      (!req_active || req_stop || (req_issue && req_final));

  // Stop requesting once the command's last chunk or a refusal is back
  // A request sent after the close could be answered for the next command under the same tag.
  // A request already offered to the walker is kept until taken.
  assign req_stop_seen = req_active && slot_req_rsp_valid_s1 && slot_req_rsp_tag_s1 == req_tag &&
      slot_req_rsp_end_s1;
  assign req_stop = (req_stop_seen || req_stop_q) && (!rd_walk_req_valid || walk_rd_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stop_q <= 1'b0;
    end else begin
      req_stop_q <= (req_stop_seen || req_stop_q) && !req_stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active    <= 1'b0;
      req_tag       <= '0;
      req_remaining <= '0;
      req_first     <= 1'b0;
    end else if (req_load) begin
      req_active <= 1'b1;
      req_tag <= release_head.tag;
      req_remaining <= CHUNK_COUNT_W'(release_head.length[LEN_W-1:BLOCK_SHIFT]) +
          CHUNK_COUNT_W'(release_head.length[BLOCK_SHIFT-1:0] != '0) + CHUNK_COUNT_W'(1);
      req_first <= 1'b1;
    end else if (req_stop) begin
      req_active <= 1'b0;
    end else if (req_issue) begin
      req_active    <= !req_final;
      req_remaining <= req_remaining - 1'b1;
      req_first     <= 1'b0;
    end
  end

  // Count requests awaiting their response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_inflight <= '0;
    end else if (req_issue != slot_req_rsp_valid_s1) begin
      req_inflight <= req_issue ? req_inflight + 1'b1 : req_inflight - 1'b1;
    end
  end

  // Count the newest tag's requests in flight
  // Responses return in order, so the older requests are the first to come back. A close
  // waits until no request of its tag can still be answered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_tag      <= '0;
      issued_inflight <= '0;
    end else if (req_issue && req_tag != issued_tag) begin
      issued_tag      <= req_tag;
      issued_inflight <= AR_COUNT_W'(1);
    end else if (req_issue && !(slot_req_rsp_valid_s1 && req_inflight == issued_inflight)) begin
      issued_inflight <= issued_inflight + 1'b1;
    end else if (!req_issue && slot_req_rsp_valid_s1 && req_inflight == issued_inflight) begin
      issued_inflight <= issued_inflight - 1'b1;
    end
  end

  assign req_tag_close_quiet = !(req_active && req_tag == tag_req_close_tag) &&
      ((tag_req_close_tag == issued_tag) ? req_inflight == '0 : req_inflight == issued_inflight);

  // Mark the first request of each command
  mbo_fifo #(
      .WIDTH(1),
      .DEPTH(AR_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_issue),
      .in_ready (track_in_ready),
      .in_data  (req_first),
      .out_valid(track_valid),
      .out_ready(slot_req_rsp_valid_s1),
      .out_data (req_slot_first_s1),
      .count    (track_count)
  );

  // Queue commands for the drain
  mbo_fifo #(
      .WIDTH($bits(mbo_h2d_release_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_command_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_load),
      .in_ready (command_in_ready),
      .in_data  (release_head),
      .out_valid(req_drain_command_valid),
      .out_ready(drain_command_load),
      .out_data (req_drain_command),
      .count    (command_count)
  );

endmodule
