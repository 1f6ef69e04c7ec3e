// Host read mover

module mbo_rd_mover
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The function count only sets the default tag count.
    parameter int NUM_FUNCS = PF_FUNCS,
    // verilator lint_on UNUSEDPARAM
    parameter int NUM_TAGS  = num_tags_of(NUM_FUNCS),
    parameter int NUM_SLOTS = RD_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Released H2D commands
    input  logic             parse_rd_release_valid,
    output logic             rd_parse_release_ready,
    input  mbo_h2d_release_t parse_rd_release,

    // Chunk service
    output logic           rd_walk_req_valid,
    input  logic           walk_rd_req_ready,
    output mbo_chunk_req_t rd_walk_req,
    input  logic           walk_rd_rsp_valid,
    input  mbo_chunk_rsp_t walk_rd_rsp,

    // Host port reads
    output logic    rd_hport_ar_valid,
    input  logic    hport_rd_ar_ready,
    output mbo_ax_t rd_hport_ar,
    input  logic    hport_rd_r_valid,
    input  mbo_r_t  hport_rd_r,
    output logic    [ID_RD_NUM-1:0] rd_hport_id_stopped,

    // H2D stream
    output logic               h2d_tvalid,
    input  logic               h2d_tready,
    output logic [HDATA_W-1:0] h2d_tdata,
    output logic [HSTRB_W-1:0] h2d_tkeep,
    output logic               h2d_tlast,
    output logic [  TAG_W-1:0] h2d_tid,
    output logic               h2d_tuser,

    // Completion engine
    input  logic          cpl_rd_close_valid,
    output logic          rd_cpl_close_ready,
    input  mbo_tag_t      cpl_rd_close,
    output logic          rd_cpl_close_done_valid,
    output mbo_tag_t      rd_cpl_close_done,
    input  logic          cpl_rd_stop_valid,
    input  mbo_tag_t      cpl_rd_stop,
    output logic          rd_cpl_derr_valid,
    input  logic          cpl_rd_derr_ready,
    output mbo_data_err_t rd_cpl_derr,

    // Error records
    output logic         rd_err_valid,
    input  logic         err_rd_ready,
    output mbo_err_rec_t rd_err_record,
    input  logic         err_rd_taken_valid,
    input  mbo_tag_t     err_rd_taken
);

  localparam int TAGS = NUM_TAGS;
  localparam int TAG_INDEX_W = $clog2(TAGS);
  localparam int SLOT_COUNT_W = $clog2(NUM_SLOTS + 1);

  // A layout run can lower NUM_TAGS. A tag at or above it is still moved, but it has no busy,
  // stop or record state, so a stop does not cut it and its close waits neither for its beats
  // nor for its record.
  // NUM_SLOTS can be lowered too and must not exceed RD_SLOTS, the read IDs of the host port.

  // Tell whether a tag is stopped, counting a stop that arrives now
  function automatic logic stop_of(input logic [TAGS-1:0] stopped, input logic stop_valid,
                                   input logic [TAG_W-1:0] stop_tag, input logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TAGS) && stopped[tag[TAG_INDEX_W-1:0]]) || (stop_valid && stop_tag == tag);
  endfunction

  logic             [SLOT_COUNT_W-1:0] slot_req_used;
  logic             [  AR_COUNT_W-1:0] slot_req_ar_count;
  logic                                slot_req_rsp_valid_s1;
  logic             [       TAG_W-1:0] slot_req_rsp_tag_s1;
  logic                                slot_req_rsp_end_s1;
  logic                                req_slot_first_s1;
  logic                                req_drain_command_valid;
  mbo_h2d_release_t                    req_drain_command;
  logic                                drain_command_load;
  logic                                req_tag_close_quiet;
  logic                                tag_slot_rsp_stop_s0;
  logic                                tag_drain_head_stop_s0;
  logic                                slot_drain_head_valid;
  rd_slot_t                            slot_drain_head_s0;
  logic                                slot_drain_head_done_s0;
  logic                                slot_drain_head_read_error_s0;
  logic                                slot_drain_head_dropped_s0;
  logic                                drain_slot_read_s0;
  logic                                drain_slot_entry_end_s0;
  logic             [      BEAT_W-1:0] drain_slot_entry_beat;
  logic                                drain_slot_finish_s0;
  logic             [     HDATA_W-1:0] slot_out_data_d1;
  logic             [   NUM_SLOTS-1:0] slot_stopped;
  logic                                out_drain_room_s0;
  rd_item_t                            drain_out_item_s0;

  logic             [        TAGS-1:0] tag_busy;
  logic             [        TAGS-1:0] tag_stopped;
  logic             [        TAGS-1:0] tag_record_out;
  logic                                taken_valid_q;
  logic             [       TAG_W-1:0] taken_tag_q;
  logic                                release_accept;
  logic                                tlast_taken;
  logic                                close_pending;
  logic             [       TAG_W-1:0] close_tag;
  logic                                close_release_offered;
  logic                                close_clear;

  // Request chunks
  mbo_rd_mover_req #(
      .SLOTS(NUM_SLOTS)
  ) u_req (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .parse_rd_release_valid (parse_rd_release_valid),
      .rd_parse_release_ready (rd_parse_release_ready),
      .parse_rd_release       (parse_rd_release),
      .rd_walk_req_valid      (rd_walk_req_valid),
      .walk_rd_req_ready      (walk_rd_req_ready),
      .rd_walk_req            (rd_walk_req),
      .slot_req_used          (slot_req_used),
      .slot_req_ar_count      (slot_req_ar_count),
      .slot_req_rsp_valid_s1  (slot_req_rsp_valid_s1),
      .slot_req_rsp_tag_s1    (slot_req_rsp_tag_s1),
      .slot_req_rsp_end_s1    (slot_req_rsp_end_s1),
      .req_slot_first_s1      (req_slot_first_s1),
      .req_drain_command_valid(req_drain_command_valid),
      .req_drain_command      (req_drain_command),
      .drain_command_load     (drain_command_load),
      .tag_req_close_tag      (close_tag),
      .req_tag_close_quiet    (req_tag_close_quiet)
  );

  // Hold chunks and their read data
  mbo_rd_mover_slot #(
      .SLOTS(NUM_SLOTS)
  ) u_slot (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .walk_rd_rsp_valid            (walk_rd_rsp_valid),
      .walk_rd_rsp                  (walk_rd_rsp),
      .tag_slot_rsp_stop_s0         (tag_slot_rsp_stop_s0),
      .req_slot_first_s1            (req_slot_first_s1),
      .cpl_rd_stop_valid            (cpl_rd_stop_valid),
      .cpl_rd_stop                  (cpl_rd_stop),
      .rd_hport_ar_valid            (rd_hport_ar_valid),
      .hport_rd_ar_ready            (hport_rd_ar_ready),
      .rd_hport_ar                  (rd_hport_ar),
      .hport_rd_r_valid             (hport_rd_r_valid),
      .hport_rd_r                   (hport_rd_r),
      .slot_stopped                 (slot_stopped),
      .slot_req_used                (slot_req_used),
      .slot_req_ar_count            (slot_req_ar_count),
      .slot_req_rsp_valid_s1        (slot_req_rsp_valid_s1),
      .slot_req_rsp_tag_s1          (slot_req_rsp_tag_s1),
      .slot_req_rsp_end_s1          (slot_req_rsp_end_s1),
      .slot_drain_head_valid        (slot_drain_head_valid),
      .slot_drain_head_s0           (slot_drain_head_s0),
      .slot_drain_head_done_s0      (slot_drain_head_done_s0),
      .slot_drain_head_read_error_s0(slot_drain_head_read_error_s0),
      .slot_drain_head_dropped_s0   (slot_drain_head_dropped_s0),
      .drain_slot_read_s0           (drain_slot_read_s0),
      .drain_slot_entry_end_s0      (drain_slot_entry_end_s0),
      .drain_slot_entry_beat        (drain_slot_entry_beat),
      .drain_command_load           (drain_command_load),
      .drain_slot_finish_s0         (drain_slot_finish_s0),
      .slot_out_data_d1             (slot_out_data_d1)
  );

  assign rd_hport_id_stopped = ID_RD_NUM'(slot_stopped);

  // Drain the head slot
  mbo_rd_mover_drain u_drain (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .req_drain_command_valid      (req_drain_command_valid),
      .req_drain_command            (req_drain_command),
      .tag_drain_head_stop_s0       (tag_drain_head_stop_s0),
      .drain_command_load           (drain_command_load),
      .cpl_rd_stop_valid            (cpl_rd_stop_valid),
      .cpl_rd_stop                  (cpl_rd_stop),
      .slot_drain_head_valid        (slot_drain_head_valid),
      .slot_drain_head_s0           (slot_drain_head_s0),
      .slot_drain_head_done_s0      (slot_drain_head_done_s0),
      .slot_drain_head_read_error_s0(slot_drain_head_read_error_s0),
      .slot_drain_head_dropped_s0   (slot_drain_head_dropped_s0),
      .drain_slot_read_s0           (drain_slot_read_s0),
      .drain_slot_entry_end_s0      (drain_slot_entry_end_s0),
      .drain_slot_entry_beat        (drain_slot_entry_beat),
      .drain_slot_finish_s0         (drain_slot_finish_s0),
      .out_drain_room_s0            (out_drain_room_s0),
      .drain_out_item_s0            (drain_out_item_s0),
      .rd_cpl_derr_valid            (rd_cpl_derr_valid),
      .cpl_rd_derr_ready            (cpl_rd_derr_ready),
      .rd_cpl_derr                  (rd_cpl_derr),
      .rd_err_valid                 (rd_err_valid),
      .err_rd_ready                 (err_rd_ready),
      .rd_err_record                (rd_err_record)
  );

  // Realign and send the stream
  mbo_rd_mover_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .drain_out_item_s0(drain_out_item_s0),
      .slot_out_data_d1 (slot_out_data_d1),
      .out_drain_room_s0(out_drain_room_s0),
      .h2d_tvalid       (h2d_tvalid),
      .h2d_tready       (h2d_tready),
      .h2d_tdata        (h2d_tdata),
      .h2d_tkeep        (h2d_tkeep),
      .h2d_tlast        (h2d_tlast),
      .h2d_tid          (h2d_tid),
      .h2d_tuser        (h2d_tuser)
  );

  // Look up the stops of the new response and the queue head
  // Both results are registered where they are used, so the response classification and the
  // command load start from a flop.
  assign tag_slot_rsp_stop_s0 = stop_of(
      tag_stopped, cpl_rd_stop_valid, cpl_rd_stop.tag, walk_rd_rsp.tag
  );
  assign tag_drain_head_stop_s0 = stop_of(
      tag_stopped, cpl_rd_stop_valid, cpl_rd_stop.tag, req_drain_command.tag
  );

  // Mark tags that still owe beats
  // A command's slots have all retired by the time its TLAST leaves, so the tag then has no
  // read outstanding either.
  assign release_accept = parse_rd_release_valid && rd_parse_release_ready &&
      parse_rd_release.length != '0 && parse_rd_release.tag < TAG_W'(TAGS);
  assign tlast_taken = h2d_tvalid && h2d_tready && h2d_tlast && h2d_tid < TAG_W'(TAGS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      if (tlast_taken) begin
        tag_busy[h2d_tid[TAG_INDEX_W-1:0]] <= 1'b0;
      end
      if (release_accept) begin
        tag_busy[parse_rd_release.tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Mark stopped tags
  // A stop is kept until the close of its tag is answered, so it also covers a command of the
  // tag that is still queued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_stopped <= '0;
    end else begin
      if (close_clear && close_tag < TAG_W'(TAGS)) begin
        tag_stopped[close_tag[TAG_INDEX_W-1:0]] <= 1'b0;
      end
      if (cpl_rd_stop_valid && cpl_rd_stop.tag < TAG_W'(TAGS)) begin
        tag_stopped[cpl_rd_stop.tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Mark tags whose read error record the port has not yet taken
  // The taken pulse is registered before its decode because it comes straight from the output
  // handshake of the error merge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
      taken_tag_q   <= '0;
    end else begin
      taken_valid_q <= err_rd_taken_valid;
      if (err_rd_taken_valid) begin
        taken_tag_q <= err_rd_taken.tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_record_out <= '0;
    end else begin
      if (taken_valid_q && taken_tag_q < TAG_W'(TAGS)) begin
        tag_record_out[taken_tag_q[TAG_INDEX_W-1:0]] <= 1'b0;
      end
      if (rd_err_valid && rd_err_record.tag < TAG_W'(TAGS)) begin
        tag_record_out[rd_err_record.tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Answer closes
  // A close can overtake the release of its own command, which the parser offers from a single
  // register until it is taken. The close then waits for that release and for the cut TLAST
  // that the stop of the tag makes of it. A tag with a read error also keeps its close until
  // the error port has taken the record, so the record cannot reach firmware after the CQE.
  assign close_release_offered = parse_rd_release_valid && parse_rd_release.tag == close_tag;
  assign close_clear = close_pending && req_tag_close_quiet && !close_release_offered &&
      (close_tag >= TAG_W'(TAGS) || !(tag_busy[close_tag[TAG_INDEX_W-1:0]] ||
                                      tag_record_out[close_tag[TAG_INDEX_W-1:0]]));
  assign rd_cpl_close_ready = !close_pending || close_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pending           <= 1'b0;
      close_tag               <= '0;
      rd_cpl_close_done_valid <= 1'b0;
      rd_cpl_close_done       <= '0;
    end else begin
      rd_cpl_close_done_valid <= close_clear;
      if (close_clear) begin
        rd_cpl_close_done.tag <= close_tag;
      end
      if (cpl_rd_close_valid && rd_cpl_close_ready) begin
        close_pending <= 1'b1;
        close_tag     <= cpl_rd_close.tag;
      end else if (close_clear) begin
        close_pending <= 1'b0;
      end
    end
  end

endmodule
