// Read mover slot table

module mbo_rd_mover_slot
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
#(
    parameter  int SLOTS        = RD_SLOTS,
    localparam int SLOT_W       = $clog2(SLOTS),
    localparam int SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Chunk responses
    input logic           walk_rd_rsp_valid,
    input mbo_chunk_rsp_t walk_rd_rsp,
    input logic           tag_slot_rsp_stop_s0,
    input logic           req_slot_first_s1,

    // Stops from the completion engine
    input logic     cpl_rd_stop_valid,
    input mbo_tag_t cpl_rd_stop,

    // Host port reads
    output logic    rd_hport_ar_valid,
    input  logic    hport_rd_ar_ready,
    output mbo_ax_t rd_hport_ar,
    input  logic    hport_rd_r_valid,
    input  mbo_r_t  hport_rd_r,
    output logic    [SLOTS-1:0] slot_stopped,

    // Request credits and stops
    output logic [SLOT_COUNT_W-1:0] slot_req_used,
    output logic [  AR_COUNT_W-1:0] slot_req_ar_count,
    output logic                    slot_req_rsp_valid_s1,
    output logic [       TAG_W-1:0] slot_req_rsp_tag_s1,
    output logic                    slot_req_rsp_end_s1,

    // Head slot for the drain
    output logic                  slot_drain_head_valid,
    output rd_slot_t              slot_drain_head_s0,
    output logic                  slot_drain_head_done_s0,
    output logic                  slot_drain_head_read_error_s0,
    output logic                  slot_drain_head_dropped_s0,
    input  logic                  drain_slot_read_s0,
    input  logic                  drain_slot_entry_end_s0,
    input  logic     [BEAT_W-1:0] drain_slot_entry_beat,
    input  logic                  drain_command_load,
    input  logic                  drain_slot_finish_s0,

    // Buffer read data
    output logic [HDATA_W-1:0] slot_out_data_d1
);

  localparam int BUFFER_DEPTH = SLOTS * SLOT_BEATS;

  // Step a slot pointer round the ring
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  logic                              rsp_valid_s1;
  mbo_chunk_rsp_t                    rsp_s1;
  logic                              rsp_stopped_s1;
  logic                              resp_ended;
  logic                              resp_error;
  logic           [       TAG_W-1:0] resp_tag;
  logic                              ended_s1;
  logic                              error_s1;
  logic                              chunk_ok_s1;
  logic                              fill_s1;
  logic                              allocate_s1;
  logic                              read_s1;
  logic           [BEAT_COUNT_W-1:0] beats_s1;
  rd_slot_t                          entry_s1;
  rd_ar_entry_t                      ar_entry_s1;
  logic                              cut_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The AR queue ready is only watched by the bound assertions.
  logic                              ar_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                              ar_drop;
  logic           [      SLOT_W-1:0] ar_drop_slot;
  logic                              drop_valid_s1;
  logic                              alloc_stopped_s1;
  logic           [      SLOT_W-1:0] drop_slot_s1;

  rd_slot_t                          slot_entry           [SLOTS];
  logic           [      BEAT_W-1:0] slot_next_beat       [SLOTS];
  logic           [       SLOTS-1:0] slot_done;
  logic           [       SLOTS-1:0] slot_read_error;
  logic           [       SLOTS-1:0] slot_dropped;
  logic           [      SLOT_W-1:0] alloc_ptr;
  logic           [      SLOT_W-1:0] head_ptr;
  logic           [      SLOT_W-1:0] head_plus;
  logic           [SLOT_COUNT_W-1:0] slot_used;

  logic                              r_valid_s1;
  mbo_r_t                            r_s1;
  logic           [      SLOT_W-1:0] r_slot_s1;
  logic                              r_error_s1;
  logic                              r_error_match_s1;

  rd_slot_t                          head_s0;
  logic                              head_done_s0;
  logic                              head_read_error_s0;
  logic                              head_dropped_s0;
  logic           [      BEAT_W-1:0] head_beat_s0;
  logic                              alloc_at_head;
  logic                              alloc_at_next;
  logic                              r_at_head;
  logic                              r_at_next;
  logic                              drop_at_head;
  logic                              drop_at_next;
  rd_slot_t                          stay_entry;
  rd_slot_t                          next_entry;
  logic           [      BEAT_W-1:0] stay_beat;
  logic                              stay_done;
  logic                              next_done;
  logic                              stay_read_error;
  logic                              next_read_error;
  logic                              stay_dropped;
  logic                              next_dropped;
  rd_slot_t                          head_entry_next;
  logic                              head_done_next;
  logic                              head_read_error_next;
  logic                              head_dropped_next;
  logic           [      BEAT_W-1:0] head_beat_next;

  // Register walker responses
  // The stop of the response tag is looked up on the way in, so the classification below
  // starts from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1   <= 1'b0;
      rsp_stopped_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= walk_rd_rsp_valid;
      if (walk_rd_rsp_valid) begin
        rsp_stopped_s1 <= tag_slot_rsp_stop_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_rd_rsp_valid) begin
      rsp_s1 <= walk_rd_rsp;
    end
  end

  assign slot_req_rsp_valid_s1 = rsp_valid_s1;
  assign slot_req_rsp_tag_s1 = rsp_s1.tag;
  assign slot_req_rsp_end_s1 = rsp_s1.status != CHUNK_OK || rsp_s1.last || rsp_stopped_s1;

  // Classify the response
  // After a command's last chunk, or after a chunk the walker refused, the remaining responses
  // of that command are dropped. After a read error no further reads are issued for it. A chunk
  // of a stopped tag is taken as a cut fill, so it starts no read.
  assign ended_s1 = !req_slot_first_s1 && resp_ended;
  assign error_s1 = !req_slot_first_s1 && resp_error;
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
    entry_s1.first      = req_slot_first_s1;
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
      if (rsp_valid_s1 && req_slot_first_s1) begin
        resp_tag   <= rsp_s1.tag;
        resp_error <= 1'b0;
      end else if (r_error_match_s1) begin
        resp_error <= 1'b1;
      end
    end
  end

  // Queue the read of the new slot
  // Queued reads of a stopped tag, or of a tag whose walker answer was a cut, are dropped
  // before they reach the host port, and their slots are marked done without data.
  always_comb begin
    ar_entry_s1         = '0;
    ar_entry_s1.ar.id   = HID_W'(ID_RD_BASE) + HID_W'(alloc_ptr);
    ar_entry_s1.ar.addr = {rsp_s1.addr[HADDR_W-1:LANE_W], LANE_W'(0)};
    ar_entry_s1.ar.len  = HLEN_W'(beats_s1 - 1'b1);
    ar_entry_s1.ar.fn   = rsp_s1.fn;
    ar_entry_s1.tag     = rsp_s1.tag;
    ar_entry_s1.slot    = RD_SLOT_W'(alloc_ptr);
  end

  assign cut_s1 = fill_s1 && entry_s1.cut;

  mbo_rd_mover_ar #(
      .SLOTS(SLOTS)
  ) u_ar (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (read_s1),
      .push_ready       (ar_in_ready),
      .push_entry       (ar_entry_s1),
      .count            (slot_req_ar_count),
      .stop_valid       (cpl_rd_stop_valid),
      .stop_tag         (cpl_rd_stop.tag),
      .cut_valid        (cut_s1),
      .cut_tag          (rsp_s1.tag),
      .rd_hport_ar_valid(rd_hport_ar_valid),
      .hport_rd_ar_ready(hport_rd_ar_ready),
      .rd_hport_ar      (rd_hport_ar),
      .drop_valid       (ar_drop),
      .drop_slot        (ar_drop_slot)
  );

  // Register dropped reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_s1 <= 1'b0;
      drop_slot_s1  <= '0;
    end else begin
      drop_valid_s1 <= ar_drop;
      if (ar_drop) begin
        drop_slot_s1 <= ar_drop_slot;
      end
    end
  end

  // Mark the slots of stopped tags
  // The host port cancels a read of a marked slot that is not yet on offer. A stop in cycle S
  // marks every slot of its tag from cycle S + 1, the cycle in which the AR queue kills it.
  assign alloc_stopped_s1 = rsp_stopped_s1 || (cpl_rd_stop_valid && cpl_rd_stop.tag == rsp_s1.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_stopped <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (allocate_s1 && alloc_ptr == SLOT_W'(i)) begin
          slot_stopped[i] <= alloc_stopped_s1;
        end else if (cpl_rd_stop_valid && cpl_rd_stop.tag == slot_entry[i].tag) begin
          slot_stopped[i] <= 1'b1;
        end
      end
    end
  end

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
      slot_dropped    <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_next_beat[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (allocate_s1 && alloc_ptr == SLOT_W'(i)) begin
          slot_done[i]       <= !read_s1;
          slot_read_error[i] <= chunk_ok_s1 && error_s1;
          slot_dropped[i]    <= 1'b0;
          slot_next_beat[i]  <= entry_s1.first_beat;
        end else if (r_valid_s1 && r_slot_s1 == SLOT_W'(i)) begin
          slot_done[i]       <= slot_done[i] || r_s1.last;
          slot_read_error[i] <= slot_read_error[i] || r_s1.resp != RESP_OKAY;
          slot_next_beat[i]  <= slot_next_beat[i] + 1'b1;
        end else if (drop_valid_s1 && drop_slot_s1 == SLOT_W'(i)) begin
          slot_done[i]    <= 1'b1;
          slot_dropped[i] <= 1'b1;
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
      if (drain_slot_entry_end_s0) begin
        head_ptr  <= head_plus;
        head_plus <= next_slot(head_plus);
      end
      if (allocate_s1 != drain_slot_entry_end_s0) begin
        slot_used <= allocate_s1 ? slot_used + 1'b1 : slot_used - 1'b1;
      end
    end
  end

  assign slot_req_used = slot_used;
  assign slot_drain_head_valid = slot_used != '0;

  // Reassemble read data
  // Built from 1R1W tiles, so the beat written from R and the beat read by the drain never
  // contend and the drain runs every cycle whatever the interleaving of read data.
  mbo_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(HDATA_W)
  ) u_buffer (
      .clk  (clk),
      .re   (drain_slot_read_s0),
      .raddr({head_ptr, head_beat_s0}),
      .rdata(slot_out_data_d1),
      .we   (r_valid_s1),
      .waddr({r_slot_s1, slot_next_beat[r_slot_s1]}),
      .wdata(r_s1.data)
  );

  // Keep a copy of the head slot
  // The copy and the buffer read address are flops, so the drain decision starts from registers
  // instead of a select across every slot. Both the current head and the one after it are
  // selected ahead of the step, and the step only picks between them.
  assign alloc_at_head = allocate_s1 && alloc_ptr == head_ptr;
  assign alloc_at_next = allocate_s1 && alloc_ptr == head_plus;
  assign r_at_head = r_valid_s1 && r_slot_s1 == head_ptr;
  assign r_at_next = r_valid_s1 && r_slot_s1 == head_plus;
  assign drop_at_head = drop_valid_s1 && drop_slot_s1 == head_ptr;
  assign drop_at_next = drop_valid_s1 && drop_slot_s1 == head_plus;

  assign stay_entry = alloc_at_head ? entry_s1 : head_s0;
  assign next_entry = alloc_at_next ? entry_s1 : slot_entry[head_plus];
  assign stay_beat = alloc_at_head ? entry_s1.first_beat + drain_slot_entry_beat : head_beat_s0;

  always_comb begin
    stay_dropped = head_dropped_s0;
    next_dropped = slot_dropped[head_plus];
    if (alloc_at_head) begin
      stay_done       = !read_s1;
      stay_read_error = chunk_ok_s1 && error_s1;
      stay_dropped    = 1'b0;
    end else if (r_at_head) begin
      stay_done       = head_done_s0 || r_s1.last;
      stay_read_error = head_read_error_s0 || r_s1.resp != RESP_OKAY;
    end else if (drop_at_head) begin
      stay_done       = 1'b1;
      stay_read_error = head_read_error_s0;
      stay_dropped    = 1'b1;
    end else begin
      stay_done       = head_done_s0;
      stay_read_error = head_read_error_s0;
    end
    if (alloc_at_next) begin
      next_done       = !read_s1;
      next_read_error = chunk_ok_s1 && error_s1;
      next_dropped    = 1'b0;
    end else if (r_at_next) begin
      next_done       = slot_done[head_plus] || r_s1.last;
      next_read_error = slot_read_error[head_plus] || r_s1.resp != RESP_OKAY;
    end else if (drop_at_next) begin
      next_done       = 1'b1;
      next_read_error = slot_read_error[head_plus];
      next_dropped    = 1'b1;
    end else begin
      next_done       = slot_done[head_plus];
      next_read_error = slot_read_error[head_plus];
    end
  end

  // Select the next head copy
  always_comb begin
    head_entry_next      = drain_slot_entry_end_s0 ? next_entry : stay_entry;
    head_done_next       = drain_slot_entry_end_s0 ? next_done : stay_done;
    head_read_error_next = drain_slot_entry_end_s0 ? next_read_error : stay_read_error;
    head_dropped_next    = drain_slot_entry_end_s0 ? next_dropped : stay_dropped;
    if (drain_command_load) begin
      head_beat_next = drain_slot_entry_end_s0 ? next_entry.first_beat : stay_entry.first_beat;
    end else if (drain_slot_finish_s0) begin
      head_beat_next = drain_slot_entry_end_s0 ? next_entry.first_beat + drain_slot_entry_beat :
          stay_beat;
    end else if (drain_slot_entry_end_s0) begin
      head_beat_next = next_entry.first_beat;
    end else if (drain_slot_read_s0) begin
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
      head_dropped_s0    <= 1'b0;
      head_beat_s0       <= '0;
    end else begin
      head_s0            <= head_entry_next;
      head_done_s0       <= head_done_next;
      head_read_error_s0 <= head_read_error_next;
      head_dropped_s0    <= head_dropped_next;
      head_beat_s0       <= head_beat_next;
    end
  end

  assign slot_drain_head_s0 = head_s0;
  assign slot_drain_head_done_s0 = head_done_s0;
  assign slot_drain_head_read_error_s0 = head_read_error_s0;
  assign slot_drain_head_dropped_s0 = head_dropped_s0;

endmodule
