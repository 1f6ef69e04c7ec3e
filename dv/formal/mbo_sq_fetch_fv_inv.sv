// Fetcher proof invariants

module mbo_sq_fetch_fv_inv
  import mbo_pkg::*;
  import mbo_sq_fetch_fv_pkg::*;
#(
    parameter int QUEUE_ID_W = 2,
    parameter int NUMBER_W = 4,
    parameter int NUMBER_LSB = 6,
    parameter int WORD_W = 12,
    parameter bit BUFFER_SEEN = 1'b1,
    localparam int SLOT_W = $clog2(FETCH_SLOTS),
    localparam int ID_SLOT_W = $clog2(ID_FETCH_NUM),
    localparam int ROUND_W = SLOT_W - ID_SLOT_W,
    localparam int ENTRY_W = $clog2(FETCH_MAX_ENTRIES),
    localparam int BEAT_W = ENTRY_W + 1,
    localparam int SLOT_COUNT_W = $clog2(FETCH_SLOTS + 1),
    localparam int READ_COUNT_W = $clog2(FETCH_SLOTS / ID_FETCH_NUM + 1),
    localparam int OUT_PTR_W = $clog2(INV_OUT_DEPTH),
    localparam int OUT_COUNT_W = $clog2(INV_OUT_DEPTH + 1),
    localparam int RETIRE_PTR_W = $clog2(INV_RETIRE_DEPTH),
    localparam int RETIRE_COUNT_W = $clog2(INV_RETIRE_DEPTH + 1),
    localparam int FREE_PENDING_W = $clog2(FETCH_SLOTS + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // Harness events and counters
    input logic                    claim_valid,
    input logic [     CLAIM_W-1:0] claim_count,
    input logic [      WORD_W-1:0] claim_word,
    input logic                    ar_handshake,
    input logic                    r_valid,
    input logic [   ID_SLOT_W-1:0] r_pick,
    input logic                    r_last,
    input logic                    sqe_pop,
    input logic [  QUEUE_ID_W-1:0] watch_gq,
    input logic [SLOT_COUNT_W-1:0] slots_used,
    input logic [    NUMBER_W-1:0] delivered,
    input logic [    NUMBER_W-1:0] held,
    input logic [    NUMBER_W-1:0] unretired,

    // Host memory model, reads placed by slot
    input logic [ID_FETCH_NUM-1:0][     ROUND_W-1:0] host_head,
    input logic [ID_FETCH_NUM-1:0][     ROUND_W-1:0] host_tail,
    input logic [ID_FETCH_NUM-1:0][READ_COUNT_W-1:0] host_count,
    input logic [ID_FETCH_NUM-1:0][      HLEN_W-1:0] host_beat,
    input logic [ FETCH_SLOTS-1:0][      WORD_W-1:0] host_word,
    input logic [ FETCH_SLOTS-1:0][      HLEN_W-1:0] host_len,

    // Fetcher state
    input logic [          SLOT_W-1:0]                dut_alloc_slot,
    input logic [    SLOT_COUNT_W-1:0]                dut_ar_count,
    input logic [          SLOT_W-1:0]                dut_ar_read_ptr,
    input logic [          SLOT_W-1:0]                dut_ar_write_ptr,
    input logic [     FETCH_SLOTS-1:0][ID_SLOT_W-1:0] dut_ar_id,
    input logic [     FETCH_SLOTS-1:0][   WORD_W-1:0] dut_ar_word,
    input logic [     FETCH_SLOTS-1:0][   HLEN_W-1:0] dut_ar_len,
    input logic                                       dut_fill_valid,
    input logic [       ID_SLOT_W-1:0]                dut_fill_id,
    input logic [          WORD_W-1:0]                dut_fill_word,
    input logic                                       dut_fill_last,
    input logic [    ID_FETCH_NUM-1:0][  ROUND_W-1:0] dut_rx_round,
    input logic [    ID_FETCH_NUM-1:0][   BEAT_W-1:0] dut_rx_beat,
    input logic [     FETCH_SLOTS-1:0]                dut_arrived,
    input logic [     FETCH_SLOTS-1:0]                dut_unretired,
    input logic [     FETCH_SLOTS-1:0][     GQ_W-1:0] dut_meta_gq,
    input logic [     FETCH_SLOTS-1:0][  CLAIM_W-1:0] dut_meta_count,
    input logic [INV_BUFFER_DEPTH-1:0][   WORD_W-1:0] dut_buffer_word,
    input logic [          SLOT_W-1:0]                dut_head_slot,
    input logic [         ENTRY_W-1:0]                dut_drain_entry,
    input logic                                       dut_drain_half,
    input logic [     OUT_COUNT_W-1:0]                dut_drain_in_flight,
    input logic                                       dut_drain_slot_done,
    input logic                                       dut_stage_valid,
    input logic                                       dut_stage_half,
    input logic [          SLOT_W-1:0]                dut_stage_slot,
    input logic                                       dut_stage_first,
    input logic                                       dut_stage_last,
    input logic [            GQ_W-1:0]                dut_stage_gq,
    input logic [         CLAIM_W-1:0]                dut_stage_count,
    input logic [          WORD_W-1:0]                dut_stage_word,
    input logic [          WORD_W-1:0]                dut_low_word,
    input logic [     OUT_COUNT_W-1:0]                dut_out_count,
    input logic [       OUT_PTR_W-1:0]                dut_out_read_ptr,
    input logic [       OUT_PTR_W-1:0]                dut_out_write_ptr,
    input logic [   INV_OUT_DEPTH-1:0][   WORD_W-1:0] dut_out_low_word,
    input logic [   INV_OUT_DEPTH-1:0][   WORD_W-1:0] dut_out_high_word,
    input logic [   INV_OUT_DEPTH-1:0][     GQ_W-1:0] dut_out_gq,
    input logic [   INV_OUT_DEPTH-1:0][   SLOT_W-1:0] dut_out_slot,
    input logic [   INV_OUT_DEPTH-1:0]                dut_out_first,
    input logic [   INV_OUT_DEPTH-1:0]                dut_out_last,
    input logic [   INV_OUT_DEPTH-1:0][  CLAIM_W-1:0] dut_out_entries,
    input logic [  RETIRE_COUNT_W-1:0]                dut_retire_count,
    input logic [    RETIRE_PTR_W-1:0]                dut_retire_read_ptr,
    input logic [    RETIRE_PTR_W-1:0]                dut_retire_write_ptr,
    input logic [INV_RETIRE_DEPTH-1:0][     GQ_W-1:0] dut_retire_gq,
    input logic [INV_RETIRE_DEPTH-1:0][  CLAIM_W-1:0] dut_retire_entries,
    input logic [  FREE_PENDING_W-1:0]                dut_free_pending
);

  localparam int GQ_LSB = NUMBER_LSB + NUMBER_W + 1;
  localparam int SUM_W = CLAIM_W + SLOT_W + 2;

  // Checks, each a condition and two values that must then agree
  logic [      CHECKS-1:0]              check_need;
  logic [      CHECKS-1:0][CHECK_W-1:0] check_seen;
  logic [      CHECKS-1:0][CHECK_W-1:0] check_due;

  // Shadow of the slot ring
  logic [      SLOT_W-1:0]              alloc;
  logic [SLOT_COUNT_W-1:0]              live_count;
  logic [SLOT_COUNT_W-1:0]              ar_pending;
  logic [SLOT_COUNT_W-1:0]              drained_count;
  logic [     ENTRY_W-1:0]              pop_entry;
  logic [ FETCH_SLOTS-1:0][ WORD_W-1:0] slot_word;
  logic [ FETCH_SLOTS-1:0][CLAIM_W-1:0] slot_count;
  logic [ FETCH_SLOTS-1:0]              slot_done;

  // Ring positions
  logic                                 claim_alloc;
  logic                                 host_last;
  logic [      SLOT_W-1:0]              host_slot;
  logic                                 last_pop;
  logic [      SLOT_W-1:0]              oldest;
  logic [SLOT_COUNT_W-1:0]              issued_count;
  logic [      SLOT_W-1:0]              ar_next;
  logic [      SLOT_W-1:0]              fill_slot;
  logic [ FETCH_SLOTS-1:0][ SLOT_W-1:0] offset;
  logic [ FETCH_SLOTS-1:0]              live;
  logic [ FETCH_SLOTS-1:0]              issued;
  logic [ FETCH_SLOTS-1:0]              drained;
  logic [ FETCH_SLOTS-1:0]              watched;
  logic [ FETCH_SLOTS-1:0]              at_host;
  logic [ FETCH_SLOTS-1:0]              filled;
  logic [ FETCH_SLOTS-1:0][ HLEN_W-1:0] slot_len;
  logic [ INV_OUT_DEPTH:0][ SLOT_W-1:0] pos_slot;
  logic [ INV_OUT_DEPTH:0][ENTRY_W-1:0] pos_entry;

  assign claim_alloc = claim_valid && claim_count != '0;
  assign host_last   = r_valid && r_last;
  assign host_slot   = {host_head[r_pick], r_pick};
  assign last_pop    = sqe_pop && (CLAIM_W'(pop_entry) + 1'b1 == slot_count[oldest]);

  // Follow claims, reads and pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc         <= '0;
      live_count    <= '0;
      ar_pending    <= '0;
      drained_count <= '0;
      pop_entry     <= '0;
      slot_done     <= '0;
    end else begin
      alloc <= alloc + SLOT_W'(claim_alloc);
      live_count <= live_count + SLOT_COUNT_W'(claim_alloc) - SLOT_COUNT_W'(last_pop);
      ar_pending <= ar_pending + SLOT_COUNT_W'(claim_alloc) - SLOT_COUNT_W'(ar_handshake);
      drained_count <= drained_count + SLOT_COUNT_W'(dut_drain_slot_done) - SLOT_COUNT_W'(last_pop);
      if (last_pop) begin
        pop_entry <= '0;
      end else if (sqe_pop) begin
        pop_entry <= pop_entry + 1'b1;
      end
      if (claim_alloc) begin
        slot_done[alloc] <= 1'b0;
      end
      if (host_last) begin
        slot_done[host_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim_alloc) begin
      slot_word[alloc]  <= claim_word;
      slot_count[alloc] <= claim_count;
    end
  end

  // Place every slot in the ring
  // Live slots run from the oldest one, whose entries are popped next, up to the allocation
  // pointer. Reads leave in ring order, so the issued slots are the oldest live ones.
  assign oldest       = alloc - SLOT_W'(live_count);
  assign issued_count = live_count - ar_pending;
  assign ar_next      = oldest + SLOT_W'(issued_count);
  assign fill_slot    = {dut_rx_round[dut_fill_id], dut_fill_id};

  always_comb begin
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      offset[s] = SLOT_W'(s) - oldest;
      live[s] = SLOT_COUNT_W'(offset[s]) < live_count;
      issued[s] = SLOT_COUNT_W'(offset[s]) < issued_count;
      drained[s] = SLOT_COUNT_W'(offset[s]) < drained_count;
      watched[s] = slot_word[s][GQ_LSB+:QUEUE_ID_W] == watch_gq;
      at_host[s] = live[s] && issued[s] && !slot_done[s];
      filled[s] = live[s] && slot_done[s]
          && !(dut_fill_valid && dut_fill_last && fill_slot == SLOT_W'(s));
      slot_len[s] = HLEN_W'({slot_count[s], 1'b0}) - 1'b1;
    end
  end

  // Walk the entries from the next pop
  always_comb begin
    logic [ SLOT_W-1:0] walk_slot;
    logic [ENTRY_W-1:0] walk_entry;
    walk_slot  = oldest;
    walk_entry = pop_entry;
    for (int j = 0; j <= INV_OUT_DEPTH; j++) begin
      pos_slot[j]  = walk_slot;
      pos_entry[j] = walk_entry;
      if (CLAIM_W'(walk_entry) + 1'b1 < slot_count[walk_slot]) begin
        walk_entry = walk_entry + 1'b1;
      end else begin
        walk_slot  = walk_slot + 1'b1;
        walk_entry = '0;
      end
    end
  end

  function automatic logic [WORD_W-1:0] beat_word(input logic [WORD_W-1:0] base,
                                                  input logic [BEAT_W-1:0] beat);
    return base + WORD_W'(beat) * WORD_W'(HBEAT_BYTES);
  endfunction

  // Compare the fetcher and the host model with the shadow
  always_comb begin
    logic [SLOT_COUNT_W-1:0] host_due;
    logic [   ID_SLOT_W-1:0] id_step;
    logic [   ID_SLOT_W-1:0] slot_id;
    logic [     ROUND_W-1:0] slot_round;
    // verilator lint_off UNUSEDSIGNAL
    // Only the round bits of the next slot are compared.
    logic [      SLOT_W-1:0] next_slot;
    // verilator lint_on UNUSEDSIGNAL
    logic [      SLOT_W-1:0] place_slot;
    logic [   OUT_PTR_W-1:0] out_place;
    logic [RETIRE_PTR_W-1:0] retire_place;
    logic [      SLOT_W-1:0] ar_place;
    logic                    fill_here;
    logic [      SLOT_W-1:0] beat_slot;
    logic [      BEAT_W-1:0] beat_index;
    logic [   ID_SLOT_W-1:0] beat_id;
    logic                    beat_seen;
    logic [       SUM_W-1:0] between;
    logic [    NUMBER_W-1:0] popped_watched;
    logic [    NUMBER_W-1:0] held_due;
    logic [    NUMBER_W-1:0] unretired_due;
    logic [    NUMBER_W-1:0] number_due;
    logic                    head_live;
    logic [      SLOT_W-1:0] stage_pos_slot;
    logic [     ENTRY_W-1:0] stage_pos_entry;
    logic [      WORD_W-1:0] entry_low;

    for (int k = 0; k < CHECKS; k++) begin
      check_need[k] = 1'b0;
      check_seen[k] = '0;
      check_due[k]  = '0;
    end

    // Slot and credit counts
    check_need[C_ALLOC] = 1'b1;
    check_seen[C_ALLOC] = CHECK_W'(dut_alloc_slot);
    check_due[C_ALLOC] = CHECK_W'(alloc);

    check_need[C_COUNTS] = 1'b1;
    check_seen[C_COUNTS] = CHECK_W'(live_count <= SLOT_COUNT_W'(FETCH_SLOTS)
        && ar_pending <= live_count && drained_count <= issued_count
        && slots_used <= SLOT_COUNT_W'(FETCH_SLOTS));
    check_due[C_COUNTS] = CHECK_W'(1);

    check_need[C_CREDIT] = 1'b1;
    check_seen[C_CREDIT] = CHECK_W'(slots_used);
    check_due[C_CREDIT] = CHECK_W'(live_count) + CHECK_W'(dut_free_pending);

    // Read queue
    check_need[C_AR_COUNT] = 1'b1;
    check_seen[C_AR_COUNT] = CHECK_W'(dut_ar_count);
    check_due[C_AR_COUNT] = CHECK_W'(ar_pending);

    check_need[C_AR_PTRS] = 1'b1;
    check_seen[C_AR_PTRS] = CHECK_W'(SLOT_W'(dut_ar_write_ptr - dut_ar_read_ptr));
    check_due[C_AR_PTRS] = CHECK_W'(SLOT_W'(ar_pending));

    for (int j = 0; j < FETCH_SLOTS; j++) begin
      ar_place = dut_ar_read_ptr + SLOT_W'(j);
      place_slot = ar_next + SLOT_W'(j);
      check_need[C_AR_ENTRY+j] = SLOT_COUNT_W'(j) < ar_pending;
      check_seen[C_AR_ENTRY+j] = CHECK_W'({
        dut_ar_id[ar_place], dut_ar_word[ar_place], dut_ar_len[ar_place]
      });
      check_due[C_AR_ENTRY+j] = CHECK_W'({
        place_slot[ID_SLOT_W-1:0], slot_word[place_slot], slot_len[place_slot]
      });
    end

    // Host reads by ID and the registered beat
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      id_step   = ID_SLOT_W'(id) - ar_next[ID_SLOT_W-1:0];
      next_slot = ar_next + SLOT_W'(id_step);
      host_due  = '0;
      for (int s = 0; s < FETCH_SLOTS; s++) begin
        if (s % ID_FETCH_NUM == id) begin
          host_due = host_due + SLOT_COUNT_W'(at_host[s]);
        end
      end
      fill_here = dut_fill_valid && dut_fill_id == ID_SLOT_W'(id);

      check_need[C_HOST_TAIL+id] = 1'b1;
      check_seen[C_HOST_TAIL+id] = CHECK_W'(host_tail[id]);
      check_due[C_HOST_TAIL+id] = CHECK_W'(next_slot[SLOT_W-1:ID_SLOT_W]);

      check_need[C_HOST_COUNT+id] = 1'b1;
      check_seen[C_HOST_COUNT+id] = CHECK_W'(host_count[id]);
      check_due[C_HOST_COUNT+id] = CHECK_W'(host_due);

      check_need[C_HOST_HEAD+id] = 1'b1;
      check_seen[C_HOST_HEAD+id] = CHECK_W'(host_head[id]);
      check_due[C_HOST_HEAD+id] = CHECK_W'(ROUND_W'(host_tail[id] - ROUND_W'(host_count[id])));

      check_need[C_HOST_BEAT+id] = 1'b1;
      check_seen[C_HOST_BEAT+id] = CHECK_W'((host_count[id] == '0) ? host_beat[id] == '0
          : host_beat[id] <= slot_len[{host_head[id], ID_SLOT_W'(id)}]);
      check_due[C_HOST_BEAT+id] = CHECK_W'(1);

      check_need[C_RX+id] = 1'b1;
      check_seen[C_RX+id] = CHECK_W'({host_head[id], host_beat[id]});
      if (fill_here && dut_fill_last) begin
        check_due[C_RX+id] = CHECK_W'({ROUND_W'(dut_rx_round[id] + 1'b1), HLEN_W'(0)});
      end else if (fill_here) begin
        check_due[C_RX+id] = CHECK_W'({dut_rx_round[id], HLEN_W'(dut_rx_beat[id]) + 1'b1});
      end else begin
        check_due[C_RX+id] = CHECK_W'({dut_rx_round[id], HLEN_W'(dut_rx_beat[id])});
      end
    end

    check_need[C_FILL_SLOT] = dut_fill_valid;
    check_seen[C_FILL_SLOT] = CHECK_W'(live[fill_slot] && issued[fill_slot]
        && (dut_fill_last == slot_done[fill_slot]));
    check_due[C_FILL_SLOT] = CHECK_W'(1);

    check_need[C_FILL_DATA] = dut_fill_valid;
    check_seen[C_FILL_DATA] = CHECK_W'({dut_fill_word, dut_fill_last});
    check_due[C_FILL_DATA] = CHECK_W'({
      beat_word(slot_word[fill_slot], dut_rx_beat[dut_fill_id]),
      HLEN_W'(dut_rx_beat[dut_fill_id]) == slot_len[fill_slot]
    });

    // Slot records and flags
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      check_need[C_HOST_READ+s] = at_host[s];
      check_seen[C_HOST_READ+s] = CHECK_W'({host_word[s], host_len[s]});
      check_due[C_HOST_READ+s] = CHECK_W'({slot_word[s], slot_len[s]});

      slot_round = ROUND_W'(s / ID_FETCH_NUM);
      slot_id = ID_SLOT_W'(s);
      check_need[C_HOST_WINDOW+s] = 1'b1;
      check_seen[C_HOST_WINDOW+s] = CHECK_W'(at_host[s]);
      check_due[C_HOST_WINDOW+s] = CHECK_W'(READ_COUNT_W'(ROUND_W'(host_tail[slot_id] - 1'b1
          - slot_round)) < host_count[slot_id]);

      check_need[C_META+s] = live[s];
      check_seen[C_META+s] = CHECK_W'({dut_meta_gq[s], dut_meta_count[s]});
      check_due[C_META+s] = CHECK_W'({GQ_W'(slot_word[s][GQ_LSB+:QUEUE_ID_W]), slot_count[s]});

      check_need[C_WORD+s] = live[s];
      check_seen[C_WORD+s] = CHECK_W'(slot_count[s] != '0
          && slot_count[s] <= CLAIM_W'(FETCH_MAX_ENTRIES) && slot_word[s][NUMBER_LSB-1:0] == '0
          && !slot_word[s][GQ_LSB-1]);
      check_due[C_WORD+s] = CHECK_W'(1);

      check_need[C_ARRIVED+s] = 1'b1;
      check_seen[C_ARRIVED+s] = CHECK_W'(dut_arrived[s]);
      check_due[C_ARRIVED+s] = CHECK_W'(filled[s] && !drained[s]);

      check_need[C_DRAINED+s] = drained[s];
      check_seen[C_DRAINED+s] = CHECK_W'(filled[s]);
      check_due[C_DRAINED+s] = CHECK_W'(1);

      check_need[C_DONE+s] = live[s] && !issued[s];
      check_seen[C_DONE+s] = CHECK_W'(slot_done[s]);
      check_due[C_DONE+s] = CHECK_W'(0);

      check_need[C_UNRETIRED_LIVE+s] = dut_unretired[s];
      check_seen[C_UNRETIRED_LIVE+s] = CHECK_W'(live[s]
          && !(SLOT_W'(s) == oldest && pop_entry != '0));
      check_due[C_UNRETIRED_LIVE+s] = CHECK_W'(1);
    end

    // Drain position and the entries between it and the next pop
    head_live = drained_count < live_count;
    between   = SUM_W'(dut_drain_entry) - SUM_W'(pop_entry);
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      if (drained[s]) begin
        between = between + SUM_W'(slot_count[s]);
      end
    end

    check_need[C_HEAD] = 1'b1;
    check_seen[C_HEAD] = CHECK_W'(dut_head_slot);
    check_due[C_HEAD] = CHECK_W'(SLOT_W'(oldest + SLOT_W'(drained_count)));

    check_need[C_DRAIN_POS] = 1'b1;
    check_seen[C_DRAIN_POS] = CHECK_W'(head_live ? (CLAIM_W'(dut_drain_entry) <
        slot_count[dut_head_slot] && ((dut_drain_entry == '0 && !dut_drain_half)
        || dut_arrived[dut_head_slot])) : (dut_drain_entry == '0 && !dut_drain_half));
    check_due[C_DRAIN_POS] = CHECK_W'(1);

    check_need[C_IN_FLIGHT] = 1'b1;
    check_seen[C_IN_FLIGHT] = CHECK_W'(dut_drain_in_flight);
    check_due[C_IN_FLIGHT] = CHECK_W'(dut_drain_half) + CHECK_W'(dut_stage_valid && dut_stage_half);

    check_need[C_BETWEEN] = 1'b1;
    check_seen[C_BETWEEN] = CHECK_W'(between);
    check_due[C_BETWEEN] = CHECK_W'(dut_out_count) + CHECK_W'(dut_stage_valid && dut_stage_half);

    check_need[C_OUT_RANGE] = 1'b1;
    check_seen[C_OUT_RANGE] = CHECK_W'(CHECK_W'(dut_out_count) + CHECK_W'(dut_drain_in_flight)
        <= CHECK_W'(INV_OUT_DEPTH));
    check_due[C_OUT_RANGE] = CHECK_W'(1);

    check_need[C_OUT_PTRS] = 1'b1;
    check_seen[C_OUT_PTRS] = CHECK_W'(OUT_PTR_W'(dut_out_write_ptr - dut_out_read_ptr));
    check_due[C_OUT_PTRS] = CHECK_W'(OUT_PTR_W'(dut_out_count));

    // Entries queued for the parser
    for (int j = 0; j < INV_OUT_DEPTH; j++) begin
      out_place = dut_out_read_ptr + OUT_PTR_W'(j);
      entry_low = slot_word[pos_slot[j]] + WORD_W'(pos_entry[j]) * WORD_W'(SQE_BYTES);
      check_need[C_OUT_ENTRY+j] = OUT_COUNT_W'(j) < dut_out_count;
      check_seen[C_OUT_ENTRY+j] = CHECK_W'({
        dut_out_low_word[out_place],
        dut_out_high_word[out_place],
        dut_out_gq[out_place],
        dut_out_slot[out_place],
        dut_out_first[out_place],
        dut_out_last[out_place],
        dut_out_entries[out_place]
      });
      check_due[C_OUT_ENTRY+j] = CHECK_W'({
        entry_low,
        entry_low + WORD_W'(HBEAT_BYTES),
        GQ_W'(slot_word[pos_slot[j]][GQ_LSB+:QUEUE_ID_W]),
        pos_slot[j],
        pos_entry[j] == '0,
        CLAIM_W'(pos_entry[j]) + 1'b1 == slot_count[pos_slot[j]],
        slot_count[pos_slot[j]]
      });
    end

    // Entry between its second read and the push
    stage_pos_slot = pos_slot[dut_out_count];
    stage_pos_entry = pos_entry[dut_out_count];
    entry_low = slot_word[stage_pos_slot] + WORD_W'(stage_pos_entry) * WORD_W'(SQE_BYTES);
    check_need[C_STAGE_HIGH] = dut_stage_valid && dut_stage_half;
    check_seen[C_STAGE_HIGH] = CHECK_W'({
      dut_drain_half,
      dut_stage_slot,
      dut_stage_gq,
      dut_stage_count,
      dut_stage_first,
      dut_stage_last,
      dut_stage_word,
      dut_low_word
    });
    check_due[C_STAGE_HIGH] = CHECK_W'({
      1'b0,
      stage_pos_slot,
      GQ_W'(slot_word[stage_pos_slot][GQ_LSB+:QUEUE_ID_W]),
      slot_count[stage_pos_slot],
      stage_pos_entry == '0,
      CLAIM_W'(stage_pos_entry) + 1'b1 == slot_count[stage_pos_slot],
      entry_low + WORD_W'(HBEAT_BYTES),
      entry_low
    });

    // First half of the entry at the drain position
    entry_low = slot_word[dut_head_slot] + WORD_W'(dut_drain_entry) * WORD_W'(SQE_BYTES);
    check_need[C_STAGE_LOW] = dut_stage_valid && !dut_stage_half;
    check_seen[C_STAGE_LOW] = CHECK_W'({
      dut_drain_half,
      dut_stage_slot,
      dut_stage_gq,
      dut_stage_count,
      dut_stage_first,
      dut_stage_last,
      dut_stage_word
    });
    check_due[C_STAGE_LOW] = CHECK_W'({
      1'b1,
      dut_head_slot,
      GQ_W'(slot_word[dut_head_slot][GQ_LSB+:QUEUE_ID_W]),
      slot_count[dut_head_slot],
      dut_drain_entry == '0,
      CLAIM_W'(dut_drain_entry) + 1'b1 == slot_count[dut_head_slot],
      entry_low
    });

    check_need[C_LOW_HELD] = dut_drain_half && !(dut_stage_valid && !dut_stage_half);
    check_seen[C_LOW_HELD] = CHECK_W'(dut_low_word);
    check_due[C_LOW_HELD] = CHECK_W'(entry_low);

    check_need[C_POP_ENTRY] = 1'b1;
    check_seen[C_POP_ENTRY] = CHECK_W'((live_count == '0) ? pop_entry == '0
        : CLAIM_W'(pop_entry) < slot_count[oldest]);
    check_due[C_POP_ENTRY] = CHECK_W'(1);

    // Retire queue and the retire count of the watched queue
    check_need[C_RETIRE_RANGE] = 1'b1;
    check_seen[C_RETIRE_RANGE] = CHECK_W'(dut_retire_count <= RETIRE_COUNT_W'(INV_RETIRE_DEPTH));
    check_due[C_RETIRE_RANGE] = CHECK_W'(1);

    check_need[C_RETIRE_PTRS] = 1'b1;
    check_seen[C_RETIRE_PTRS] = CHECK_W'(RETIRE_PTR_W'(dut_retire_write_ptr - dut_retire_read_ptr));
    check_due[C_RETIRE_PTRS] = CHECK_W'(RETIRE_PTR_W'(dut_retire_count));

    unretired_due = '0;
    for (int j = 0; j < INV_RETIRE_DEPTH; j++) begin
      retire_place = dut_retire_read_ptr + RETIRE_PTR_W'(j);
      check_need[C_RETIRE_ENTRY+j] = RETIRE_COUNT_W'(j) < dut_retire_count;
      check_seen[C_RETIRE_ENTRY+j] = CHECK_W'(dut_retire_entries[retire_place] != '0
          && dut_retire_entries[retire_place] <= CLAIM_W'(FETCH_MAX_ENTRIES));
      check_due[C_RETIRE_ENTRY+j] = CHECK_W'(1);
      if (RETIRE_COUNT_W'(j) < dut_retire_count
          && dut_retire_gq[retire_place] == GQ_W'(watch_gq)) begin
        unretired_due = unretired_due + NUMBER_W'(dut_retire_entries[retire_place]);
      end
    end

    popped_watched = (live_count != '0 && watched[oldest]) ? NUMBER_W'(pop_entry) : '0;
    held_due = '0;
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      if (live[s] && watched[s]) begin
        held_due = held_due + NUMBER_W'(slot_count[s]);
      end
      if (dut_unretired[s] && watched[s]) begin
        unretired_due = unretired_due + NUMBER_W'(slot_count[s]);
      end
    end

    check_need[C_UNRETIRED_SUM] = 1'b1;
    check_seen[C_UNRETIRED_SUM] = CHECK_W'(unretired);
    check_due[C_UNRETIRED_SUM] = CHECK_W'(unretired_due);

    check_need[C_HELD_SUM] = 1'b1;
    check_seen[C_HELD_SUM] = CHECK_W'(held);
    check_due[C_HELD_SUM] = CHECK_W'(NUMBER_W'(held_due - popped_watched));

    // Entry numbers of the watched queue follow the ring
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      number_due = delivered - popped_watched;
      for (int k = 0; k < FETCH_SLOTS; k++) begin
        if (live[k] && watched[k] && offset[k] < offset[s]) begin
          number_due = number_due + NUMBER_W'(slot_count[k]);
        end
      end
      check_need[C_NUMBER+s] = live[s] && watched[s];
      check_seen[C_NUMBER+s] = CHECK_W'(slot_word[s][NUMBER_LSB+:NUMBER_W]);
      check_due[C_NUMBER+s]  = CHECK_W'(number_due);
    end

    // Buffer words received so far
    for (int a = 0; a < INV_BUFFER_DEPTH; a++) begin
      beat_slot = SLOT_W'(a >> BEAT_W);
      beat_index = BEAT_W'(a);
      beat_id = beat_slot[ID_SLOT_W-1:0];
      beat_seen  = filled[beat_slot] || (issued[beat_slot] && !filled[beat_slot]
          && {dut_rx_round[beat_id], beat_id} == beat_slot && beat_index < dut_rx_beat[beat_id]);
      check_need[C_BUFFER+a] = BUFFER_SEEN && live[beat_slot]
          && (CLAIM_W + 1)'(beat_index) < {slot_count[beat_slot], 1'b0} && beat_seen;
      check_seen[C_BUFFER+a] = CHECK_W'(dut_buffer_word[a]);
      check_due[C_BUFFER+a] = CHECK_W'(beat_word(slot_word[beat_slot], beat_index));
    end
  end

  // Hold every invariant in the present state
  // The checks are left unclocked so that an induction step of one cycle assumes them on the
  // state it starts from. They are deferred so that a simulator tests only settled values.
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < CHECKS; k++) begin
        assert final (!check_need[k] || check_seen[k] == check_due[k]);
      end
    end
  end

endmodule
