// Write mover context table

module mbo_wr_ctx
  import mbo_pkg::*;
  import mbo_wr_pkg::*;
#(
    parameter  int CONTEXTS = WR_CONTEXTS,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int RING_W   = WR_RING_W,
    localparam int DWORD_W  = WR_DWORD_W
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
    input logic                rsp_last,
    input logic [   CTX_W-1:0] rsp_ctx,
    input logic [    FN_W-1:0] rsp_fn,
    input logic [    RING_W:0] rsp_req_next,
    input logic [ DWORD_W-1:0] rsp_new_dword,
    input logic [CONTEXTS-1:0] drop_grant,
    input logic                drop_record,
    input logic [    RING_W:0] drop_to,
    input logic                grant_push,
    input logic                rsp_keep,
    input logic [ HADDR_W-1:0] rsp_addr,
    // A held part ends inside its block, so the top length bit is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ CHUNK_W-1:0] rsp_length,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Eviction, seen by the unit bench
    output logic evict
);

  localparam int RING_BEATS = WR_RING_BEATS;
  localparam int AVAIL_W = WR_AVAIL_W;
  localparam int LANE_W = WR_LANE_W;
  localparam int BLOCK_W = $clog2(CHUNK_BYTES);
  localparam int OUT_BEATS_W = WR_OUT_BEATS_W;
  localparam int IDLE_LIMIT = 256;
  localparam int IDLE_W = $clog2(IDLE_LIMIT);
  localparam int CHECK_PERIOD = 4096;
  localparam int CHECK_W = $clog2(CHECK_PERIOD);

  // Beat held at the input
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic               last;
    logic [HDATA_W-1:0] data;
  } in_beat_t;

  wr_ctx_t                                   ctx             [CONTEXTS];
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
  logic     [    CONTEXTS-1:0]               ctx_busy;
  logic                                      busy_q;
  logic     [     BLOCK_W-1:0]               rsp_end;
  logic     [ OUT_BEATS_W-1:0]               hold_span    [CONTEXTS];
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
  logic     [       CTX_W-1:0]               victim;
  logic     [       CTX_W-1:0]               victim_q;
  logic                                      evict_due;
  logic                                      evict_ready;
  logic                                      check_start;
  logic                                      check_round;
  logic     [    CONTEXTS-1:0]               ctx_checking;
  logic     [    CONTEXTS-1:0]               ctx_known_open;
  logic     [     CHECK_W-1:0]               check_count;
  logic                                      check_expire;
  logic     [      IDLE_W-1:0]               idle_count;
  logic                                      idle_flush;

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
  // is taken into account here.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_valid[c]    = ctx[c].valid;
      alloc_onehot[c] = in_alloc && in_onehot[c];
      if (d2h_tready) begin
        match_next[c] = (alloc_onehot[c] && in_beat.tag == d2h_tid) ||
            (ctx[c].valid && !ctx_close[c] && ctx[c].tag == d2h_tid);
      end else begin
        match_next[c] = ctx[c].valid && !ctx_close[c] && ctx[c].tag == in_beat.tag;
      end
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
  // cycle's room is enough.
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
      free_valid_q  <= free_candidate != '0;
      free_onehot_q <= free_onehot;
      free_index_q  <= free_index;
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
      if (ctx_kept[c] && (recent[c] & ctx_kept) == '0) begin
        victim = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_q <= '0;
    end else begin
      victim_q <= victim;
    end
  end

  // Flush the oldest open context when a new tag finds every context open
  // Hold the eviction until no context has work left. A tag that has sent its last byte then
  // has written its last block and closed, so only a tag that still waits for its own data is
  // cut. The input is stalled meanwhile, so the contexts settle. The busy view is a cycle old,
  // which is why the beat and answer of that cycle count as busy too.
  assign evict_due   = in_valid && !in_hit && ctx_kept == '1;
  assign evict_ready = evict_due && !busy_q && ctx_walking == '0 && ctx_checking == '0;
  assign check_start = evict_ready && !check_round;
  assign evict       = evict_ready && check_round;

  // Check the held parts before the eviction
  // A tag closed for data after its part was held keeps the context until its drain, which
  // can come at any time. Each context that holds a part of a live tag and has had no open
  // answer in the present check period sends one zero-byte request. A closed answer drops the
  // part and frees the context, so the new tag takes it and no live tag is cut. An open answer
  // leaves the part held. Checking every held part at every eviction would stall the input
  // for dozens of walker round trips each time, so an open answer of any request spares its
  // context until the period ends, which bounds the checks to one per context a period.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_round <= 1'b0;
    end else if (!evict_due || evict) begin
      check_round <= 1'b0;
    end else if (check_start) begin
      check_round <= 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_checking[c] = ctx[c].check && ctx[c].valid && ctx[c].mode == MODE_LIVE &&
          ctx[c].hold_valid;
    end
  end

  // Forget the open answers at the end of each check period
  assign check_expire = check_count == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_count <= '0;
    end else begin
      check_count <= check_count + 1'b1;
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

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_busy[c] = want_walk[c] || want_push[c] || want_drop[c] || ctx_close[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= ctx_busy != '0 || in_take || rsp_take || drop_grant != '0;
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
      want_probe[c] = ctx[c].valid && ctx[c].mode == MODE_LIVE && ctx_held[c] &&
          !ctx_walking[c] && ((ctx[c].hold_out && !ctx_flushing[c]) || ctx[c].check ||
          (ctx_flush_start[c] && ctx_avail_bytes[c] == '0));
      want_push[c] = ctx[c].valid && ctx[c].mode != MODE_LIVE && ctx_held[c] && !ctx_walking[c];
      want_walk[c] = ctx[c].valid && ctx[c].mode == MODE_LIVE && (want_probe[c] ||
          ctx_avail_bytes[c] >= AVAIL_W'(CHUNK_BYTES) ||
          (ctx_avail_bytes[c] != '0 && (ctx_flushing[c] || ctx_packet_end[c])));
      want_drop[c] = ctx[c].valid && ctx[c].mode != MODE_LIVE && ctx_avail_beats[c] != '0 &&
          !ctx_held[c];
      ctx_updated[c] = (rsp_take && rsp_ctx == CTX_W'(c)) || drop_grant[c];
    end
  end

  // Register the requests of the contexts
  // A context whose cursor moves in this cycle sits out the next one, because its request
  // was judged on the old cursor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_want_walk <= '0;
      ctx_want_drop <= '0;
      ctx_want_push <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_max_bytes[c] <= '0;
      end
    end else begin
      ctx_want_walk <= want_walk & ~ctx_updated;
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

  // Size a held part from its start to the end of the answer
  // The answer lies in the same block just past any part held before it.
  assign rsp_end = BLOCK_W'(rsp_addr[BLOCK_W-1:0] + rsp_length[BLOCK_W-1:0] - 1'b1);

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      hold_span[c] = rsp_end[BLOCK_W-1:LANE_W] -
          (ctx_held[c] ? ctx[c].hold_addr[BLOCK_W-1:LANE_W] : rsp_addr[BLOCK_W-1:LANE_W]);
    end
  end

  // Find the ring position of each held part
  // The held part lies less than a ring behind the cursor, so the ring offset gives it.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      hold_start[c] = ctx[c].req -
          (RING_W + 1)'(RING_W'(ctx[c].req[RING_W-1:0] - ctx[c].hold_beat));
    end
  end

  // Close a context once every beat is in a queued descriptor and nothing is held
  // The descriptors of a closed context may still wait for write IDs and its W reads may still
  // run. The drain tracks the queued descriptors itself. A new tag in that context carries on at
  // the old write position, and the release cursor keeps it off the beats in flight. A drain
  // flushes its tag's context while it is offered, before a drain slot takes it.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_close[c] = ctx[c].valid && ctx[c].write == ctx[c].req && !ctx_walking[c] &&
          (!ctx_held[c] || (drop_grant[c] && grant_push)) && !(in_take && in_onehot[c]);
      ctx_drain_match[c] = ctx[c].valid && ctx[c].tag == drain_tag;
      ctx_drained[c] = ctx_drain_match[c] && drain_valid && !drain_hold;
      ctx_flush_start[c] = ctx_drained_q[c] || idle_flush || (evict && victim_q == CTX_W'(c));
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

  // Update the contexts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (alloc_onehot[c]) begin
          ctx[c].valid       <= 1'b1;
          ctx[c].tag         <= in_beat.tag;
          ctx[c].fn          <= '0;
          ctx[c].mode        <= MODE_LIVE;
          ctx[c].excess_sent <= 1'b0;
          ctx[c].flush       <= 1'b0;
          ctx[c].flush_to    <= ctx[c].write;
          ctx[c].req         <= ctx[c].write;
          ctx[c].dword       <= '0;
          ctx[c].write       <= ctx[c].write + 1'b1;
          ctx[c].hold_valid  <= 1'b0;
          ctx[c].hold_out    <= 1'b0;
          ctx[c].check       <= 1'b0;
        end else begin
          if (check_start) begin
            ctx[c].check <= ctx[c].valid && ctx[c].mode == MODE_LIVE && ctx_held[c] &&
                !ctx[c].hold_out && !ctx_known_open[c];
          end else if (rsp_take && rsp_ctx == CTX_W'(c)) begin
            ctx[c].check <= 1'b0;
          end
          if (ctx_close[c]) begin
            ctx[c].valid <= 1'b0;
            ctx[c].flush <= 1'b0;
          end else if (ctx_flush_start[c]) begin
            ctx[c].flush    <= 1'b1;
            ctx[c].flush_to <= ctx[c].write;
          end else if (!ctx_flushing[c]) begin
            ctx[c].flush <= 1'b0;
          end
          if (ctx_flush_start[c]) begin
            ctx[c].hold_out <= 1'b1;
          end else if (!ctx_held[c] && !ctx_walking[c] && !ctx_flushing[c]) begin
            ctx[c].hold_out <= 1'b0;
          end
          if (in_take && in_onehot[c]) begin
            ctx[c].write <= ctx[c].write + 1'b1;
          end
          // Keep the held part when a check finds its tag open
          if (rsp_take && rsp_ctx == CTX_W'(c) && !(rsp_ok && rsp_check)) begin
            if (rsp_ok) begin
              ctx[c].fn    <= rsp_fn;
              ctx[c].req   <= rsp_req_next;
              ctx[c].dword <= rsp_new_dword;
              if (rsp_last) begin
                ctx[c].mode <= MODE_FINISHED;
              end
              if (!rsp_keep) begin
                ctx[c].hold_valid <= 1'b0;
              end else begin
                ctx[c].hold_valid    <= 1'b1;
                ctx[c].hold_beats_m1 <= hold_span[c];
                ctx[c].hold_lane     <= rsp_end[LANE_W-1:0];
                if (!ctx_held[c]) begin
                  ctx[c].hold_addr  <= rsp_addr;
                  ctx[c].hold_beat  <= ctx[c].req[RING_W-1:0];
                  ctx[c].hold_dword <= ctx[c].dword;
                end
              end
            end else begin
              ctx[c].mode        <= MODE_DEAD;
              ctx[c].excess_sent <= 1'b1;

              // Drop a held part of a closed tag with the rest of the ring
              if (rsp_closed && ctx_held[c]) begin
                ctx[c].hold_valid <= 1'b0;
                ctx[c].req        <= hold_start[c];
                ctx[c].dword      <= '0;
              end
            end
          end
          if (drop_grant[c] && grant_push) begin
            ctx[c].hold_valid <= 1'b0;
          end else if (drop_grant[c]) begin
            ctx[c].req   <= drop_to;
            ctx[c].dword <= '0;
            if (drop_record) begin
              ctx[c].excess_sent <= 1'b1;
            end
          end
        end
        if (release_valid && release_ctx == CTX_W'(c)) begin
          ctx[c].free <= release_to;
        end
      end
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int j = 0; j < CONTEXTS; j++) begin
          recent[c][j] <= c > j;
        end
      end
    end else if (in_take) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int j = 0; j < CONTEXTS; j++) begin
          if (in_onehot[c] && j != c) begin
            recent[c][j] <= 1'b1;
          end else if (in_onehot[j]) begin
            recent[c][j] <= 1'b0;
          end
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
        end else if (ctx_flush_start[c]) begin
          ctx_leaving[c] <= 1'b1;
        end
      end
    end
  end

endmodule
