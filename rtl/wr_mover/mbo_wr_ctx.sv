// Write mover context table

module mbo_wr_ctx
  import mbo_pkg::*;
  import mbo_wr_pkg::*;
#(
    parameter  int CONTEXTS = WR_CONTEXTS,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int RING_W   = WR_RING_W,
    localparam int DWORD_W  = WR_DWORD_W,
    localparam int LANE_W   = WR_LANE_W,
    localparam int BEATS_W  = WR_OUT_BEATS_W
) (
    input logic clk,
    input logic rst_n,

    // D2H stream
    input  logic               d2h_tvalid,
    output logic               d2h_tready,
    input  logic [HDATA_W-1:0] d2h_tdata,
    input  logic               d2h_tlast,
    input  logic [  TAG_W-1:0] d2h_tid,

    // Ring writes
    output logic               buf_write,
    output logic [  CTX_W-1:0] buf_write_ctx,
    output logic [ RING_W-1:0] buf_write_beat,
    output logic [HDATA_W-1:0] buf_write_data,

    // Context state for the request engine
    output wr_ctx_t [CONTEXTS-1:0]              ctx_state,
    output logic    [CONTEXTS-1:0]              ctx_want_walk,
    output logic    [CONTEXTS-1:0]              ctx_want_drop,
    output logic    [CONTEXTS-1:0]              ctx_want_push,
    output logic    [CONTEXTS-1:0][CHUNK_W-1:0] ctx_max_bytes,

    // Request engine updates
    input logic [CONTEXTS-1:0] ctx_walking,
    input logic                rsp_take,
    input logic                rsp_ok,
    input logic                rsp_closed,
    input logic                rsp_check,
    input logic                rsp_evict,
    input logic                rsp_last,
    input logic [   CTX_W-1:0] rsp_ctx,
    input logic [    FN_W-1:0] rsp_fn,
    input logic                rsp_probe,
    input logic [    RING_W:0] rsp_slot_req,
    input logic [ DWORD_W-1:0] rsp_slot_dword,
    input logic [ HADDR_W-1:0] rsp_addr,
    input logic [ CHUNK_W-1:0] rsp_length,
    input logic [CONTEXTS-1:0] drop_grant,
    input logic                drop_record,
    input logic [    RING_W:0] drop_to,
    input logic                grant_push,

    // Ring release by the W reader
    input logic             release_valid,
    input logic [CTX_W-1:0] release_ctx,
    input logic [ RING_W:0] release_to,

    // Drain
    input  logic                drain_valid,
    input  logic [   TAG_W-1:0] drain_tag,
    output logic                drain_hold,
    output logic [CONTEXTS-1:0] ctx_drain_match,
    output logic [CONTEXTS-1:0] ctx_close,

    // Eviction
    output logic             evict_ready,
    output logic [CTX_W-1:0] evict_ctx,
    output logic             evict
);

  localparam int RING_BEATS = WR_RING_BEATS;
  localparam int AVAIL_W = WR_AVAIL_W;
  localparam int IDLE_LIMIT = 256;
  localparam int IDLE_W = $clog2(IDLE_LIMIT);
  localparam int CHECK_PERIOD = 4096;
  localparam int CHECK_W = $clog2(CHECK_PERIOD);
  localparam int PAIRS = CONTEXTS * (CONTEXTS - 1) / 2;
  localparam int REQ_SUM_W = RING_W + 1 + LANE_W;
  localparam int ROUND_UP_BYTES = HBEAT_BYTES - 4;
  localparam int BLOCK_W = $clog2(CHUNK_BYTES);

  // Number each pair of contexts c < j
  function automatic int pair_of(input int c, input int j);
    return c * CONTEXTS - c * (c + 1) / 2 + j - c - 1;
  endfunction

  // Held part of a context
  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [RING_W-1:0]  beat;
    logic [DWORD_W-1:0] dword;
    logic [BEATS_W-1:0] beats_m1;
    logic [LANE_W-1:0]  lane;
  } hold_part_t;

  // Beat held at the input
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic               last;
    logic [HDATA_W-1:0] data;
  } in_beat_t;

  wr_ctx_t                                   ctx             [CONTEXTS];
  wr_ctx_t                                   ctx_q           [CONTEXTS];
  hold_part_t                                hold_part       [CONTEXTS];
  logic     [    CONTEXTS-1:0]               ctx_valid;
  logic     [    CONTEXTS-1:0]               ctx_match_q;
  logic     [    CONTEXTS-1:0]               ctx_room;
  logic     [    CONTEXTS-1:0]               ctx_room_q;
  logic     [    CONTEXTS-1:0]               ctx_kept;
  logic     [    CONTEXTS-1:0]               ctx_leaving;
  logic     [    CONTEXTS-1:0]               ctx_flushing;
  logic     [    CONTEXTS-1:0]               ctx_flush_start;
  logic     [    CONTEXTS-1:0]               ctx_drained;
  logic     [    CONTEXTS-1:0]               ctx_drained_q;
  logic     [    CONTEXTS-1:0]               ctx_updated;
  logic     [    CONTEXTS-1:0]               want_walk;
  logic     [    CONTEXTS-1:0]               want_drop;
  logic     [    CONTEXTS-1:0]               want_push;
  logic     [    CONTEXTS-1:0]               want_probe;
  logic     [    CONTEXTS-1:0]               ctx_held;
  logic     [    CONTEXTS-1:0]               ctx_packet_end;
  logic     [    CONTEXTS-1:0]               ctx_requested;
  logic     [    CONTEXTS-1:0]               ctx_empty;
  logic     [    CONTEXTS-1:0]               probe_due;
  logic     [    CONTEXTS-1:0]               push_due;
  logic     [    CONTEXTS-1:0]               data_due;
  logic     [    CONTEXTS-1:0]               close_due;
  logic     [    CONTEXTS-1:0]               ctx_work;
  logic     [    CONTEXTS-1:0]               ctx_work_unchecked;
  logic     [    CONTEXTS-1:0]               ctx_answered;
  logic     [    CONTEXTS-1:0]               ctx_changed;
  logic     [        RING_W:0]               answer_write;
  logic     [        RING_W:0]               answer_flush_to;
  logic     [        RING_W:0]               answer_flush_left;
  logic     [        RING_W:0]               answer_avail_beats;
  logic     [     AVAIL_W-1:0]               answer_avail_bytes;
  logic                                      answer_live;
  logic                                      answer_was_flushing;
  logic                                      answer_flushing;
  logic                                      answer_hold_out;
  logic                                      answer_packet_end;
  logic                                      answer_work;
  logic     [    CONTEXTS-1:0]               cursor_changed;
  logic     [    CONTEXTS-1:0]               work_next;
  logic     [    CONTEXTS-1:0]               leaving_next;
  logic     [    CONTEXTS-1:0]               kept_next;
  logic                                      in_valid_next;
  logic                                      evict_open_next;
  logic                                      evict_ready_q;
  logic                                      rsp_check_open;
  logic                                      all_idle;
  // Read only by the performance probe of the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      busy_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [        RING_W:0]               ctx_used        [CONTEXTS];
  logic     [        RING_W:0]               hold_start      [CONTEXTS];
  logic     [        RING_W:0]               ctx_flush_left  [CONTEXTS];
  logic     [        RING_W:0]               ctx_avail_beats [CONTEXTS];
  logic     [     AVAIL_W-1:0]               ctx_avail_bytes [CONTEXTS];
  logic     [    CONTEXTS-1:0]               free_candidate;
  logic     [    CONTEXTS-1:0]               free_onehot;
  logic                                      free_valid_q;
  logic     [    CONTEXTS-1:0]               free_onehot_q;
  logic     [       CTX_W-1:0]               free_index;
  logic     [       CTX_W-1:0]               free_index_q;
  logic     [    CONTEXTS-1:0]               in_onehot;
  logic     [       TAG_W-1:0]               next_tag;
  logic     [    CONTEXTS-1:0]               match_next;
  logic     [    CONTEXTS-1:0]               alloc_onehot;
  logic     [       CTX_W-1:0]               in_hit_index;
  logic     [      RING_W-1:0]               in_slot;
  logic                                      in_valid;
  in_beat_t                                  in_beat;
  logic                                      in_hit;
  logic                                      in_take;
  logic                                      in_alloc;
  logic     [    CONTEXTS-1:0][CONTEXTS-1:0] recent;
  logic     [       PAIRS-1:0]               pair_newer;
  logic     [    CONTEXTS-1:0]               victim_pick;
  logic     [       CTX_W-1:0]               victim;
  logic     [       CTX_W-1:0]               victim_q;
  logic     [    CONTEXTS-1:0]               victim_mark;
  logic     [    CONTEXTS-1:0]               victim_flush;
  logic                                      victim_ready;
  logic                                      victim_room;
  logic                                      evict_due;
  logic                                      evict_due_q;
  logic                                      evict_start;
  logic                                      evict_open;
  logic                                      evict_arm;
  logic                                      evict_take;
  logic                                      evict_again;
  logic                                      victim_behind;
  logic                                      check_start;
  logic     [    CONTEXTS-1:0]               ctx_known_open;
  logic     [     CHECK_W-1:0]               check_count;
  logic                                      check_expire;
  logic                                      check_expire_q;
  logic     [      IDLE_W-1:0]               idle_count;
  logic                                      idle_flush;
  logic     [     BLOCK_W-1:0]               rsp_end;
  logic                                      rsp_keep;
  logic     [      LANE_W-1:0]               rsp_lane;
  logic     [     BEATS_W-1:0]               rsp_beats_m1;
  logic     [     DWORD_W-1:0]               rsp_new_dword;
  logic     [        RING_W:0]               rsp_req_next;
  logic                                      rsp_held;
  logic     [     BEATS_W-1:0]               rsp_held_beat;
  logic     [     BEATS_W-1:0]               rsp_start_beat;

  // Input register
  assign d2h_tready = !in_valid || in_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (d2h_tready) begin
      in_valid <= d2h_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (d2h_tvalid && d2h_tready) begin
      in_beat <= '{tag: d2h_tid, last: d2h_tlast, data: d2h_tdata};
    end
  end

  // Match the next input beat against the next context tags
  // The match is registered with the beat, so a context that closes or opens in this cycle
  // is taken into account here. A held beat is matched again in every cycle.
  assign next_tag = d2h_tready ? d2h_tid : in_beat.tag;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_valid[c]    = ctx[c].valid;
      alloc_onehot[c] = in_alloc && in_onehot[c];
      match_next[c]   = (alloc_onehot[c] && in_beat.tag == d2h_tid) ||
          (ctx[c].valid && !ctx_close[c] && ctx[c].tag == next_tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_match_q <= '0;
    end else begin
      ctx_match_q <= match_next;
    end
  end

  // Keep one beat of ring room in hand
  // Room is judged a cycle early, so a context counts as having room only while two beats
  // are still free.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_used[c] = ctx[c].write - ctx[c].free;
      ctx_room[c] = ctx_used[c] < (RING_W + 1)'(RING_BEATS - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_room_q <= '0;
    end else begin
      ctx_room_q <= ctx_room;
    end
  end

  // Pick a free context for the next new tag
  // A context that closes in this cycle is offered in the next one. The room of a closed
  // context can only grow, and a closing context was not written in the last cycle, so last
  // cycle's room is enough. An evicted context is offered in the cycle after its held part
  // is written, when it closes, because no other context can be free during an eviction.
  always_comb begin
    free_candidate = (~ctx_valid | ctx_close) & ctx_room_q & ~alloc_onehot;
    free_onehot    = free_candidate & ~(free_candidate - 1'b1);
    free_index     = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (free_onehot[c]) begin
        free_index = free_index | CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= 1'b0;
      free_onehot_q <= '0;
      free_index_q  <= '0;
    end else begin
      free_valid_q  <= free_candidate != '0 || evict_take;
      free_onehot_q <= free_onehot | (victim_mark & {CONTEXTS{evict_take}});
      free_index_q  <= free_index | (evict_take ? victim_q : '0);
    end
  end

  // Take the beat into its context or a free one
  always_comb begin
    in_hit_index = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_match_q[c]) begin
        in_hit_index = in_hit_index | CTX_W'(c);
      end
    end
  end

  assign in_hit    = ctx_match_q != '0;
  assign in_take   = in_valid && (in_hit ? (ctx_match_q & ctx_room_q) != '0 : free_valid_q);
  assign in_alloc  = in_take && !in_hit;
  assign in_onehot = in_hit ? ctx_match_q : free_onehot_q;

  always_comb begin
    in_slot = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      in_slot = in_slot | (in_onehot[c] ? ctx[c].write[RING_W-1:0] : '0);
    end
  end

  assign buf_write      = in_take;
  assign buf_write_ctx  = in_hit ? in_hit_index : free_index_q;
  assign buf_write_beat = in_slot;
  assign buf_write_data = in_beat.data;

  // Pick the least recently written open context
  always_comb begin
    victim = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_kept[c] = ctx[c].valid && !ctx_leaving[c];
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      victim_pick[c] = ctx_kept[c] && (recent[c] & ctx_kept) == '0;
      if (victim_pick[c]) begin
        victim = victim | CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_due_q <= 1'b0;
      victim_q    <= '0;
    end else begin
      evict_due_q <= evict_due;
      if (evict_start) begin
        victim_q <= victim;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      victim_mark[c] = victim_q == CTX_W'(c);
    end
  end

  // Evict the least recently written context when a new tag finds every context open
  // The victim sends a check at once, alongside the checks of the held parts. Its open answer
  // writes its held part only if that answer is the only one owed and no other context has
  // work left or is closing. A context that would free itself, such as that of a tag that has
  // sent its last byte, has then closed, so only a tag that still waits for its own data is
  // cut. The walker answers in order, so the requests ahead of the check have been answered by
  // then. An answer that finds the contexts unsettled leaves the part held, and the victim
  // checks again. The input is stalled meanwhile, so the contexts settle.
  assign evict_due      = in_valid && !in_hit && ctx_kept == '1;
  assign evict_start    = evict_due && !evict_due_q;
  assign evict_open     = evict_due && evict_due_q && !check_expire_q;
  assign evict_arm      = evict_open && all_idle && ctx_walking == '0;
  assign victim_ready   = (victim_mark & ctx_requested) != '0;
  assign victim_room    = (victim_mark & ctx_room) != '0;
  assign evict_ready    = evict_ready_q;
  assign evict_ctx      = victim_q;
  assign evict          = rsp_take && rsp_ok && rsp_check && rsp_evict;
  assign evict_take     = evict && victim_room;
  assign evict_again    = rsp_ok && rsp_check && evict_due && evict_due_q && victim_ready &&
      !rsp_evict;
  assign check_start    = evict_start || (evict_due && check_expire_q);

  // Flush the victim and send its check at the start, and again once every context is idle
  // The flush requests any beats of the victim's ring, so the ring is fully requested when the
  // contexts settle.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      victim_flush[c] = (evict_start && victim_pick[c]) || (evict_arm && victim_mark[c]);
    end
  end

  // Check the held parts before the eviction
  // A tag closed for data after its part was held keeps the context until its drain, which
  // can come at any time. Each context that holds a part of a live tag and has had no open
  // answer in the present check period sends one zero-byte request. A closed answer drops the
  // part and frees the context, so the new tag takes it and no live tag is cut. An open answer
  // leaves the part held. Checking every held part at every eviction would stall the input
  // for dozens of walker round trips each time, so an open answer of any request spares its
  // context until the period ends, which bounds the checks to one per context a period. A
  // period that ends during an eviction starts the checks again.
  assign check_expire = check_count == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_count    <= '0;
      check_expire_q <= 1'b0;
    end else begin
      check_count    <= check_count + 1'b1;
      check_expire_q <= check_expire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_known_open <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (check_expire || alloc_onehot[c]) begin
          ctx_known_open[c] <= 1'b0;
        end else if (rsp_take && rsp_ok && rsp_ctx == CTX_W'(c)) begin
          ctx_known_open[c] <= 1'b1;
        end
      end
    end
  end

  // Find the work each context has left besides a request in flight
  // The eviction reads this only while no other context has a request in flight, so the
  // in-flight flags of the request engine stay off its path. A held part that is being
  // written counts as work, because only a context that has finished or failed writes one
  // without the walker.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_work[c] = (ctx[c].valid && ctx[c].mode == MODE_LIVE && (probe_due[c] || data_due[c])) ||
          push_due[c] || want_drop[c] || close_due[c];
      ctx_work_unchecked[c] = (ctx[c].valid && ctx[c].mode == MODE_LIVE && (data_due[c] ||
          (ctx_held[c] && ((ctx[c].hold_out && !ctx_flushing[c]) ||
          (ctx_flush_start[c] && ctx_avail_bytes[c] == '0))))) ||
          push_due[c] || want_drop[c] || close_due[c];
    end
  end

  assign all_idle = ctx_work == '0;

  // Settle the eviction a cycle ahead
  // The request engine reads evict_ready in the cycle the victim's check is answered, so it
  // leaves a register, set from the next values of the registers it would be decoded from.
  // The answer of the cycle is worked through for its own context. Any other change to a
  // context makes it count as busy and its ring as not fully requested, which at worst sends
  // the victim's check again.
  assign rsp_check_open = rsp_ok && rsp_check && !rsp_evict;
  assign in_valid_next  = d2h_tready ? d2h_tvalid : in_valid;

  // Select the answered context
  always_comb begin
    answer_write        = '0;
    answer_flush_to     = '0;
    answer_live         = 1'b0;
    answer_was_flushing = 1'b0;
    answer_hold_out     = 1'b0;
    answer_packet_end   = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (rsp_ctx == CTX_W'(c)) begin
        answer_write        = answer_write | ctx[c].write;
        answer_flush_to     = answer_flush_to | ctx[c].flush_to;
        answer_live         = answer_live | (ctx[c].mode == MODE_LIVE);
        answer_was_flushing = answer_was_flushing | ctx_flushing[c];
        answer_hold_out     = answer_hold_out | ctx[c].hold_out;
        answer_packet_end   = answer_packet_end | ctx_packet_end[c];
      end
    end
  end

  // Find the work the answer leaves its context
  // A closed answer or a last one always leaves a drop, a push or a close.
  assign answer_avail_beats = answer_write - rsp_req_next;
  assign answer_avail_bytes = (AVAIL_W'(answer_avail_beats) << LANE_W) -
      (AVAIL_W'(rsp_new_dword) << 2);
  assign answer_flush_left  = answer_flush_to - rsp_req_next;
  assign answer_flushing    = answer_was_flushing && answer_flush_left != '0 &&
      answer_flush_left <= (RING_W + 1)'(RING_BEATS);
  assign answer_work        = !rsp_ok || rsp_last || !answer_live ||
      (!rsp_keep && answer_avail_beats == '0) || (rsp_keep && answer_hold_out && !answer_flushing) ||
      answer_avail_bytes >= AVAIL_W'(CHUNK_BYTES) ||
      (answer_avail_bytes != '0 && (answer_flushing || answer_packet_end));

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_answered[c]   = rsp_take && rsp_ctx == CTX_W'(c);
      cursor_changed[c] = alloc_onehot[c] || (in_take && in_onehot[c]) || drop_grant[c] ||
          (ctx_answered[c] && !rsp_check_open);
      ctx_changed[c] = alloc_onehot[c] || (in_take && in_onehot[c]) || drop_grant[c] ||
          ctx_close[c] || ctx_flush_start[c] || ctx_drained[c] || victim_flush[c] || check_start;
      if (ctx_changed[c]) begin
        work_next[c] = 1'b1;
      end else if (ctx_answered[c]) begin
        work_next[c] = rsp_check_open ? ctx_work_unchecked[c] : answer_work;
      end else begin
        work_next[c] = ctx_work[c];
      end
      leaving_next[c] = !(in_take && in_onehot[c]) && !ctx_close[c] &&
          (ctx_leaving[c] || ctx_flush_start[c] || (evict && victim_mark[c]));
      kept_next[c] = (alloc_onehot[c] || (ctx[c].valid && !ctx_close[c])) && !leaving_next[c];
    end
  end

  assign evict_open_next = in_valid_next && match_next == '0 && kept_next == '1 && evict_due &&
      !check_expire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_ready_q <= 1'b0;
    end else begin
      evict_ready_q <= evict_open_next && (work_next & ~victim_mark) == '0 &&
          (victim_mark & ctx_requested & ~cursor_changed) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !all_idle;
    end
  end

  // Flush every partial chunk once the stream has been idle for a while
  // A held part of a tag closed for data would otherwise keep its ring and its closed record
  // until the tag's drain or an eviction. Contexts are not flushed by age, because a tag is
  // freed only through its drain and a slow tag among 32 must keep full bursts.
  assign idle_flush = idle_count == IDLE_W'(IDLE_LIMIT - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (d2h_tvalid || in_valid) begin
      idle_count <= '0;
    end else begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // Size each ring's unrequested data
  // A flush covers the beats present when it was asked for, so a tag that keeps sending
  // goes back to full chunks. A context also asks for its bytes at each packet end, because
  // only the walker knows whether the tag has sent its last byte. An answer that does not
  // reach the block end or the last byte is held, and its write waits for the rest of the
  // block. A held part goes out alone only when its context is flushed, and then only after
  // a zero-byte request has found its tag still open, because a disable closes the tag
  // without waiting for held parts. A held part of a closed tag is dropped with the ring.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_flush_left[c] = ctx[c].flush_to - ctx[c].req;
      ctx_flushing[c] = ctx[c].valid && ctx[c].flush && ctx_flush_left[c] != '0 &&
          ctx_flush_left[c] <= (RING_W + 1)'(RING_BEATS);
      ctx_avail_beats[c] = ctx[c].write - ctx[c].req;
      ctx_avail_bytes[c] = (AVAIL_W'(ctx_avail_beats[c]) << LANE_W) - (AVAIL_W'(ctx[c].dword) << 2);
      ctx_held[c] = ctx[c].hold_valid;
      probe_due[c] = ctx[c].valid && ctx[c].mode == MODE_LIVE && ctx_held[c] &&
          (((ctx[c].hold_out || ctx[c].check) && !ctx_flushing[c]) ||
          (ctx_flush_start[c] && ctx_avail_bytes[c] == '0));
      push_due[c] = ctx[c].valid && ctx[c].mode != MODE_LIVE && ctx_held[c];
      data_due[c] = ctx_avail_bytes[c] >= AVAIL_W'(CHUNK_BYTES) ||
          (ctx_avail_bytes[c] != '0 && (ctx_flushing[c] || ctx_packet_end[c]));
      want_probe[c] = probe_due[c] && !ctx_walking[c];
      want_push[c] = push_due[c] && !ctx_walking[c];
      want_walk[c] = ctx[c].valid && ctx[c].mode == MODE_LIVE && (want_probe[c] || data_due[c]);
      want_drop[c] = ctx[c].valid && ctx[c].mode != MODE_LIVE && ctx_avail_beats[c] != '0 &&
          !ctx_held[c];
      ctx_updated[c] = (rsp_take && rsp_ctx == CTX_W'(c)) || drop_grant[c];
    end
  end

  // Register the requests of the contexts
  // A context whose cursor moves in this cycle sits out the next one, because its request
  // was judged on the old cursor. The victim of an eviction waits until every other request
  // that can go out has gone, because the arbiter serves the contexts in turn and its check
  // must be answered after them.
  assign victim_behind = evict_due && (want_walk & ~ctx_walking & ~victim_mark) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_want_walk <= '0;
      ctx_want_drop <= '0;
      ctx_want_push <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_max_bytes[c] <= '0;
      end
    end else begin
      ctx_want_walk <= want_walk & ~ctx_updated & ~(victim_mark & {CONTEXTS{victim_behind}});
      ctx_want_drop <= want_drop & ~ctx_updated;
      ctx_want_push <= want_push & ~ctx_updated;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (want_probe[c]) begin
          ctx_max_bytes[c] <= '0;
        end else if (ctx_avail_bytes[c] >= AVAIL_W'(CHUNK_BYTES)) begin
          ctx_max_bytes[c] <= CHUNK_W'(CHUNK_BYTES);
        end else begin
          ctx_max_bytes[c] <= CHUNK_W'(ctx_avail_bytes[c]);
        end
      end
    end
  end

  // Find the ring position of each held part
  // The held part lies less than a ring behind the cursor, so it starts at its ring offset,
  // one lap back when that offset lies past the cursor's.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      hold_start[c] = {ctx[c].req[RING_W] ^ (ctx[c].hold_beat > ctx[c].req[RING_W-1:0]),
                       ctx[c].hold_beat};
    end
  end

  // Close a context once every beat is in a queued descriptor and nothing is held
  // The descriptors of a closed context may still wait for write IDs and its W reads may still
  // run. The drain tracks the queued descriptors itself. A new tag in that context carries on at
  // the old write position, and the release cursor keeps it off the beats in flight. A drain
  // flushes its tag's context while it is offered, before a drain slot takes it. An evicted
  // context closes in the cycle a new tag takes it.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_requested[c] = ctx_avail_beats[c] == '0;
      close_due[c] = ctx[c].valid && ctx_requested[c] && !ctx_held[c];
      ctx_empty[c] = ctx[c].valid && ctx_requested[c] && !ctx_walking[c] &&
          (!ctx_held[c] || (drop_grant[c] && grant_push));
      ctx_close[c] = ctx_empty[c] && !(in_take && in_hit && ctx_match_q[c]);
      ctx_drain_match[c] = ctx[c].valid && ctx[c].tag == drain_tag;
      ctx_drained[c] = ctx_drain_match[c] && drain_valid && !drain_hold;
      ctx_flush_start[c] = ctx_drained_q[c] || idle_flush;
    end
  end

  assign drain_hold = in_valid && in_beat.tag == drain_tag;

  // Flush a drained context one cycle after its drain is offered
  // This keeps the drain's tag match off the flush and close logic, so the match drives only
  // the drain. A context that closes meanwhile ignores the flush, and a new tag can take it
  // only a cycle after the close.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_drained_q <= '0;
    end else begin
      ctx_drained_q <= ctx_drained;
    end
  end

  // Work out the new cursor and the held part from the walker answer
  // The request engine does the same sums for its descriptors. Doing them again here keeps the
  // adders off the path from the walker port through the request engine.
  assign rsp_end       = BLOCK_W'(rsp_addr[BLOCK_W-1:0] + rsp_length[BLOCK_W-1:0] - 1'b1);
  assign rsp_keep      = !(rsp_last || rsp_end == '1 || rsp_probe);
  assign rsp_lane      = rsp_end[LANE_W-1:0];
  assign rsp_new_dword = rsp_last ? '0 : rsp_slot_dword + rsp_length[LANE_W-1:2];
  assign rsp_req_next  = (RING_W + 1)'((REQ_SUM_W'({rsp_slot_req, {LANE_W{1'b0}}}) +
      REQ_SUM_W'({rsp_slot_dword, 2'b00}) + REQ_SUM_W'(rsp_length) +
      REQ_SUM_W'(rsp_last ? ROUND_UP_BYTES : 0)) >> LANE_W);

  // Count the beats from the start of the held part, or of the answer when none is held
  always_comb begin
    rsp_held      = 1'b0;
    rsp_held_beat = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (rsp_ctx == CTX_W'(c) && ctx_held[c]) begin
        rsp_held      = 1'b1;
        rsp_held_beat = rsp_held_beat | ctx[c].hold_addr[BLOCK_W-1:LANE_W];
      end
    end
  end

  assign rsp_start_beat = rsp_held ? rsp_held_beat : rsp_addr[BLOCK_W-1:LANE_W];
  assign rsp_beats_m1   = rsp_end[BLOCK_W-1:LANE_W] - rsp_start_beat;

  // Update the contexts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (alloc_onehot[c]) begin
          ctx_q[c].valid       <= 1'b1;
          ctx_q[c].tag         <= in_beat.tag;
          ctx_q[c].fn          <= '0;
          ctx_q[c].mode        <= MODE_LIVE;
          ctx_q[c].excess_sent <= 1'b0;
          ctx_q[c].flush       <= 1'b0;
          ctx_q[c].flush_to    <= ctx[c].write;
          ctx_q[c].req         <= ctx[c].write;
          ctx_q[c].dword       <= '0;
          ctx_q[c].write       <= ctx[c].write + 1'b1;
          ctx_q[c].hold_valid  <= 1'b0;
          ctx_q[c].hold_out    <= 1'b0;
          ctx_q[c].check       <= 1'b0;
        end else begin
          if (check_start) begin
            ctx_q[c].check <= (ctx[c].valid && ctx[c].mode == MODE_LIVE && ctx_held[c] &&
                !ctx[c].hold_out && !ctx_known_open[c]) || victim_flush[c];
          end else if (victim_flush[c]) begin
            ctx_q[c].check <= 1'b1;
          end else if (rsp_take && rsp_ctx == CTX_W'(c)) begin
            ctx_q[c].check <= victim_mark[c] && evict_again;
          end
          if (ctx_close[c]) begin
            ctx_q[c].valid <= 1'b0;
            ctx_q[c].flush <= 1'b0;
          end else if (ctx_flush_start[c] || victim_flush[c]) begin
            ctx_q[c].flush    <= 1'b1;
            ctx_q[c].flush_to <= ctx[c].write;
          end else if (!ctx_flushing[c]) begin
            ctx_q[c].flush <= 1'b0;
          end
          if (ctx_flush_start[c]) begin
            ctx_q[c].hold_out <= 1'b1;
          end else if (!ctx_held[c] && !ctx_walking[c] && !ctx_flushing[c]) begin
            ctx_q[c].hold_out <= 1'b0;
          end
          if (in_take && in_onehot[c]) begin
            ctx_q[c].write <= ctx[c].write + 1'b1;
          end
          // Keep the held part when a check finds its tag open, unless it is the eviction's
          if (rsp_take && rsp_ctx == CTX_W'(c) && !(rsp_ok && rsp_check && !rsp_evict)) begin
            if (rsp_ok) begin
              ctx_q[c].fn    <= rsp_fn;
              ctx_q[c].req   <= rsp_req_next;
              ctx_q[c].dword <= rsp_new_dword;
              if (rsp_last) begin
                ctx_q[c].mode <= MODE_FINISHED;
              end
              if (!rsp_keep) begin
                ctx_q[c].hold_valid <= 1'b0;
              end else begin
                ctx_q[c].hold_valid <= 1'b1;
              end
            end else begin
              ctx_q[c].mode        <= MODE_DEAD;
              ctx_q[c].excess_sent <= 1'b1;

              // Drop a held part of a closed tag with the rest of the ring
              if (rsp_closed && ctx_held[c]) begin
                ctx_q[c].hold_valid <= 1'b0;
                ctx_q[c].req        <= hold_start[c];
                ctx_q[c].dword      <= '0;
              end
            end
          end
          if (drop_grant[c] && grant_push) begin
            ctx_q[c].hold_valid <= 1'b0;
          end else if (drop_grant[c]) begin
            ctx_q[c].req   <= drop_to;
            ctx_q[c].dword <= '0;
            if (drop_record) begin
              ctx_q[c].excess_sent <= 1'b1;
            end
          end
        end
        if (release_valid && release_ctx == CTX_W'(c)) begin
          ctx_q[c].free <= release_to;
        end
      end
    end
  end

  // Keep the held part of each context
  // Its fields are read only while hold_valid is set, so they are not reset.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!alloc_onehot[c] && ctx_answered[c] && !rsp_check_open && rsp_ok && rsp_keep) begin
        hold_part[c].beats_m1 <= rsp_beats_m1;
        hold_part[c].lane     <= rsp_lane;
        if (!ctx_held[c]) begin
          hold_part[c].addr  <= rsp_addr;
          hold_part[c].beat  <= ctx[c].req[RING_W-1:0];
          hold_part[c].dword <= ctx[c].dword;
        end
      end
    end
  end

  // Merge the held parts into the context view
  // The held fields of ctx_q are never written, so they stay at reset and synthesis drops them.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx[c]               = ctx_q[c];
      ctx[c].hold_addr     = hold_part[c].addr;
      ctx[c].hold_beat     = hold_part[c].beat;
      ctx[c].hold_dword    = hold_part[c].dword;
      ctx[c].hold_beats_m1 = hold_part[c].beats_m1;
      ctx[c].hold_lane     = hold_part[c].lane;
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_state[c] = ctx[c];
    end
  end

  // Note whether each ring's last beat ended a packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_packet_end <= '0;
    end else if (in_take) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (in_onehot[c]) begin
          ctx_packet_end[c] <= in_beat.last;
        end
      end
    end
  end

  // Order the contexts by their last beat
  // One bit per pair tells whether the lower context was written after the higher one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_newer <= '0;
    end else if (in_take) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int j = c + 1; j < CONTEXTS; j++) begin
          if (in_onehot[c]) begin
            pair_newer[pair_of(c, j)] <= 1'b1;
          end else if (in_onehot[j]) begin
            pair_newer[pair_of(c, j)] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int j = 0; j < CONTEXTS; j++) begin
        if (c < j) begin
          recent[c][j] = pair_newer[pair_of(c, j)];
        end else if (c > j) begin
          recent[c][j] = !pair_newer[pair_of(j, c)];
        end else begin
          recent[c][j] = 1'b0;
        end
      end
    end
  end

  // Mark contexts that are flushed until their tag sends again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_leaving <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (in_take && in_onehot[c]) begin
          ctx_leaving[c] <= 1'b0;
        end else if (ctx_close[c]) begin
          ctx_leaving[c] <= 1'b0;
        end else if (ctx_flush_start[c] || (evict && victim_mark[c])) begin
          ctx_leaving[c] <= 1'b1;
        end
      end
    end
  end

endmodule
