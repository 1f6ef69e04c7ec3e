// Write mover chunk requests

module mbo_wr_req
  import mbo_pkg::*;
  import mbo_wr_pkg::*;
#(
    parameter  int NUM_FUNCS = PF_FUNCS,
    parameter  int CONTEXTS  = WR_CONTEXTS,
    localparam int CTX_W     = $clog2(CONTEXTS),
    localparam int RING_W    = WR_RING_W,
    localparam int DWORD_W   = WR_DWORD_W,
    localparam int SERIAL_W  = WR_DESC_SERIAL_W,
    localparam int LANE_W    = WR_LANE_W,
    localparam int BEATS_W   = WR_OUT_BEATS_W
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input wr_ctx_t [CONTEXTS-1:0]              ctx_state,
    input logic    [CONTEXTS-1:0]              ctx_want_walk,
    input logic    [CONTEXTS-1:0]              ctx_want_drop,
    input logic    [CONTEXTS-1:0]              ctx_want_push,
    input logic    [CONTEXTS-1:0][CHUNK_W-1:0] ctx_max_bytes,

    // Context updates
    output logic [CONTEXTS-1:0] ctx_walking,
    output logic                rsp_take,
    output logic                rsp_ok,
    output logic                rsp_closed,
    output logic                rsp_check,
    output logic                rsp_evict,
    output logic                rsp_last,
    output logic [   CTX_W-1:0] rsp_ctx,
    output logic [    FN_W-1:0] rsp_fn,
    output logic                rsp_probe,
    output logic [    RING_W:0] rsp_slot_req,
    output logic [ DWORD_W-1:0] rsp_slot_dword,
    output logic [ HADDR_W-1:0] rsp_addr,
    output logic [ CHUNK_W-1:0] rsp_length,
    output logic [CONTEXTS-1:0] drop_grant,
    output logic                drop_record,
    output logic [    RING_W:0] drop_to,
    output logic                grant_push,

    // Eviction of a context whose check is answered alone
    input logic             evict_ready,
    input logic [CTX_W-1:0] evict_ctx,

    // Chunk service
    output logic           wr_walk_req_valid,
    input  logic           walk_wr_req_ready,
    output mbo_chunk_req_t wr_walk_req,
    input  logic           walk_wr_rsp_valid,
    input  mbo_chunk_rsp_t walk_wr_rsp,

    // Descriptor queue
    output logic     [SERIAL_W-1:0] desc_pushes,
    output logic                    desc_out_valid,
    input  logic                    desc_out_ready,
    output wr_desc_t                desc_out,

    // Error records
    output logic             req_err_out_valid,
    input  logic             req_err_out_ready,
    output mbo_err_rec_t     req_err_out,
    output logic             record_excess_valid,
    output logic [TAG_W-1:0] record_excess_tag,

    // Drain end, which clears the finished mark of its tag
    input logic     drain_finish_valid,
    input mbo_tag_t drain_finish,

    // Checker view
    output logic walk_wait
);

  localparam int TAGS = num_tags_of(NUM_FUNCS);
  localparam int WALK_DEPTH = 4;
  localparam int WALK_COUNT_W = $clog2(WALK_DEPTH + 1);
  localparam int DESC_DEPTH = WR_DESC_DEPTH;
  localparam int DESC_COUNT_W = WR_DESC_COUNT_W;
  localparam int ERR_DEPTH = 6;
  localparam int ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam int ROOM_W = $clog2(DESC_DEPTH + ERR_DEPTH + WALK_DEPTH + 1);
  localparam int PICK_W = 1 << CTX_W;
  localparam int REQ_SUM_W = RING_W + 1 + LANE_W;
  localparam int ROUND_UP_BYTES = HBEAT_BYTES - 4;
  localparam int BLOCK_W = $clog2(CHUNK_BYTES);

  // OR all lower bits in log2(CONTEXTS) levels
  function automatic logic [CONTEXTS-1:0] any_below(input logic [CONTEXTS-1:0] bits);
    logic [CONTEXTS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < CONTEXTS; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Keep the lowest request
  function automatic logic [CONTEXTS-1:0] lowest(input logic [CONTEXTS-1:0] requests);
    return requests & ~any_below(requests);
  endfunction

  // Encode a one-hot vector
  function automatic logic [CTX_W-1:0] encode(input logic [CONTEXTS-1:0] onehot);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (onehot[c]) begin
        index = index | CTX_W'(c);
      end
    end
    return index;
  endfunction

  // Find the index of the lowest request in a tree of pairs
  // Without a request the index is of no use, so it is left as the tree gives it.
  function automatic logic [CTX_W-1:0] lowest_index(input logic [CONTEXTS-1:0] requests);
    logic [PICK_W-1:0]            valid;
    logic [PICK_W-1:0][CTX_W-1:0] index;
    valid = PICK_W'(requests);
    for (int c = 0; c < PICK_W; c++) begin
      index[c] = CTX_W'(c);
    end
    for (int width = PICK_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        index[i] = valid[2*i] ? index[2*i] : index[2*i+1];
        valid[i] = valid[2*i] | valid[2*i+1];
      end
    end
    return index[0];
  endfunction

  // Tell whether the lowest request is one of the marked contexts, in a tree of pairs
  function automatic logic lowest_marked(input logic [CONTEXTS-1:0] requests,
                                         input logic [CONTEXTS-1:0] marks);
    logic [PICK_W-1:0] valid;
    logic [PICK_W-1:0] hit;
    valid = PICK_W'(requests);
    hit   = PICK_W'(requests & marks);
    for (int width = PICK_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        hit[i]   = valid[2*i] ? hit[2*i] : hit[2*i+1];
        valid[i] = valid[2*i] | valid[2*i+1];
      end
    end
    return hit[0];
  endfunction

  logic                              walk_req_valid_q;
  mbo_chunk_req_t                    walk_req_q;
  logic           [WALK_COUNT_W-1:0] walk_owed;
  wr_walk_slot_t                     walk_slot_in;
  wr_walk_slot_t                     walk_head;
  logic           [DESC_COUNT_W-1:0] desc_count;
  logic           [ ERR_COUNT_W-1:0] req_err_count;
  logic                              engine_room;
  logic                              walk_room;
  logic           [    CONTEXTS-1:0] walk_candidates;
  logic           [    CONTEXTS-1:0] drop_candidates;
  logic           [    CONTEXTS-1:0] priority_mask;
  logic           [    CONTEXTS-1:0] requests_all;
  logic           [    CONTEXTS-1:0] masked_all;
  logic           [    CONTEXTS-1:0] masked_walk;
  logic           [    CONTEXTS-1:0] upper_all;
  logic           [    CONTEXTS-1:0] first_all;
  logic                              wrap_all;
  logic           [    CONTEXTS-1:0] grant_all;
  logic           [    CONTEXTS-1:0] grant_walk;
  logic           [    CONTEXTS-1:0] drop_grant_all;
  logic           [    CONTEXTS-1:0] drop_grant_now;
  logic                              drop_record_now;
  logic                              sel_push;
  logic                              rsp_ends;
  logic           [     BEATS_W-1:0] rsp_beats_m1;
  logic           [      LANE_W-1:0] rsp_lane;
  logic           [        RING_W:0] rsp_req_next;
  logic                              head_held;
  // The answer reads only the held part of its context.
  /* verilator lint_off UNUSEDSIGNAL */
  wr_ctx_t                           head_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [     BLOCK_W-1:0] rsp_end;
  // Only the beat of the write's start counts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [     BLOCK_W-1:0] start_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [        TAGS-1:0] tag_excess;
  logic                              excess_mark;
  logic           [       TAG_W-1:0] excess_tag;
  logic                              desc_push;
  // The queue is never pushed full, which the checker confirms.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              desc_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              drop_push_all;
  logic                              record_all;
  logic                              record_walk;
  logic           [       CTX_W-1:0] sel_all;
  logic           [    CONTEXTS-1:0] ctx_record;
  logic           [    CONTEXTS-1:0] sel_grant;
  logic           [       CTX_W-1:0] sel;
  logic                              drop_push;
  // The engine reads only the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wr_ctx_t                           sel_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [     CHUNK_W-1:0] sel_max_bytes;
  mbo_err_rec_t                      req_err_in;
  logic           [        TAGS-1:0] tag_finished;
  wr_desc_t                          desc_in;
  logic                              walk_issue;
  logic                              walk_ctx_ready;
  logic                              req_err_push;
  // Pushes are guarded by the room count, so the ready is seen only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              req_err_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cursor arithmetic of a response

  // Reserve queue room for every answer still owed
  // The walker answers without a ready, so a request or a drop is started only when the
  // descriptor and record queues can take it and every answer ahead of it.
  assign walk_wait = walk_owed != '0;
  assign engine_room = ROOM_W'(desc_count) + ROOM_W'(walk_owed) < ROOM_W'(DESC_DEPTH) &&
      ROOM_W'(req_err_count) + ROOM_W'(walk_owed) < ROOM_W'(ERR_DEPTH);
  assign walk_room = engine_room && !walk_req_valid_q && walk_ctx_ready;
  assign walk_candidates = ctx_want_walk & ~ctx_walking & {CONTEXTS{walk_room}};
  assign drop_candidates = (ctx_want_drop | ctx_want_push) & ~drop_grant &
      {CONTEXTS{engine_room}};

  // Serve the contexts in turn
  // A walker answer holds back the drops of its cycle, and it arrives late. Arbitrate with and
  // without the drops from the same pointer and let the answer valid pick one at the end.
  assign requests_all = walk_candidates | drop_candidates;
  assign masked_all = requests_all & priority_mask;
  assign masked_walk = walk_candidates & priority_mask;
  assign upper_all = lowest(masked_all);
  assign first_all = lowest(requests_all);
  assign wrap_all = masked_all == '0;
  assign grant_all = wrap_all ? first_all : upper_all;
  assign grant_walk = masked_walk != '0 ? lowest(masked_walk) : lowest(walk_candidates);
  assign sel_grant = walk_wr_rsp_valid ? grant_walk : grant_all;
  assign sel = walk_wr_rsp_valid ? encode(grant_walk) : sel_all;

  // Point just past the granted context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (sel_grant != '0) begin
      priority_mask <= any_below(sel_grant);
    end
  end

  // Select the granted context one-hot, because the encoded index comes too late for a mux
  always_comb begin
    sel_ctx       = '0;
    sel_max_bytes = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      sel_ctx       = sel_ctx | (sel_grant[c] ? ctx_state[c] : '0);
      sel_max_bytes = sel_max_bytes | (sel_grant[c] ? ctx_max_bytes[c] : '0);
    end
  end

  // Mark the contexts whose drop reports bytes past the length
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_record[c] = ctx_state[c].mode == MODE_FINISHED && !ctx_state[c].excess_sent;
    end
  end

  // Decode the grant for the queues and the context block
  // These feed the queue pushes and the registered grant, so each is decoded from both halves
  // of the arbitration before the wrap and the answer valid select it. Only walk requests
  // remain while an answer is taken.
  always_comb begin
    if (wrap_all) begin
      sel_all       = lowest_index(requests_all);
      drop_push_all = lowest_marked(requests_all, ~ctx_want_walk);
      record_all    = lowest_marked(requests_all, ctx_record);
    end else begin
      sel_all       = lowest_index(masked_all);
      drop_push_all = lowest_marked(masked_all, ~ctx_want_walk);
      record_all    = lowest_marked(masked_all, ctx_record);
    end
    if (masked_walk == '0) begin
      record_walk = lowest_marked(walk_candidates, ctx_record);
    end else begin
      record_walk = lowest_marked(masked_walk, ctx_record);
    end
  end

  assign drop_grant_all = grant_all & ~ctx_want_walk;
  assign walk_issue = walk_wr_rsp_valid ? walk_candidates != '0 : (grant_all & ctx_want_walk) != '0;
  assign drop_grant_now = walk_wr_rsp_valid ? '0 : drop_grant_all;
  assign drop_push = !walk_wr_rsp_valid && drop_push_all;
  assign drop_record_now = walk_wr_rsp_valid ? record_walk : record_all;

  // Register the drop grant for the context block
  // The context moves its cursor a cycle after the drop, to the write position the drop
  // covered. Its stale request of that cycle is masked above.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_grant  <= '0;
      drop_record <= 1'b0;
      drop_to     <= '0;
      grant_push  <= 1'b0;
    end else begin
      drop_grant  <= drop_grant_now;
      drop_record <= drop_record_now;
      drop_to     <= sel_ctx.write;
      grant_push  <= sel_push;
    end
  end

  // Take the cursor of the answered context from its request slot
  // A context's cursor does not move while its request is in flight.
  assign rsp_take = walk_wait && walk_wr_rsp_valid;
  assign rsp_ok = walk_wr_rsp.status == CHUNK_OK && (walk_wr_rsp.length != '0 || walk_head.probe);
  assign rsp_closed = walk_wr_rsp.status == CHUNK_CLOSED;
  assign rsp_check = walk_head.check;
  assign rsp_last = walk_wr_rsp.last;
  assign rsp_ctx = walk_head.ctx[CTX_W-1:0];
  assign rsp_fn = walk_wr_rsp.fn;
  assign rsp_addr = walk_wr_rsp.addr;
  assign rsp_length = walk_wr_rsp.length;
  assign rsp_probe = walk_head.probe;
  assign rsp_slot_req = walk_head.req;
  assign rsp_slot_dword = walk_head.dword;

  // Let the victim's check write its held part when no other answer is owed
  assign rsp_evict = evict_ready && walk_owed == WALK_COUNT_W'(1) &&
      walk_head.ctx[CTX_W-1:0] == evict_ctx;

  // Write an answer at once when it reaches the block end or the last byte, else hold it
  // A held part lies in the same block just ahead of the answer, so the write starts at the
  // held address and ends where the answer ends. A zero-byte answer starts just past the held
  // part, so it writes exactly the held part.
  assign head_ctx  = ctx_state[walk_head.ctx[CTX_W-1:0]];
  assign head_held = head_ctx.hold_valid;
  assign rsp_end   = BLOCK_W'(walk_wr_rsp.addr[BLOCK_W-1:0] + walk_wr_rsp.length[BLOCK_W-1:0] -
      1'b1);
  assign rsp_ends  = walk_wr_rsp.last || rsp_end == '1 || walk_head.probe;
  assign start_low = head_held ? head_ctx.hold_addr[BLOCK_W-1:0] : walk_wr_rsp.addr[BLOCK_W-1:0];
  assign rsp_beats_m1 = BEATS_W'(rsp_end[BLOCK_W-1:LANE_W] - start_low[BLOCK_W-1:LANE_W]);
  assign rsp_lane = rsp_end[LANE_W-1:0];

  // Add the cursor, the chunk and the round-up of a last chunk in one sum
  // The 28 bytes added to a last chunk carry into the next beat once the chunk ends past the
  // first dword of a beat.
  assign rsp_req_next = (RING_W + 1)'((REQ_SUM_W'({walk_head.req, {LANE_W{1'b0}}}) +
      REQ_SUM_W'({walk_head.dword, 2'b00}) + REQ_SUM_W'(walk_wr_rsp.length) +
      REQ_SUM_W'(walk_wr_rsp.last ? ROUND_UP_BYTES : 0)) >> LANE_W);

  // Build the descriptor for a translated chunk or a dropped stretch
  // A check writes nothing, except the eviction's check, which writes the victim's held part.
  assign desc_push = walk_wr_rsp_valid ?
      walk_wait && rsp_ok && rsp_ends && (!walk_head.check || rsp_evict) : drop_push_all;

  // The queue takes the descriptor only with desc_push, so a drop needs no select of its own.
  // A granted context that holds a part is writing it, because a context with a held part
  // never asks for a drop. Only a context whose tag failed its translation writes a held part
  // without a walker answer.
  assign sel_push = sel_ctx.hold_valid;

  always_comb begin
    desc_in = '0;
    if (rsp_take && rsp_ok) begin
      desc_in.write       = 1'b1;
      desc_in.tag         = walk_head.tag;
      desc_in.fn          = walk_wr_rsp.fn;
      desc_in.addr        = head_held ? head_ctx.hold_addr : walk_wr_rsp.addr;
      desc_in.ctx         = walk_head.ctx;
      desc_in.start_beat  = head_held ? head_ctx.hold_beat : walk_head.req[RING_W-1:0];
      desc_in.start_dword = head_held ? head_ctx.hold_dword : walk_head.dword;
      desc_in.beats_m1    = rsp_beats_m1;
      desc_in.last_lane   = rsp_lane;
      desc_in.free_to     = rsp_req_next;
    end else if (sel_push) begin
      desc_in.write       = 1'b1;
      desc_in.tag         = sel_ctx.tag;
      desc_in.fn          = sel_ctx.fn;
      desc_in.addr        = sel_ctx.hold_addr;
      desc_in.ctx         = WR_CTX_W'(sel);
      desc_in.start_beat  = sel_ctx.hold_beat;
      desc_in.start_dword = sel_ctx.hold_dword;
      desc_in.beats_m1    = sel_ctx.hold_beats_m1;
      desc_in.last_lane   = sel_ctx.hold_lane;
      desc_in.free_to     = sel_ctx.req;
    end else begin
      desc_in.tag     = sel_ctx.tag;
      desc_in.ctx     = WR_CTX_W'(sel);
      desc_in.free_to = sel_ctx.write;
    end
  end

  // Report closed tags and bytes past the length
  always_comb begin
    req_err_push = 1'b0;
    req_err_in   = '0;
    if (rsp_take && !rsp_ok && walk_wr_rsp.status == CHUNK_CLOSED &&
        !tag_excess[walk_head.tag]) begin
      req_err_push = 1'b1;
      if (tag_finished[walk_head.tag]) begin
        req_err_in.code      = ERR_D2H_EXCESS;
        req_err_in.fn        = walk_wr_rsp.fn;
        req_err_in.tag       = walk_head.tag;
        req_err_in.tag_valid = 1'b1;
      end else begin
        req_err_in.code = ERR_D2H_CLOSED;
      end
      req_err_in.info = 32'(walk_head.tag);
    end else if (drop_push && drop_record_now) begin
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
        walk_req_valid_q     <= 1'b1;
        walk_req_q.tag       <= sel_ctx.tag;
        walk_req_q.max_bytes <= sel_max_bytes;
      end else if (walk_req_valid_q && walk_wr_req_ready) begin
        walk_req_valid_q <= 1'b0;
      end
    end
  end

  assign wr_walk_req_valid = walk_req_valid_q;
  assign wr_walk_req = walk_req_q;

  // Queue the contexts of requests in flight
  // The walker answers in request order, so the head names the context of the next answer.
  assign walk_slot_in = '{
          ctx: WR_CTX_W'(sel),
          tag: sel_ctx.tag,
          req: sel_ctx.req,
          dword: sel_ctx.dword,
          probe: sel_max_bytes == '0,
          check: sel_max_bytes == '0 && sel_ctx.check && !sel_ctx.hold_out
      };

  mbo_fifo #(
      .WIDTH($bits(wr_walk_slot_t)),
      .DEPTH(WALK_DEPTH)
  ) u_walk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_issue),
      .in_ready (walk_ctx_ready),
      .in_data  (walk_slot_in),
      /* verilator lint_off PINCONNECTEMPTY */  // a response is taken only while one is owed
      .out_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready(rsp_take),
      .out_data (walk_head),
      .count    (walk_owed)
  );

  // Mark contexts with a request in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_walking <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (walk_issue && sel_grant[c]) begin
          ctx_walking[c] <= 1'b1;
        end else if (rsp_take && walk_head.ctx == WR_CTX_W'(c)) begin
          ctx_walking[c] <= 1'b0;
        end
      end
    end
  end

  // Count the pushed descriptors for the drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pushes <= '0;
    end else if (desc_push) begin
      desc_pushes <= desc_pushes + 1'b1;
    end
  end

  // Descriptor and record queues
  mbo_fifo #(
      .WIDTH($bits(wr_desc_t)),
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

  // Remember which tags reached their last byte and which reported bytes past it
  // The marks stay until the drain has finished, because a tag's context closes at its last
  // byte and later packets open a new one, which must not report the excess again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_mark <= 1'b0;
      excess_tag  <= '0;
    end else begin
      excess_mark <= req_err_push && req_err_in.code == ERR_D2H_EXCESS;
      excess_tag  <= req_err_in.tag;
    end
  end

  assign record_excess_valid = excess_mark;
  assign record_excess_tag   = excess_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_finished <= '0;
      tag_excess   <= '0;
    end else begin
      if (rsp_take && rsp_ok && rsp_last) begin
        tag_finished[walk_wr_rsp.tag] <= 1'b1;
      end
      if (excess_mark) begin
        tag_excess[excess_tag] <= 1'b1;
      end
      if (drain_finish_valid) begin
        tag_finished[drain_finish.tag] <= 1'b0;
        tag_excess[drain_finish.tag]   <= 1'b0;
      end
    end
  end

endmodule
