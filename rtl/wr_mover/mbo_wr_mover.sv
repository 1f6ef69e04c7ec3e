// Host write mover

module mbo_wr_mover
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS  = PF_FUNCS,
    parameter int CONTEXTS   = 8,
    parameter int RING_BEATS = 64
) (
    input logic clk,
    input logic rst_n,

    // D2H stream
    input  logic               d2h_tvalid,
    output logic               d2h_tready,
    input  logic [HDATA_W-1:0] d2h_tdata,
    // Chunks follow the tag's own byte count, so packet ends add nothing here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               d2h_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  TAG_W-1:0] d2h_tid,

    // Chunk service
    output logic           wr_walk_req_valid,
    input  logic           walk_wr_req_ready,
    output mbo_chunk_req_t wr_walk_req,
    input  logic           walk_wr_rsp_valid,
    input  mbo_chunk_rsp_t walk_wr_rsp,

    // Host port writes
    output logic    wr_hport_aw_valid,
    input  logic    hport_wr_aw_ready,
    output mbo_ax_t wr_hport_aw,
    output logic    wr_hport_w_valid,
    input  logic    hport_wr_w_ready,
    output mbo_w_t  wr_hport_w,
    input  logic    hport_wr_b_valid,
    input  mbo_b_t  hport_wr_b,

    // Completion engine
    input  logic          cpl_wr_drain_valid,
    output logic          wr_cpl_drain_ready,
    input  mbo_tag_t      cpl_wr_drain,
    output logic          wr_cpl_drain_done_valid,
    output mbo_tag_t      wr_cpl_drain_done,
    output logic          wr_cpl_derr_valid,
    input  logic          cpl_wr_derr_ready,
    output mbo_data_err_t wr_cpl_derr,

    // Error records
    output logic         wr_err_valid,
    input  logic         err_wr_ready,
    output mbo_err_rec_t wr_err_record
);

  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int RING_W = $clog2(RING_BEATS);
  localparam int WALK_DEPTH = 4;
  localparam int WALK_COUNT_W = $clog2(WALK_DEPTH + 1);
  localparam int DESC_DEPTH = 8;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int WQ_DEPTH = 4;
  localparam int ERR_DEPTH = 6;
  localparam int ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam int ROOM_W = $clog2(DESC_DEPTH + ERR_DEPTH + WALK_DEPTH + 1);
  localparam int SPARE_CONTEXTS = 1;
  localparam int CTX_COUNT_W = $clog2(CONTEXTS + 1);
  localparam int WR_IDS = ID_WR_NUM;
  localparam int WR_ID_W = $clog2(WR_IDS);
  localparam int DWORD_W = $clog2(HBEAT_BYTES / 4);
  localparam int LANE_W = $clog2(HBEAT_BYTES);
  localparam int OUT_BEATS_W = $clog2(CHUNK_BYTES / HBEAT_BYTES);
  localparam int AVAIL_W = RING_W + LANE_W + 1;
  localparam int SPAN_W = CHUNK_W + 1;
  localparam int IDLE_LIMIT = 256;
  localparam int IDLE_W = $clog2(IDLE_LIMIT);
  localparam int AGE_W = 10;

  // Request engine modes
  typedef enum logic [1:0] {
    MODE_LIVE     = 2'd0,
    MODE_FINISHED = 2'd1,
    MODE_DEAD     = 2'd2
  } mode_e;

  // Open chunk context, one tag's beats in its own ring
  typedef struct packed {
    logic               valid;
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    mode_e              mode;
    logic               excess_sent;
    logic               flush;
    logic [RING_W:0]    flush_to;
    logic [RING_W:0]    write;
    logic [RING_W:0]    req;
    logic [DWORD_W-1:0] dword;
    logic [RING_W:0]    free;
  } ctx_t;

  // Beat held at the input
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [HDATA_W-1:0] data;
  } in_beat_t;

  // One host write or one dropped stretch of a ring
  typedef struct packed {
    logic                   write;
    logic [TAG_W-1:0]       tag;
    logic [FN_W-1:0]        fn;
    logic [HADDR_W-1:0]     addr;
    logic [CTX_W-1:0]       ctx;
    logic [RING_W-1:0]      start_beat;
    logic [DWORD_W-1:0]     start_dword;
    logic [OUT_BEATS_W-1:0] beats_m1;
    logic [LANE_W-1:0]      last_lane;
    logic [RING_W:0]        free_to;
    logic [WR_ID_W-1:0]     id;
  } desc_t;

  localparam int DESC_W = $bits(desc_t);

  // ------------------------------------------------------------------
  // Input register
  // ------------------------------------------------------------------

  logic     in_valid;
  in_beat_t in_beat;
  logic     in_take;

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
      in_beat <= '{tag: d2h_tid, data: d2h_tdata};
    end
  end

  // ------------------------------------------------------------------
  // Open chunk contexts
  // ------------------------------------------------------------------

  ctx_t                                  ctx               [CONTEXTS];
  logic  [   CONTEXTS-1:0]               ctx_match;
  logic  [   CONTEXTS-1:0]               ctx_ring_full;
  logic  [   CONTEXTS-1:0]               ctx_close;
  logic  [   CONTEXTS-1:0]               ctx_drained;
  logic  [   CONTEXTS-1:0]               ctx_drain_match;
  logic  [   CONTEXTS-1:0]               ctx_flushing;
  logic  [       RING_W:0]               ctx_flush_left    [CONTEXTS];
  logic  [   CONTEXTS-1:0]               ctx_want_walk;
  logic  [   CONTEXTS-1:0]               ctx_want_drop;
  logic  [       RING_W:0]               ctx_avail_beats   [CONTEXTS];
  logic  [    AVAIL_W-1:0]               ctx_avail_bytes   [CONTEXTS];
  logic  [   CONTEXTS-1:0][CONTEXTS-1:0] recent;
  logic                                  in_hit;
  logic                                  in_hit_room;
  logic  [   CONTEXTS-1:0]               in_onehot;
  logic  [      CTX_W-1:0]               in_hit_index;
  logic                                  ctx_free_valid;
  logic  [      CTX_W-1:0]               ctx_free_index;
  logic  [      CTX_W-1:0]               in_target;
  logic                                  in_alloc;
  logic  [     RING_W-1:0]               in_slot;
  logic  [   CONTEXTS-1:0]               ctx_leaving;
  logic  [   CONTEXTS-1:0]               ctx_kept;
  logic  [CTX_COUNT_W-1:0]               spare_count;
  logic                                  alloc_q;
  logic  [   CONTEXTS-1:0]               ctx_flush_start;
  logic                                  evict;
  logic  [      CTX_W-1:0]               victim;
  logic  [     IDLE_W-1:0]               idle_count;
  logic                                  idle_flush;

  // Request engine state used by the contexts
  logic  [   CONTEXTS-1:0]               ctx_walking;
  logic  [      CTX_W-1:0]               walk_head_ctx;
  logic                                  walk_issue;
  logic                                  drop_push;
  logic                                  drop_needs_record;
  logic  [      CTX_W-1:0]               sel;
  logic                                  rsp_take;
  logic                                  rsp_ok;
  logic                                  rsp_last_ok;
  logic  [       RING_W:0]               rsp_req_next;
  logic  [    DWORD_W-1:0]               rsp_new_dword;
  logic                                  wq_pop;
  // The reader needs only the layout fields, and tag, function and ID stay with the AW stage.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                                 wq_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  drain_accept;
  logic  [      TAG_W-1:0]               drain_tag;

  // Look up the beat's tag
  always_comb begin
    in_hit         = 1'b0;
    in_hit_index   = '0;
    ctx_free_valid = 1'b0;
    ctx_free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      ctx_match[c]     = ctx[c].valid && ctx[c].tag == in_beat.tag;
      ctx_ring_full[c] = (ctx[c].write - ctx[c].free) == (RING_W + 1)'(RING_BEATS);
      if (ctx_match[c]) begin
        in_hit       = 1'b1;
        in_hit_index = CTX_W'(c);
      end
      if (!ctx[c].valid) begin
        ctx_free_valid = 1'b1;
        ctx_free_index = CTX_W'(c);
      end
    end
  end

  // Judge room one-hot, because the matching context's index comes too late for a mux
  assign in_hit_room = |(ctx_match & ~ctx_ring_full);
  assign in_take   = in_valid && (in_hit ? in_hit_room : ctx_free_valid);
  assign in_alloc  = in_take && !in_hit;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_in_onehot
    assign in_onehot[c] = in_hit ? ctx_match[c] : ctx_free_index == CTX_W'(c);
  end
  assign in_target = in_hit ? in_hit_index : ctx_free_index;
  assign in_slot   = in_hit ? ctx[in_hit_index].write[RING_W-1:0] : '0;

  // Count the contexts that are free or closing
  always_comb begin
    spare_count = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_kept[c] = ctx[c].valid && !ctx_leaving[c];
      spare_count = spare_count + CTX_COUNT_W'(!ctx_kept[c]);
    end
  end

  // Pick the least recently written open context
  always_comb begin
    victim = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_kept[c] && (recent[c] & ctx_kept) == '0) begin
        victim = CTX_W'(c);
      end
    end
  end

  // Flush the oldest open context once a new tag has taken the last spare
  // A close waits for the walker round trip and the W read, so the flush starts before the
  // next new tag arrives. Tags that keep their contexts start no flush this way. A new tag
  // that finds no context flushes one itself unless one is already closing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= in_alloc;
    end
  end

  assign evict = (alloc_q && spare_count < CTX_COUNT_W'(SPARE_CONTEXTS)) ||
      (in_valid && !in_hit && !ctx_free_valid && spare_count == '0);

  // Flush every partial chunk once the stream has been idle for a while
  // Data for a closed tag gets no drain, so its bytes and record would otherwise wait for
  // the next eviction.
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

  // Flush a context once 1,023 beats of other tags have passed it
  // A tag closed for data can be completed without a drain and then reused, so its bytes must
  // not wait in a context for the next command on that tag.
  logic [AGE_W-1:0] ctx_age[CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_age[c] <= '0;
      end
    end else if (in_take) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (in_onehot[c]) begin
          ctx_age[c] <= '0;
        end else if (ctx_age[c] != '1) begin
          ctx_age[c] <= ctx_age[c] + 1'b1;
        end
      end
    end
  end

  // Size each ring's unrequested data
  // A flush covers the beats present when it was asked for, so a tag that keeps sending
  // goes back to full chunks.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_flush_left[c] = ctx[c].flush_to - ctx[c].req;
      ctx_flushing[c] = ctx[c].valid && ctx[c].flush && ctx_flush_left[c] != '0 &&
          ctx_flush_left[c] <= (RING_W + 1)'(RING_BEATS);
      ctx_avail_beats[c] = ctx[c].write - ctx[c].req;
      ctx_avail_bytes[c] = (AVAIL_W'(ctx_avail_beats[c]) << LANE_W) - (AVAIL_W'(ctx[c].dword) << 2);
      ctx_want_walk[c] = ctx[c].valid && ctx[c].mode == MODE_LIVE &&
          (ctx_avail_bytes[c] >= AVAIL_W'(CHUNK_BYTES) ||
           (ctx_flushing[c] && ctx_avail_bytes[c] != '0));
      ctx_want_drop[c] = ctx[c].valid && ctx[c].mode != MODE_LIVE && ctx_avail_beats[c] != '0;
      ctx_close[c] = ctx[c].valid && ctx[c].write == ctx[c].free && !ctx_walking[c] &&
          !(in_take && in_hit && ctx_match[c]);
      ctx_drain_match[c] = ctx[c].valid && ctx[c].tag == drain_tag;
      ctx_drained[c] = drain_accept && ctx_drain_match[c];
      ctx_flush_start[c] = ctx_drained[c] || idle_flush || ctx_age[c] == '1 ||
          (evict && victim == CTX_W'(c));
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
        if (in_alloc && in_onehot[c]) begin
          ctx[c]       <= '0;
          ctx[c].valid <= 1'b1;
          ctx[c].tag   <= in_beat.tag;
          ctx[c].mode  <= MODE_LIVE;
          ctx[c].write <= (RING_W + 1)'(1);
        end else begin
          if (ctx_close[c]) begin
            ctx[c].valid <= 1'b0;
            ctx[c].flush <= 1'b0;
          end else if (ctx_flush_start[c]) begin
            ctx[c].flush    <= 1'b1;
            ctx[c].flush_to <= ctx[c].write;
          end else if (!ctx_flushing[c]) begin
            ctx[c].flush <= 1'b0;
          end
          if (in_take && in_onehot[c]) begin
            ctx[c].write <= ctx[c].write + 1'b1;
          end
          if (wq_pop && wq_out.ctx == CTX_W'(c)) begin
            ctx[c].free <= wq_out.free_to;
          end
          if (rsp_take && walk_head_ctx == CTX_W'(c)) begin
            if (rsp_ok) begin
              ctx[c].fn    <= walk_wr_rsp.fn;
              ctx[c].req   <= rsp_req_next;
              ctx[c].dword <= rsp_new_dword;
              if (walk_wr_rsp.last) begin
                ctx[c].mode <= MODE_FINISHED;
              end
            end else begin
              ctx[c].mode        <= MODE_DEAD;
              ctx[c].excess_sent <= 1'b1;
            end
          end
          if (drop_push && sel == CTX_W'(c)) begin
            ctx[c].req   <= ctx[c].write;
            ctx[c].dword <= '0;
            if (drop_needs_record) begin
              ctx[c].excess_sent <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Flatten the context state for the checker
  // verilator lint_off UNUSEDSIGNAL
  logic [CONTEXTS-1:0]            ctx_valid_bits;
  logic [CONTEXTS-1:0][TAG_W-1:0] ctx_tag_bits;
  logic [CONTEXTS-1:0][ RING_W:0] ctx_used;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_valid_bits[c] = ctx[c].valid;
      ctx_tag_bits[c]   = ctx[c].tag;
      ctx_used[c]       = ctx[c].write - ctx[c].free;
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

  // ------------------------------------------------------------------
  // Chunk requests
  // ------------------------------------------------------------------

  logic                              walk_req_valid_q;
  mbo_chunk_req_t                    walk_req_q;
  logic                              walk_wait;
  logic           [WALK_COUNT_W-1:0] walk_owed;
  logic                              walk_ctx_ready;
  logic           [DESC_COUNT_W-1:0] desc_count;
  logic           [ ERR_COUNT_W-1:0] req_err_count;
  logic                              engine_room;
  logic                              walk_room;
  logic                              drop_room;
  logic           [    CONTEXTS-1:0] engine_req;
  logic                              sel_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the index is enough here
  logic           [    CONTEXTS-1:0] sel_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  // Each side reads only the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                              sel_ctx;
  logic           [     AVAIL_W-1:0] sel_avail_bytes;
  ctx_t                              rsp_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              desc_push;
  desc_t                             desc_in;
  // Pushes are counted against the reserved room, so the ready is never low at a push.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              desc_in_ready;
  logic                              req_err_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              req_err_push;
  mbo_err_rec_t                      req_err_in;
  logic           [        TAGS-1:0] tag_finished;

  // Cursor arithmetic of a response
  logic           [      SPAN_W-1:0] rsp_total;
  logic           [        RING_W:0] rsp_adv_beats;
  logic           [        RING_W:0] rsp_end_beats;
  logic           [      SPAN_W-1:0] rsp_span_m1;

  // Reserve queue room for every answer still owed
  // The walker answers without a ready, so a request or a drop is started only when the
  // descriptor and record queues can take it and every answer ahead of it.
  assign walk_wait = walk_owed != '0;
  assign engine_room = ROOM_W'(desc_count) + ROOM_W'(walk_owed) < ROOM_W'(DESC_DEPTH) &&
      ROOM_W'(req_err_count) + ROOM_W'(walk_owed) < ROOM_W'(ERR_DEPTH);
  assign walk_room = engine_room && !walk_req_valid_q && walk_ctx_ready;
  assign drop_room = engine_room && !walk_wr_rsp_valid;
  assign engine_req  = (ctx_want_walk & ~ctx_walking & {CONTEXTS{walk_room}}) |
      (ctx_want_drop & {CONTEXTS{drop_room}});

  // Serve the contexts in turn
  mbo_rr_arb #(
      .N(CONTEXTS)
  ) u_engine_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (engine_req),
      .advance    (1'b1),
      .grant      (sel_grant),
      .grant_index(sel),
      .grant_valid(sel_valid)
  );

  assign sel_ctx = ctx[sel];
  assign sel_avail_bytes = ctx_avail_bytes[sel];
  assign walk_issue = sel_valid && ctx_want_walk[sel];
  assign drop_push = sel_valid && !ctx_want_walk[sel];
  assign drop_needs_record = sel_ctx.mode == MODE_FINISHED && !sel_ctx.excess_sent;

  assign rsp_ctx = ctx[walk_head_ctx];
  assign rsp_take = walk_wait && walk_wr_rsp_valid;
  assign rsp_ok = walk_wr_rsp.status == CHUNK_OK && walk_wr_rsp.length != '0;
  assign rsp_last_ok = rsp_take && rsp_ok && walk_wr_rsp.last;

  assign rsp_total = SPAN_W'({rsp_ctx.dword, 2'b00}) + SPAN_W'(walk_wr_rsp.length);
  assign rsp_adv_beats = (RING_W + 1)'(rsp_total >> LANE_W);
  assign rsp_new_dword = walk_wr_rsp.last ? '0 : rsp_total[LANE_W-1:2];
  assign rsp_end_beats = rsp_adv_beats +
      (RING_W + 1)'(walk_wr_rsp.last && rsp_total[LANE_W-1:2] != '0);
  assign rsp_req_next = rsp_ctx.req + rsp_end_beats;
  assign rsp_span_m1 = SPAN_W'(walk_wr_rsp.addr[LANE_W-1:0]) + SPAN_W'(walk_wr_rsp.length) - 1'b1;

  // Build the descriptor for a translated chunk or a dropped stretch
  always_comb begin
    desc_push = 1'b0;
    desc_in   = '0;
    if (rsp_take && rsp_ok) begin
      desc_push           = 1'b1;
      desc_in.write       = 1'b1;
      desc_in.tag         = rsp_ctx.tag;
      desc_in.fn          = walk_wr_rsp.fn;
      desc_in.addr        = walk_wr_rsp.addr;
      desc_in.ctx         = walk_head_ctx;
      desc_in.start_beat  = rsp_ctx.req[RING_W-1:0];
      desc_in.start_dword = rsp_ctx.dword;
      desc_in.beats_m1    = OUT_BEATS_W'(rsp_span_m1 >> LANE_W);
      desc_in.last_lane   = rsp_span_m1[LANE_W-1:0];
      desc_in.free_to     = rsp_req_next;
    end else if (drop_push) begin
      desc_push       = 1'b1;
      desc_in.tag     = sel_ctx.tag;
      desc_in.ctx     = sel;
      desc_in.free_to = sel_ctx.write;
    end
  end

  // Report closed tags and bytes past the length
  always_comb begin
    req_err_push = 1'b0;
    req_err_in   = '0;
    if (rsp_take && !rsp_ok && walk_wr_rsp.status == CHUNK_CLOSED) begin
      req_err_push = 1'b1;
      if (tag_finished[rsp_ctx.tag]) begin
        req_err_in.code      = ERR_D2H_EXCESS;
        req_err_in.fn        = walk_wr_rsp.fn;
        req_err_in.tag       = rsp_ctx.tag;
        req_err_in.tag_valid = 1'b1;
      end else begin
        req_err_in.code = ERR_D2H_CLOSED;
      end
      req_err_in.info = 32'(rsp_ctx.tag);
    end else if (drop_push && drop_needs_record) begin
      req_err_push         = 1'b1;
      req_err_in.code      = ERR_D2H_EXCESS;
      req_err_in.fn        = sel_ctx.fn;
      req_err_in.tag       = sel_ctx.tag;
      req_err_in.tag_valid = 1'b1;
      req_err_in.info      = 32'(sel_ctx.tag);
    end
  end

  // Walker request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_req_valid_q <= 1'b0;
      walk_req_q       <= '0;
    end else begin
      if (walk_issue) begin
        walk_req_valid_q <= 1'b1;
        walk_req_q.tag <= sel_ctx.tag;
        walk_req_q.max_bytes <= (sel_avail_bytes >= AVAIL_W'(CHUNK_BYTES)) ?
            CHUNK_W'(CHUNK_BYTES) : CHUNK_W'(sel_avail_bytes);
      end else if (walk_req_valid_q && walk_wr_req_ready) begin
        walk_req_valid_q <= 1'b0;
      end
    end
  end

  // Queue the contexts of requests in flight
  // The walker answers in request order, so the head names the context of the next answer.
  mbo_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(WALK_DEPTH)
  ) u_walk_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_issue),
      .in_ready (walk_ctx_ready),
      .in_data  (sel),
      /* verilator lint_off PINCONNECTEMPTY */  // a response is taken only while one is owed
      .out_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready(rsp_take),
      .out_data (walk_head_ctx),
      .count    (walk_owed)
  );

  // Mark contexts with a request in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_walking <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (walk_issue && sel == CTX_W'(c)) begin
          ctx_walking[c] <= 1'b1;
        end else if (rsp_take && walk_head_ctx == CTX_W'(c)) begin
          ctx_walking[c] <= 1'b0;
        end
      end
    end
  end

  assign wr_walk_req_valid = walk_req_valid_q;
  assign wr_walk_req       = walk_req_q;

  // ------------------------------------------------------------------
  // Descriptor queue and AW issue
  // ------------------------------------------------------------------

  logic                             desc_out_valid;
  logic                             desc_out_ready;
  desc_t                            desc_out;
  logic                             wq_in_valid;
  logic                             wq_in_ready;
  desc_t                            wq_in;
  logic                             aw_in_valid;
  logic                             aw_in_ready;
  mbo_ax_t                          aw_in;
  logic    [ WR_IDS-1:0]            id_busy;
  logic    [ WR_IDS-1:0]            id_error;
  logic    [ WR_IDS-1:0]            id_derr_todo;
  logic    [ WR_IDS-1:0]            id_record_todo;
  logic    [ WR_IDS-1:0][TAG_W-1:0] id_tag;
  logic    [   FN_W-1:0]            id_fn          [WR_IDS];
  logic                             id_available;
  logic    [WR_ID_W-1:0]            id_next;
  logic                             id_alloc;
  logic    [ WR_IDS-1:0]            id_release;

  mbo_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // Pick the lowest free write ID
  always_comb begin
    id_available = 1'b0;
    id_next      = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_available = 1'b1;
        id_next      = WR_ID_W'(i);
      end
    end
  end

  assign desc_out_ready = desc_out_valid && wq_in_ready &&
      (!desc_out.write || (aw_in_ready && id_available));
  assign id_alloc = desc_out_ready && desc_out.write;
  assign aw_in_valid = id_alloc;

  always_comb begin
    wq_in = desc_out;
    wq_in.id = id_next;
    aw_in = '{
        id: HID_W'(ID_WR_BASE) + HID_W'(id_next),
        addr: desc_out.addr,
        len: HLEN_W'(desc_out.beats_m1),
        fn: desc_out.fn
    };
  end

  assign wq_in_valid = desc_out_ready;

  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(wr_hport_aw_valid),
      .out_ready(hport_wr_aw_ready),
      .out_data (wr_hport_aw)
  );

  // ------------------------------------------------------------------
  // W data path
  // ------------------------------------------------------------------

  logic wq_out_valid;
  logic wq_out_ready;

  mbo_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(WQ_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_in_valid),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mbo_wr_align #(
      .CONTEXTS  (CONTEXTS),
      .RING_BEATS(RING_BEATS)
  ) u_align (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_write       (in_take),
      .buf_write_ctx   (in_target),
      .buf_write_beat  (in_slot),
      .buf_write_data  (in_beat.data),
      .desc_valid      (wq_out_valid),
      .desc_ready      (wq_out_ready),
      .desc_write      (wq_out.write),
      .desc_ctx        (wq_out.ctx),
      .desc_addr_lane  (wq_out.addr[LANE_W-1:0]),
      .desc_start_beat (wq_out.start_beat),
      .desc_start_dword(wq_out.start_dword),
      .desc_beats_m1   (wq_out.beats_m1),
      .desc_last_lane  (wq_out.last_lane),
      .w_valid         (wr_hport_w_valid),
      .w_ready         (hport_wr_w_ready),
      .w_beat          (wr_hport_w)
  );

  // Release ring beats once the reader is past them
  assign wq_pop = wq_out_ready;

  // ------------------------------------------------------------------
  // Write responses
  // ------------------------------------------------------------------

  logic [WR_ID_W-1:0] b_index;
  logic               b_error;
  logic               derr_out_valid;
  logic [WR_ID_W-1:0] derr_out_id;
  logic               derr_pick_valid;
  logic [WR_ID_W-1:0] derr_pick_id;
  logic               brec_valid;
  logic [WR_ID_W-1:0] brec_id;
  logic               brec_pick_valid;
  logic [WR_ID_W-1:0] brec_pick_id;
  logic               brec_take;
  logic               derr_take;

  assign b_index = WR_ID_W'(hport_wr_b.id - HID_W'(ID_WR_BASE));
  assign b_error = hport_wr_b_valid && hport_wr_b.resp != RESP_OKAY;

  // Free IDs at B, or once both error reports are taken
  always_comb begin
    for (int i = 0; i < WR_IDS; i++) begin
      id_release[i] = id_busy[i] && ((hport_wr_b_valid && !b_error && b_index == WR_ID_W'(i)) ||
          (id_error[i] && !id_derr_todo[i] && !id_record_todo[i]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy        <= '0;
      id_error       <= '0;
      id_derr_todo   <= '0;
      id_record_todo <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (id_alloc && id_next == WR_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (id_release[i]) begin
          id_busy[i]  <= 1'b0;
          id_error[i] <= 1'b0;
        end
        if (b_error && b_index == WR_ID_W'(i)) begin
          id_error[i]       <= 1'b1;
          id_derr_todo[i]   <= 1'b1;
          id_record_todo[i] <= 1'b1;
        end else begin
          if (derr_take && derr_out_id == WR_ID_W'(i)) begin
            id_derr_todo[i] <= 1'b0;
          end
          if (brec_take && brec_id == WR_ID_W'(i)) begin
            id_record_todo[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (id_alloc) begin
      id_tag[id_next] <= desc_out.tag;
      id_fn[id_next]  <= desc_out.fn;
    end
  end

  // Pick the lowest ID owing a data error report
  always_comb begin
    derr_pick_valid = 1'b0;
    derr_pick_id    = '0;
    brec_pick_valid = 1'b0;
    brec_pick_id    = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (id_derr_todo[i]) begin
        derr_pick_valid = 1'b1;
        derr_pick_id    = WR_ID_W'(i);
      end
      if (id_record_todo[i]) begin
        brec_pick_valid = 1'b1;
        brec_pick_id    = WR_ID_W'(i);
      end
    end
  end

  assign derr_take = derr_out_valid && cpl_wr_derr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_out_valid <= 1'b0;
      derr_out_id    <= '0;
    end else if (!derr_out_valid && derr_pick_valid) begin
      derr_out_valid <= 1'b1;
      derr_out_id    <= derr_pick_id;
    end else if (derr_take) begin
      derr_out_valid <= 1'b0;
    end
  end

  assign wr_cpl_derr_valid = derr_out_valid;
  assign wr_cpl_derr       = '{tag: id_tag[derr_out_id], kind: DERR_TRANSFER};

  // ------------------------------------------------------------------
  // Error records
  // ------------------------------------------------------------------

  logic         req_err_out_valid;
  logic         req_err_out_ready;
  mbo_err_rec_t req_err_out;
  logic         err_out_valid;
  mbo_err_rec_t err_out;
  logic         err_out_load;

  mbo_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_err_push),
      .in_ready (req_err_in_ready),
      .in_data  (req_err_in),
      .out_valid(req_err_out_valid),
      .out_ready(req_err_out_ready),
      .out_data (req_err_out),
      .count    (req_err_count)
  );

  // Latch a B error ID for the record path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brec_valid <= 1'b0;
      brec_id    <= '0;
    end else if (!brec_valid && brec_pick_valid) begin
      brec_valid <= 1'b1;
      brec_id    <= brec_pick_id;
    end else if (brec_take) begin
      brec_valid <= 1'b0;
    end
  end

  // Load the output register, write errors first
  assign err_out_load      = !err_out_valid || err_wr_ready;
  assign brec_take         = err_out_load && brec_valid;
  assign req_err_out_ready = err_out_load && !brec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_out_valid <= 1'b0;
      err_out       <= '0;
    end else if (err_out_load) begin
      err_out_valid <= brec_valid || req_err_out_valid;
      if (brec_valid) begin
        err_out <= '{
            code: ERR_DATA_WRITE,
            fn: id_fn[brec_id],
            qid: '0,
            tag: id_tag[brec_id],
            info: 32'(id_tag[brec_id]),
            tag_valid: 1'b1
        };
      end else if (req_err_out_valid) begin
        err_out <= req_err_out;
      end
    end
  end

  assign wr_err_valid  = err_out_valid;
  assign wr_err_record = err_out;

  // ------------------------------------------------------------------
  // Drain tracking
  // ------------------------------------------------------------------

  logic     drain_finish_valid;
  mbo_tag_t drain_finish;

  assign drain_tag = cpl_wr_drain.tag;

  mbo_wr_drain #(
      .CONTEXTS(CONTEXTS)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain_valid (cpl_wr_drain_valid),
      .drain_ready (wr_cpl_drain_ready),
      .drain       (cpl_wr_drain),
      .drain_hold  (in_valid && in_beat.tag == drain_tag),
      .drain_accept(drain_accept),
      .done_valid  (wr_cpl_drain_done_valid),
      .done        (wr_cpl_drain_done),
      .finish_valid(drain_finish_valid),
      .finish      (drain_finish),
      .ctx_match   (ctx_drain_match),
      .ctx_close   (ctx_close),
      .id_busy     (id_busy),
      .id_tag      (id_tag),
      .id_release  (id_release),
      .id_alloc    (id_alloc),
      .id_next     (id_next),
      .id_alloc_tag(desc_out.tag)
  );

  // Remember which tags reached their last byte
  // The mark stays until the drain has finished, because the drain's flush can still find
  // bytes past the length.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_finished <= '0;
    end else begin
      if (rsp_last_ok) begin
        tag_finished[walk_wr_rsp.tag] <= 1'b1;
      end
      if (drain_finish_valid) begin
        tag_finished[drain_finish.tag] <= 1'b0;
      end
    end
  end

endmodule
