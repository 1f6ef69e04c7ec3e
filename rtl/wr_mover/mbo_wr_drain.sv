// Write mover drain tracking

module mbo_wr_drain
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS = PF_FUNCS,
    parameter  int CONTEXTS  = 8,
    localparam int WR_IDS   = ID_WR_NUM,
    localparam int WR_ID_W  = $clog2(WR_IDS),
    localparam int SERIAL_W = mbo_wr_pkg::WR_DESC_SERIAL_W
) (
    input logic clk,
    input logic rst_n,

    // Drain requests and answers
    input  logic     drain_valid,
    output logic     drain_ready,
    input  mbo_tag_t drain,
    input  logic     drain_hold,
    output logic     done_valid,
    output mbo_tag_t done,
    output logic     finish_valid,
    output mbo_tag_t finish,

    // Contexts of the drained tag
    input logic [CONTEXTS-1:0] ctx_match,
    input logic [CONTEXTS-1:0] ctx_close,

    // Descriptors without a write ID
    input logic [SERIAL_W-1:0] desc_pushes,
    input logic                desc_pop,

    // Write IDs
    input logic [ WR_IDS-1:0]            id_busy,
    input logic [ WR_IDS-1:0][TAG_W-1:0] id_tag,
    input logic [ WR_IDS-1:0]            id_release,
    input logic                          id_alloc,
    input logic [WR_ID_W-1:0]            id_next,
    input logic [  TAG_W-1:0]            id_alloc_tag,

    // Tagged error records made and taken
    input logic                record_write_valid,
    input logic [   TAG_W-1:0] record_write_tag,
    input logic                record_excess_valid,
    input logic [   TAG_W-1:0] record_excess_tag,
    input logic                out_valid,
    input logic                out_ready,
    input logic                out_excess,
    input logic [   TAG_W-1:0] out_tag,
    input logic                taken_valid
);

  // Match the drains the completion engine keeps outstanding
  // A finished tag closes its context at its last byte, so no context waits for a drain slot.
  localparam int DRAIN_SLOTS = 16;
  localparam int DRAIN_IDX_W = $clog2(DRAIN_SLOTS);
  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int TAG_INDEX_W = $clog2(TAGS);
  localparam int RECORDS_W = 8;

  logic     [DRAIN_SLOTS-1:0]               slot_valid;
  logic     [      TAG_W-1:0]               slot_tag      [DRAIN_SLOTS];
  logic     [DRAIN_SLOTS-1:0][CONTEXTS-1:0] slot_ctxs;
  logic     [DRAIN_SLOTS-1:0][  WR_IDS-1:0] slot_ids;
  logic                                     free_valid;
  logic     [DRAIN_IDX_W-1:0]               free_index;
  logic                                     ready_valid;
  logic     [DRAIN_IDX_W-1:0]               ready_index;
  logic     [   CONTEXTS-1:0]               accept_ctxs;
  logic     [     WR_IDS-1:0]               accept_ids;
  logic     [     WR_IDS-1:0]               id_alloc_mask;
  logic                                     drain_accept;
  logic                                     done_q;
  mbo_tag_t                                 done_tag_q;
  logic     [   SERIAL_W-1:0]               desc_pops;
  logic     [DRAIN_SLOTS-1:0]               slot_desc_wait;
  logic     [   SERIAL_W-1:0]               slot_desc_mark[DRAIN_SLOTS];
  logic     [       TAGS-1:0]               tag_record;
  logic                                     accept_record;
  logic                                     out_send;
  logic                                     taken_valid_q;
  logic     [  RECORDS_W-1:0]               records_sent;
  logic     [  RECORDS_W-1:0]               records_taken;
  logic     [  RECORDS_W-1:0]               excess_made;
  logic     [  RECORDS_W-1:0]               excess_sent;
  logic     [DRAIN_SLOTS-1:0]               slot_taken_wait;
  logic     [  RECORDS_W-1:0]               slot_taken_mark [DRAIN_SLOTS];
  logic     [DRAIN_SLOTS-1:0]               slot_excess_wait;
  logic     [  RECORDS_W-1:0]               slot_excess_mark[DRAIN_SLOTS];
  logic     [DRAIN_SLOTS-1:0]               slot_out_held;

  // Hold a drain while a beat of its tag waits at the input
  assign drain_ready  = free_valid && !drain_hold;
  assign drain_accept = drain_valid && drain_ready;

  // Find a free slot and a finished drain
  always_comb begin
    free_valid  = 1'b0;
    free_index  = '0;
    ready_valid = 1'b0;
    ready_index = '0;
    for (int d = DRAIN_SLOTS - 1; d >= 0; d--) begin
      if (!slot_valid[d]) begin
        free_valid = 1'b1;
        free_index = DRAIN_IDX_W'(d);
      end
      if (slot_valid[d] && slot_ctxs[d] == '0 && slot_ids[d] == '0 && !slot_desc_wait[d] &&
          !slot_taken_wait[d] && !slot_excess_wait[d] && !slot_out_held[d]) begin
        ready_valid = 1'b1;
        ready_index = DRAIN_IDX_W'(d);
      end
    end
  end

  // Snapshot the contexts and writes of the drained tag
  always_comb begin
    accept_ctxs = ctx_match & ~ctx_close;
    for (int i = 0; i < WR_IDS; i++) begin
      id_alloc_mask[i] = id_alloc && id_next == WR_ID_W'(i);
      accept_ids[i] = ((id_busy[i] && id_tag[i] == drain.tag) ||
          (id_alloc_mask[i] && id_alloc_tag == drain.tag)) && !id_release[i];
    end
  end

  // Count the descriptors that have taken a write ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pops <= '0;
    end else if (desc_pop) begin
      desc_pops <= desc_pops + 1'b1;
    end
  end

  // Wait for every descriptor queued when a context of the tag closed
  // A closed context's last descriptors can still wait in the queue, where no tag is seen.
  // The slot marks the push count and waits until as many descriptors have taken a write ID,
  // which then count among its IDs. The drain's own accept marks the queue in the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_desc_wait <= '0;
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        slot_desc_mark[d] <= '0;
      end
    end else begin
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        if ((drain_accept && free_index == DRAIN_IDX_W'(d)) ||
            (slot_valid[d] && (slot_ctxs[d] & ctx_close) != '0)) begin
          slot_desc_wait[d] <= desc_pushes != desc_pops;
          slot_desc_mark[d] <= desc_pushes;
        end else if (desc_pops == slot_desc_mark[d]) begin
          slot_desc_wait[d] <= 1'b0;
        end
      end
    end
  end

  // Count the tagged records at each stage
  // Tagged records leave the mover and reach the port in the order they are sent, so a count
  // of sends marks a record and the count of takes reaches that mark once it is taken. The
  // excess records wait in the request engine's queue in order as well. The taken pulse comes
  // straight from the merge output handshake, so register it.
  assign out_send = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
      records_sent  <= '0;
      records_taken <= '0;
      excess_made   <= '0;
      excess_sent   <= '0;
    end else begin
      taken_valid_q <= taken_valid;
      records_sent  <= records_sent + RECORDS_W'(out_send);
      records_taken <= records_taken + RECORDS_W'(taken_valid_q);
      excess_made   <= excess_made + RECORDS_W'(record_excess_valid);
      excess_sent   <= excess_sent + RECORDS_W'(out_send && out_excess);
    end
  end

  // Mark tags with a record since their last drain
  // The clear at the drain answer comes last, so it wins over a record of the same cycle. That
  // record was queued while the slot became ready and belongs to the drained command, and a
  // mark left by it would make the tag's next drain wait for every record outstanding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_record <= '0;
    end else begin
      if (record_write_valid && record_write_tag < TAG_W'(TAGS)) begin
        tag_record[record_write_tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
      if (record_excess_valid && record_excess_tag < TAG_W'(TAGS)) begin
        tag_record[record_excess_tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
      if (done_q && done_tag_q.tag < TAG_W'(TAGS)) begin
        tag_record[done_tag_q.tag[TAG_INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Wait for the records of the slot's own tag
  // A B error record leaves its write ID for the output register, and the slot keeps the ID
  // until then, so after that only the register and the sent records remain. A drain of a
  // marked tag cannot tell which earlier records are its own, so it waits for every record
  // sent or queued before its accept, which the output FIFO and the record queue bound. Later
  // records are matched by tag. A tag at or above TAGS has no mark and always waits this way.
  assign accept_record = drain.tag >= TAG_W'(TAGS) || tag_record[drain.tag[TAG_INDEX_W-1:0]] ||
      (record_write_valid && record_write_tag == drain.tag) ||
      (record_excess_valid && record_excess_tag == drain.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken_wait  <= '0;
      slot_excess_wait <= '0;
      slot_out_held    <= '0;
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        slot_taken_mark[d]  <= '0;
        slot_excess_mark[d] <= '0;
      end
    end else begin
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        if (drain_accept && free_index == DRAIN_IDX_W'(d)) begin
          slot_taken_wait[d]  <= accept_record;
          slot_taken_mark[d]  <= records_sent + RECORDS_W'(out_send);
          slot_excess_wait[d] <= accept_record;
          slot_excess_mark[d] <= excess_made + RECORDS_W'(record_excess_valid);
          slot_out_held[d]    <= out_valid && !out_ready && out_tag == drain.tag;
        end else begin
          if (out_send && out_tag == slot_tag[d]) begin
            slot_taken_wait[d] <= 1'b1;
            slot_taken_mark[d] <= records_sent + 1'b1;
          end else if (records_taken == slot_taken_mark[d]) begin
            slot_taken_wait[d] <= 1'b0;
          end
          if (record_excess_valid && record_excess_tag == slot_tag[d]) begin
            slot_excess_wait[d] <= 1'b1;
            slot_excess_mark[d] <= excess_made + 1'b1;
          end else if (excess_sent == slot_excess_mark[d]) begin
            slot_excess_wait[d] <= 1'b0;
          end
          slot_out_held[d] <= out_valid && !out_ready && out_tag == slot_tag[d];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_ctxs  <= '0;
      slot_ids   <= '0;
      done_q     <= 1'b0;
      done_tag_q <= '0;
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        slot_tag[d] <= '0;
      end
    end else begin
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        if (drain_accept && free_index == DRAIN_IDX_W'(d)) begin
          slot_valid[d] <= 1'b1;
          slot_tag[d]   <= drain.tag;
          slot_ctxs[d]  <= accept_ctxs;
          slot_ids[d]   <= accept_ids;
        end else begin
          slot_ctxs[d] <= slot_ctxs[d] & ~ctx_close;
          slot_ids[d] <= (slot_ids[d] |
              (id_alloc_mask & {WR_IDS{id_alloc_tag == slot_tag[d]}})) & ~id_release;
          if (ready_valid && ready_index == DRAIN_IDX_W'(d)) begin
            slot_valid[d] <= 1'b0;
          end
        end
      end
      done_q         <= ready_valid;
      done_tag_q.tag <= slot_tag[ready_index];
    end
  end

  assign done_valid   = done_q;
  assign done         = done_tag_q;
  assign finish_valid = ready_valid;
  assign finish.tag   = slot_tag[ready_index];

endmodule
