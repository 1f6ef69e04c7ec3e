// Host read mover

module mbo_rd_mover
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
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
    output mbo_err_rec_t rd_err_record
);

  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int SLOTS = ID_RD_NUM;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int SLOT_BEATS = CHUNK_BYTES / HBEAT_BYTES;
  localparam int BEAT_W = $clog2(SLOT_BEATS);
  localparam int BEAT_COUNT_W = BEAT_W + 1;
  localparam int BUFFER_DEPTH = SLOTS * SLOT_BEATS;
  localparam int LANE_W = $clog2(HBEAT_BYTES);
  localparam int DWORDS = HBEAT_BYTES / 4;
  localparam int ROT_W = $clog2(DWORDS);
  localparam int BLOCK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int CHUNK_COUNT_W = LEN_W - BLOCK_SHIFT + 2;
  localparam int OUT_COUNT_W = LEN_W - LANE_W + 1;
  localparam int RELEASE_DEPTH = 64;
  localparam int COMMAND_DEPTH = 48;
  localparam int AR_DEPTH = 8;
  localparam int AR_COUNT_W = $clog2(AR_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_FIFO_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int COMMAND_COUNT_W = $clog2(COMMAND_DEPTH + 1);
  localparam int CREDIT_W = SLOT_COUNT_W + 1;

  // Chunk held in a slot
  // A fill entry stands for the rest of a command the walker would not translate. It has no
  // beats and makes the drain finish the command with flagged beats. A cut fill comes from a
  // closed or stopped tag and ends the command with a single flagged beat instead.
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [BEAT_W-1:0]       first_beat;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [ROT_W-1:0]        rot;
    logic                    first;
    logic                    last;
    logic                    fill;
    logic                    cut;
  } rd_slot_t;

  // Host beat moving through the drain
  typedef struct packed {
    logic              valid;
    logic              read;
    logic              error;
    logic              emits;
    logic              last;
    logic [ROT_W-1:0]  rot;
    logic [LANE_W-1:0] tail_bytes;
    logic [TAG_W-1:0]  tag;
  } rd_item_t;

  // Beat on the H2D stream
  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] keep;
    logic               last;
    logic [TAG_W-1:0]   tid;
    logic               user;
  } rd_beat_t;

  // Rotate a beat down by whole dwords
  function automatic logic [HDATA_W-1:0] rotate_dwords(input logic [HDATA_W-1:0] data,
                                                       input logic [ROT_W-1:0] rot);
    logic [HDATA_W-1:0] rotated;
    for (int i = 0; i < DWORDS; i++) begin
      rotated[32*i+:32] = data[32*((i+int'(rot))%DWORDS)+:32];
    end
    return rotated;
  endfunction

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Tell whether a tag is stopped, counting a stop that arrives now
  function automatic logic stop_of(input logic [TAGS-1:0] stopped, input logic stop_valid,
                                   input logic [TAG_W-1:0] stop_tag, input logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TAGS) && stopped[tag]) || (stop_valid && stop_tag == tag);
  endfunction

  logic                                    release_push;
  logic                                    release_in_ready;
  logic                                    release_valid;
  mbo_h2d_release_t                        release_head;
  // verilator lint_off UNUSEDSIGNAL
  // These occupancies and ready flags are only watched by the bound assertions.
  logic             [ RELEASE_COUNT_W-1:0] release_count;
  logic             [ COMMAND_COUNT_W-1:0] command_count;
  logic             [      AR_COUNT_W-1:0] track_count;
  logic                                    track_in_ready;
  logic                                    track_valid;
  logic                                    ar_in_ready;
  logic                                    out_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    command_in_ready;
  logic                                    command_valid;
  mbo_h2d_release_t                        command_head;

  logic                                    req_active;
  logic             [           TAG_W-1:0] req_tag;
  logic             [   CHUNK_COUNT_W-1:0] req_remaining;
  logic                                    req_first;
  logic                                    req_issue;
  logic                                    req_final;
  logic                                    req_load;
  logic                                    req_stop;
  logic                                    req_stop_seen;
  logic                                    req_stop_q;
  logic             [           TAG_W-1:0] issued_tag;
  logic             [      AR_COUNT_W-1:0] issued_inflight;
  logic                                    close_quiet;
  logic             [      AR_COUNT_W-1:0] req_inflight;
  logic             [        CREDIT_W-1:0] slot_credit;
  logic             [        CREDIT_W-1:0] ar_credit;

  logic                                    track_first_s1;

  logic                                    rsp_valid_s1;
  mbo_chunk_rsp_t                          rsp_s1;
  logic                                    rsp_stop_s0;
  logic                                    rsp_stopped_s1;
  logic                                    resp_ended;
  logic                                    resp_error;
  logic             [           TAG_W-1:0] resp_tag;
  logic                                    ended_s1;
  logic                                    error_s1;
  logic                                    chunk_ok_s1;
  logic                                    fill_s1;
  logic                                    allocate_s1;
  logic                                    read_s1;
  logic             [    BEAT_COUNT_W-1:0] beats_s1;
  rd_slot_t                                entry_s1;
  mbo_ax_t                                 ar_s1;
  logic             [      AR_COUNT_W-1:0] ar_count;

  rd_slot_t                                slot_entry           [SLOTS];
  logic             [          BEAT_W-1:0] slot_next_beat       [SLOTS];
  logic             [           SLOTS-1:0] slot_done;
  logic             [           SLOTS-1:0] slot_read_error;
  logic             [          SLOT_W-1:0] alloc_ptr;
  logic             [          SLOT_W-1:0] head_ptr;
  logic             [          SLOT_W-1:0] head_plus;
  logic             [    SLOT_COUNT_W-1:0] slot_used;

  logic                                    r_valid_s1;
  mbo_r_t                                  r_s1;
  logic             [          SLOT_W-1:0] r_slot_s1;
  logic                                    r_error_s1;
  logic                                    r_error_match_s1;

  logic                                    cmd_active;
  logic             [           TAG_W-1:0] cmd_tag;
  logic             [            FN_W-1:0] cmd_fn;
  logic             [     OUT_COUNT_W-1:0] cmd_out_total;
  logic             [     OUT_COUNT_W-1:0] cmd_out_count;
  logic             [          LANE_W-1:0] cmd_tail_bytes;
  logic                                    cmd_started;
  logic             [           ROT_W-1:0] cmd_rot;
  logic                                    cmd_error;
  logic                                    cmd_reported;
  logic                                    cmd_filling;
  logic                                    cmd_cut;
  logic                                    cmd_stopped;
  logic                                    head_stop_s0;
  logic                                    head_stopped;
  logic                                    head_known;
  logic             [          BEAT_W-1:0] entry_beat;
  logic                                    cmd_load;
  logic                                    cmd_finish;

  // verilator lint_off UNUSEDSIGNAL
  // The head slot's tag is only compared with the command's by the bound assertions.
  rd_slot_t                                head_s0;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    head_done_s0;
  logic                                    head_read_error_s0;
  logic             [          BEAT_W-1:0] head_beat_s0;
  logic                                    alloc_at_head;
  logic                                    alloc_at_next;
  logic                                    r_at_head;
  logic                                    r_at_next;
  rd_slot_t                                stay_entry;
  rd_slot_t                                next_entry;
  logic             [          BEAT_W-1:0] stay_beat;
  logic                                    stay_done;
  logic                                    next_done;
  logic                                    stay_read_error;
  logic                                    next_read_error;
  rd_slot_t                                head_entry_next;
  logic                                    head_done_next;
  logic                                    head_read_error_next;
  logic             [          BEAT_W-1:0] head_beat_next;
  logic                                    count_at_total;
  logic                                    count_short_one;
  logic                                    room_s0;
  logic                                    drain_go_s0;
  logic                                    host_step_s0;
  logic                                    host_item_s0;
  logic                                    fill_item_s0;
  logic                                    entry_end_s0;
  logic             [           ROT_W-1:0] item_rot_s0;
  logic                                    item_emits_s0;
  logic                                    item_error_s0;
  logic                                    new_report_s0;
  logic             [     OUT_COUNT_W-1:0] out_count_next_s0;
  logic                                    filling_next_s0;
  logic                                    cut_next_s0;
  logic                                    cut_item_s0;
  logic                                    cut_now_s0;
  rd_item_t                                item_s0;

  rd_item_t                                item_d1;
  rd_item_t                                item_d2;
  logic             [         HDATA_W-1:0] buffer_rdata_d1;
  logic             [         HDATA_W-1:0] data_d2;
  logic             [         HDATA_W-1:0] source_d2;
  logic             [         HDATA_W-1:0] carry;
  logic             [         HDATA_W-1:0] merged_d2;
  rd_beat_t                                beat_d2;
  logic             [OUT_FIFO_COUNT_W-1:0] out_count;
  rd_beat_t                                out_beat;

  logic             [            TAGS-1:0] tag_busy;
  logic             [            TAGS-1:0] tag_stopped;
  logic                                    release_accept;
  logic                                    tlast_taken;
  logic                                    close_pending;
  logic             [           TAG_W-1:0] close_tag;
  logic                                    close_clear;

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
  assign slot_credit = CREDIT_W'(slot_used) + CREDIT_W'(req_inflight);
  assign ar_credit = CREDIT_W'(req_inflight) + CREDIT_W'(ar_count);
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
  assign req_stop_seen = req_active && rsp_valid_s1 && rsp_s1.tag == req_tag &&
      (rsp_s1.status != CHUNK_OK || rsp_s1.last || rsp_stopped_s1);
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
    end else if (req_issue != rsp_valid_s1) begin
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
    end else if (req_issue && !(rsp_valid_s1 && req_inflight == issued_inflight)) begin
      issued_inflight <= issued_inflight + 1'b1;
    end else if (!req_issue && rsp_valid_s1 && req_inflight == issued_inflight) begin
      issued_inflight <= issued_inflight - 1'b1;
    end
  end

  assign close_quiet = !(req_active && req_tag == close_tag) &&
      ((close_tag == issued_tag) ? req_inflight == '0 : req_inflight == issued_inflight);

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
      .out_ready(rsp_valid_s1),
      .out_data (track_first_s1),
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
      .out_valid(command_valid),
      .out_ready(cmd_load),
      .out_data (command_head),
      .count    (command_count)
  );

  // Register walker responses
  // Look up the stop of the response tag on the way in, so the classification below starts
  // from a flop.
  assign rsp_stop_s0 = stop_of(tag_stopped, cpl_rd_stop_valid, cpl_rd_stop.tag, walk_rd_rsp.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1   <= 1'b0;
      rsp_stopped_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= walk_rd_rsp_valid;
      if (walk_rd_rsp_valid) begin
        rsp_stopped_s1 <= rsp_stop_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_rd_rsp_valid) begin
      rsp_s1 <= walk_rd_rsp;
    end
  end

  // Classify the response
  // After a command's last chunk, or after a chunk the walker refused, the remaining responses
  // of that command are dropped. After a read error no further reads are issued for it. A chunk
  // of a stopped tag is taken as a cut fill, so it starts no read.
  assign ended_s1 = !track_first_s1 && resp_ended;
  assign error_s1 = !track_first_s1 && resp_error;
  assign chunk_ok_s1 = rsp_valid_s1 && !ended_s1 && rsp_s1.status == CHUNK_OK && !rsp_stopped_s1;
  assign fill_s1 = rsp_valid_s1 && !ended_s1 && (rsp_s1.status != CHUNK_OK || rsp_stopped_s1);
  assign allocate_s1 = chunk_ok_s1 || fill_s1;
  assign read_s1 = chunk_ok_s1 && !error_s1;
  assign beats_s1 = BEAT_COUNT_W'((CHUNK_W'(rsp_s1.addr[LANE_W-1:0]) + rsp_s1.length +
      CHUNK_W'(HBEAT_BYTES - 1)) >> LANE_W);

  always_comb begin
    entry_s1            = '0;
    entry_s1.tag        = rsp_s1.tag;
    entry_s1.first_beat = rsp_s1.addr[BLOCK_SHIFT-1:LANE_W];
    entry_s1.beats      = fill_s1 ? '0 : beats_s1;
    entry_s1.rot        = rsp_s1.addr[LANE_W-1:2];
    entry_s1.first      = track_first_s1;
    entry_s1.last       = fill_s1 || rsp_s1.last;
    entry_s1.fill       = fill_s1;
    entry_s1.cut        = fill_s1 && (rsp_s1.status == CHUNK_CLOSED || rsp_stopped_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_ended <= 1'b0;
      resp_error <= 1'b0;
      resp_tag   <= '0;
    end else begin
      if (rsp_valid_s1) begin
        resp_ended <= ended_s1 || fill_s1 || (chunk_ok_s1 && rsp_s1.last);
      end
      if (rsp_valid_s1 && track_first_s1) begin
        resp_tag   <= rsp_s1.tag;
        resp_error <= 1'b0;
      end else if (r_error_match_s1) begin
        resp_error <= 1'b1;
      end
    end
  end

  // Queue the read of the new slot
  always_comb begin
    ar_s1      = '0;
    ar_s1.id   = HID_W'(ID_RD_BASE) + HID_W'(alloc_ptr);
    ar_s1.addr = {rsp_s1.addr[HADDR_W-1:LANE_W], LANE_W'(0)};
    ar_s1.len  = HLEN_W'(beats_s1 - 1'b1);
    ar_s1.fn   = rsp_s1.fn;
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_ax_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_s1),
      .in_ready (ar_in_ready),
      .in_data  (ar_s1),
      .out_valid(rd_hport_ar_valid),
      .out_ready(hport_rd_ar_ready),
      .out_data (rd_hport_ar),
      .count    (ar_count)
  );

  // Register read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= hport_rd_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hport_rd_r_valid) begin
      r_s1 <= hport_rd_r;
    end
  end

  assign r_slot_s1 = SLOT_W'(r_s1.id - HID_W'(ID_RD_BASE));
  assign r_error_s1 = r_valid_s1 && r_s1.resp != RESP_OKAY;
  assign r_error_match_s1 = r_error_s1 && slot_entry[r_slot_s1].tag == resp_tag;

  // Fill the slot table
  always_ff @(posedge clk) begin
    if (allocate_s1) begin
      slot_entry[alloc_ptr] <= entry_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done       <= '0;
      slot_read_error <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_next_beat[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (allocate_s1 && alloc_ptr == SLOT_W'(i)) begin
          slot_done[i]       <= !read_s1;
          slot_read_error[i] <= chunk_ok_s1 && error_s1;
          slot_next_beat[i]  <= entry_s1.first_beat;
        end else if (r_valid_s1 && r_slot_s1 == SLOT_W'(i)) begin
          slot_done[i]       <= slot_done[i] || r_s1.last;
          slot_read_error[i] <= slot_read_error[i] || r_s1.resp != RESP_OKAY;
          slot_next_beat[i]  <= slot_next_beat[i] + 1'b1;
        end
      end
    end
  end

  // Advance the slot ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      head_ptr  <= '0;
      head_plus <= SLOT_W'(1);
      slot_used <= '0;
    end else begin
      if (allocate_s1) begin
        alloc_ptr <= next_slot(alloc_ptr);
      end
      if (entry_end_s0) begin
        head_ptr  <= head_plus;
        head_plus <= next_slot(head_plus);
      end
      if (allocate_s1 != entry_end_s0) begin
        slot_used <= allocate_s1 ? slot_used + 1'b1 : slot_used - 1'b1;
      end
    end
  end

  // Reassemble read data
  // Built from 1R1W tiles, so the beat written from R and the beat read by the drain never
  // contend and the drain runs every cycle whatever the interleaving of read data.
  mbo_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(HDATA_W)
  ) u_buffer (
      .clk  (clk),
      .re   (host_item_s0),
      .raddr({head_ptr, head_beat_s0}),
      .rdata(buffer_rdata_d1),
      .we   (r_valid_s1),
      .waddr({r_slot_s1, slot_next_beat[r_slot_s1]}),
      .wdata(r_s1.data)
  );

  // Keep a copy of the head slot
  // The copy and the buffer read address are flops, so the drain decision starts from registers
  // instead of a 48-way slot select. Both the current head and the one after it are selected
  // ahead of the step, and the step only picks between them.
  assign alloc_at_head = allocate_s1 && alloc_ptr == head_ptr;
  assign alloc_at_next = allocate_s1 && alloc_ptr == head_plus;
  assign r_at_head = r_valid_s1 && r_slot_s1 == head_ptr;
  assign r_at_next = r_valid_s1 && r_slot_s1 == head_plus;

  assign stay_entry = alloc_at_head ? entry_s1 : head_s0;
  assign next_entry = alloc_at_next ? entry_s1 : slot_entry[head_plus];
  assign stay_beat = alloc_at_head ? entry_s1.first_beat + entry_beat : head_beat_s0;

  always_comb begin
    if (alloc_at_head) begin
      stay_done       = !read_s1;
      stay_read_error = chunk_ok_s1 && error_s1;
    end else if (r_at_head) begin
      stay_done       = head_done_s0 || r_s1.last;
      stay_read_error = head_read_error_s0 || r_s1.resp != RESP_OKAY;
    end else begin
      stay_done       = head_done_s0;
      stay_read_error = head_read_error_s0;
    end
    if (alloc_at_next) begin
      next_done       = !read_s1;
      next_read_error = chunk_ok_s1 && error_s1;
    end else if (r_at_next) begin
      next_done       = slot_done[head_plus] || r_s1.last;
      next_read_error = slot_read_error[head_plus] || r_s1.resp != RESP_OKAY;
    end else begin
      next_done       = slot_done[head_plus];
      next_read_error = slot_read_error[head_plus];
    end
  end

  // Select the next head copy
  always_comb begin
    head_entry_next      = entry_end_s0 ? next_entry : stay_entry;
    head_done_next       = entry_end_s0 ? next_done : stay_done;
    head_read_error_next = entry_end_s0 ? next_read_error : stay_read_error;
    if (cmd_load) begin
      head_beat_next = entry_end_s0 ? next_entry.first_beat : stay_entry.first_beat;
    end else if (cmd_finish) begin
      head_beat_next = entry_end_s0 ? next_entry.first_beat + entry_beat : stay_beat;
    end else if (entry_end_s0) begin
      head_beat_next = next_entry.first_beat;
    end else if (host_item_s0) begin
      head_beat_next = stay_beat + 1'b1;
    end else begin
      head_beat_next = stay_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s0            <= '0;
      head_done_s0       <= 1'b0;
      head_read_error_s0 <= 1'b0;
      head_beat_s0       <= '0;
    end else begin
      head_s0            <= head_entry_next;
      head_done_s0       <= head_done_next;
      head_read_error_s0 <= head_read_error_next;
      head_beat_s0       <= head_beat_next;
    end
  end

  // Compare the output count with the total ahead of the step
  assign count_at_total = cmd_out_count == cmd_out_total;
  assign count_short_one = cmd_out_count + 1'b1 == cmd_out_total;

  // Drain the head slot
  // An unaligned command spends one step filling the carry before its first output beat, and
  // a command whose data fit in as many host beats as stream beats takes one fill step at the
  // end to push out the carry. A stopped command sends no further data. Each of its slots is
  // retired in one step once its read has returned, and the cut beat follows the last one, so
  // the tag still has no read outstanding when its TLAST leaves.
  assign room_s0 = OUT_FIFO_COUNT_W'(out_count + OUT_FIFO_COUNT_W'(item_d1.valid) +
      OUT_FIFO_COUNT_W'(item_d2.valid)) < OUT_FIFO_COUNT_W'(OUT_DEPTH);
  assign drain_go_s0 = cmd_active && room_s0 && !rd_err_valid && !rd_cpl_derr_valid;
  assign cut_now_s0 = cmd_cut || cmd_stopped;
  assign host_step_s0 = drain_go_s0 && !cmd_filling && slot_used != '0 && head_done_s0;
  assign host_item_s0 = host_step_s0 && !head_s0.fill && !cmd_stopped;
  assign fill_item_s0 = drain_go_s0 && cmd_filling && (cut_now_s0 || !count_at_total);
  assign cut_item_s0 = fill_item_s0 && cut_now_s0;
  assign entry_end_s0 = host_step_s0 &&
      (head_s0.fill || cmd_stopped || BEAT_COUNT_W'(entry_beat) == head_s0.beats - 1'b1);
  assign item_rot_s0 = cmd_started ? cmd_rot : (host_item_s0 && head_s0.first) ? head_s0.rot : '0;
  assign item_emits_s0 = host_item_s0 ? (cmd_started || item_rot_s0 == '0) : fill_item_s0;
  assign item_error_s0 = cmd_error || cmd_stopped ||
      (host_step_s0 && (head_read_error_s0 || head_s0.fill));
  assign new_report_s0 = host_item_s0 && head_read_error_s0 && !cmd_reported;
  assign out_count_next_s0 = cmd_out_count + OUT_COUNT_W'(item_emits_s0);
  assign filling_next_s0 = cmd_filling || (entry_end_s0 && head_s0.last);
  assign cut_next_s0 = cmd_cut || (entry_end_s0 && head_s0.cut);
  assign cmd_finish = cmd_active && filling_next_s0 &&
      (cut_now_s0 ? cut_item_s0 : item_emits_s0 ? count_short_one : count_at_total);
  assign cmd_load = command_valid && head_known && (!cmd_active || cmd_finish);

  // Follow the stops of the queue head and the drained command
  // The head's stop is looked up a cycle ahead from a flop, so a command is loaded only once
  // its head has been seen for a cycle.
  assign head_stop_s0 = stop_of(tag_stopped, cpl_rd_stop_valid, cpl_rd_stop.tag, command_head.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_known   <= 1'b0;
      head_stopped <= 1'b0;
      cmd_stopped  <= 1'b0;
    end else begin
      head_known   <= command_valid && !cmd_load;
      head_stopped <= head_stop_s0;
      if (cmd_load) begin
        cmd_stopped <= head_stopped || (cpl_rd_stop_valid && cpl_rd_stop.tag == command_head.tag);
      end else if (cpl_rd_stop_valid && cpl_rd_stop.tag == cmd_tag) begin
        cmd_stopped <= 1'b1;
      end
    end
  end

  always_comb begin
    item_s0            = '0;
    item_s0.valid      = host_item_s0 || fill_item_s0;
    item_s0.read       = host_item_s0;
    item_s0.error      = item_error_s0;
    item_s0.emits      = item_emits_s0;
    item_s0.last       = cut_item_s0 || (item_emits_s0 && count_short_one);
    item_s0.rot        = item_rot_s0;
    item_s0.tail_bytes = cmd_tail_bytes;
    item_s0.tag        = cmd_tag;
  end

  // Track the drained command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_active     <= 1'b0;
      cmd_tag        <= '0;
      cmd_fn         <= '0;
      cmd_out_total  <= '0;
      cmd_out_count  <= '0;
      cmd_tail_bytes <= '0;
      cmd_started    <= 1'b0;
      cmd_rot        <= '0;
      cmd_error      <= 1'b0;
      cmd_reported   <= 1'b0;
      cmd_filling    <= 1'b0;
      cmd_cut        <= 1'b0;
      entry_beat     <= '0;
    end else if (cmd_load) begin
      cmd_active <= 1'b1;
      cmd_tag <= command_head.tag;
      cmd_fn <= command_head.fn;
      cmd_out_total  <= OUT_COUNT_W'(command_head.length[LEN_W-1:LANE_W]) +
          OUT_COUNT_W'(command_head.length[LANE_W-1:0] != '0);
      cmd_out_count <= '0;
      cmd_tail_bytes <= command_head.length[LANE_W-1:0];
      cmd_started <= 1'b0;
      cmd_rot <= '0;
      cmd_error <= 1'b0;
      cmd_reported <= 1'b0;
      cmd_filling <= 1'b0;
      cmd_cut <= 1'b0;
      entry_beat <= '0;
    end else if (cmd_finish) begin
      cmd_active <= 1'b0;
    end else begin
      if (host_item_s0) begin
        cmd_started <= 1'b1;
        cmd_rot     <= item_rot_s0;
      end
      cmd_out_count <= out_count_next_s0;
      cmd_error     <= item_error_s0;
      cmd_reported  <= cmd_reported || new_report_s0;
      cmd_filling   <= filling_next_s0;
      cmd_cut       <= cut_next_s0;
      if (entry_end_s0) begin
        entry_beat <= '0;
      end else if (host_item_s0) begin
        entry_beat <= entry_beat + 1'b1;
      end
    end
  end

  // Register the drain pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_d1 <= '0;
      item_d2 <= '0;
    end else begin
      item_d1 <= item_s0;
      item_d2 <= item_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_d1.read) begin
      data_d2 <= buffer_rdata_d1;
    end
  end

  // Rotate to stream order and merge with the carry
  assign source_d2 = (item_d2.read && !item_d2.error) ? rotate_dwords(data_d2, item_d2.rot) : '0;

  always_comb begin
    for (int i = 0; i < DWORDS; i++) begin
      if (item_d2.rot != '0 && i < DWORDS - int'(item_d2.rot)) begin
        merged_d2[32*i+:32] = carry[32*i+:32];
      end else begin
        merged_d2[32*i+:32] = source_d2[32*i+:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_d2.valid) begin
      carry <= source_d2;
    end
  end

  always_comb begin
    beat_d2      = '0;
    beat_d2.data = item_d2.error ? '0 : merged_d2;
    beat_d2.keep = '1;
    if (item_d2.last && item_d2.tail_bytes != '0) begin
      beat_d2.keep = HSTRB_W'((HSTRB_W + 1)'(1) << item_d2.tail_bytes) - 1'b1;
    end
    beat_d2.last = item_d2.last;
    beat_d2.tid  = item_d2.tag;
    beat_d2.user = item_d2.error;
  end

  // Queue stream beats
  mbo_fifo #(
      .WIDTH($bits(rd_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_d2.valid && item_d2.emits),
      .in_ready (out_in_ready),
      .in_data  (beat_d2),
      .out_valid(h2d_tvalid),
      .out_ready(h2d_tready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign h2d_tdata = out_beat.data;
  assign h2d_tkeep = out_beat.keep;
  assign h2d_tlast = out_beat.last;
  assign h2d_tid   = out_beat.tid;
  assign h2d_tuser = out_beat.user;

  // Report a read error once per command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_valid      <= 1'b0;
      rd_err_record     <= '0;
      rd_cpl_derr_valid <= 1'b0;
      rd_cpl_derr       <= '0;
    end else begin
      if (new_report_s0) begin
        rd_err_valid            <= 1'b1;
        rd_err_record           <= '0;
        rd_err_record.code      <= ERR_DATA_READ;
        rd_err_record.fn        <= cmd_fn;
        rd_err_record.tag       <= cmd_tag;
        rd_err_record.tag_valid <= 1'b1;
      end else if (err_rd_ready) begin
        rd_err_valid <= 1'b0;
      end
      if (new_report_s0) begin
        rd_cpl_derr_valid <= 1'b1;
        rd_cpl_derr.tag   <= cmd_tag;
        rd_cpl_derr.kind  <= DERR_TRANSFER;
      end else if (cpl_rd_derr_ready) begin
        rd_cpl_derr_valid <= 1'b0;
      end
    end
  end

  // Mark tags that still owe beats
  // A command's slots have all retired by the time its TLAST leaves, so the tag then has no
  // read outstanding either.
  assign release_accept = parse_rd_release_valid && rd_parse_release_ready && release_push &&
      parse_rd_release.tag < TAG_W'(TAGS);
  assign tlast_taken = h2d_tvalid && h2d_tready && h2d_tlast && h2d_tid < TAG_W'(TAGS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      if (tlast_taken) begin
        tag_busy[h2d_tid] <= 1'b0;
      end
      if (release_accept) begin
        tag_busy[parse_rd_release.tag] <= 1'b1;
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
        tag_stopped[close_tag] <= 1'b0;
      end
      if (cpl_rd_stop_valid && cpl_rd_stop.tag < TAG_W'(TAGS)) begin
        tag_stopped[cpl_rd_stop.tag] <= 1'b1;
      end
    end
  end

  // Answer closes
  assign close_clear = close_pending && close_quiet &&
      (close_tag >= TAG_W'(TAGS) || !tag_busy[close_tag]);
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
