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
    localparam int ROUND_W = (INV_IO_ROUNDS > 1) ? $clog2(INV_IO_ROUNDS) : 1,
    localparam int ADMIN_W = (FETCH_ADMIN_SLOTS > 1) ? $clog2(FETCH_ADMIN_SLOTS) : 1,
    localparam int ADMIN_COUNT_W = $clog2(FETCH_ADMIN_SLOTS + 1),
    localparam int ORDER_COUNT_W = $clog2(INV_ORDER_DEPTH + 1),
    localparam int ORDER_PTR_W = $clog2(INV_ORDER_DEPTH),
    localparam int SHARED_IO_COUNT_W = $clog2(INV_SHARED_IO_DEPTH + 1),
    localparam int SHARED_IO_PTR_W = $clog2(INV_SHARED_IO_DEPTH),
    localparam int ADMIN_AR_COUNT_W = $clog2(INV_ADMIN_AR_DEPTH + 1),
    localparam int ADMIN_AR_PTR_W = $clog2(INV_ADMIN_AR_DEPTH),
    localparam int SHARED_PTR_W = $clog2(HID_READS),
    localparam int LOW_COUNT_W = $clog2(INV_LOW_DEPTH + 1),
    localparam int LOW_PTR_W = $clog2(INV_LOW_DEPTH),
    localparam int SHARED_COUNT_W = $clog2(HID_READS + 1),
    localparam int ENTRY_W = $clog2(FETCH_MAX_ENTRIES),
    localparam int BEAT_W = ENTRY_W + 1,
    localparam int SLOT_COUNT_W = $clog2(FETCH_SLOTS + 1),
    localparam int READ_COUNT_W = $clog2(INV_IO_ROUNDS + 1),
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
    input logic                    ar_shared,
    input logic                    ar_admin,
    input logic                    ar_held,
    input logic                    shared_answered,
    input logic [ADMIN_COUNT_W-1:0] admin_queued,
    input logic                    r_valid,
    input logic [   ID_SLOT_W-1:0] r_pick,
    input logic                    r_last,
    input logic                    sqe_pop,
    input logic                    sqe_admin,
    input logic [  QUEUE_ID_W-1:0] watch_gq,
    input logic [ INV_CLASSES-1:0][SLOT_COUNT_W-1:0] slots_used,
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
    input logic [     ADMIN_W-1:0]                   host_admin_head,
    input logic [     ADMIN_W-1:0]                   host_admin_tail,
    input logic [ADMIN_COUNT_W-1:0]                  host_admin_count,
    input logic [ORDER_COUNT_W-1:0]                  host_order_count,
    input logic [  ORDER_PTR_W-1:0]                  host_order_head,
    input logic [  ORDER_PTR_W-1:0]                  host_order_tail,
    input logic [INV_ORDER_DEPTH-1:0]                host_order,

    // Fetcher state
    input logic [          SLOT_W-1:0]                                 dut_io_alloc_slot,
    input logic [         ADMIN_W-1:0]                                 dut_admin_alloc_place,
    input logic [     LOW_COUNT_W-1:0]                                 dut_low_count,
    input logic [       LOW_PTR_W-1:0]                                 dut_low_read_ptr,
    input logic [       LOW_PTR_W-1:0]                                 dut_low_write_ptr,
    input logic [SHARED_IO_COUNT_W-1:0]                                dut_sar_count,
    input logic [  SHARED_IO_PTR_W-1:0]                                dut_sar_read_ptr,
    input logic [  SHARED_IO_PTR_W-1:0]                                dut_sar_write_ptr,
    input logic [ ADMIN_AR_COUNT_W-1:0]                                dut_aar_count,
    input logic [   ADMIN_AR_PTR_W-1:0]                                dut_aar_read_ptr,
    input logic [   ADMIN_AR_PTR_W-1:0]                                dut_aar_write_ptr,
    input logic [    INV_AR_DEPTH-1:0][    ID_SLOT_W-1:0]              dut_ar_id,
    input logic [    INV_AR_DEPTH-1:0][       WORD_W-1:0]              dut_ar_word,
    input logic [    INV_AR_DEPTH-1:0][       HLEN_W-1:0]              dut_ar_len,
    input logic                                                        dut_ar_waiting,
    input logic                                                        dut_ar_waiting_shared,
    input logic                                                        dut_ar_waiting_admin,
    input logic                                                        dut_fill_valid,
    input logic [       ID_SLOT_W-1:0]                                 dut_fill_id,
    input logic [          WORD_W-1:0]                                 dut_fill_word,
    input logic                                                        dut_fill_last,
    input logic [    ID_FETCH_NUM-1:0][      ROUND_W-1:0]              dut_rx_round,
    input logic [    ID_FETCH_NUM-1:0][       BEAT_W-1:0]              dut_rx_beat,
    input logic [         ADMIN_W-1:0]                                 dut_rx_admin,
    input logic                                                        dut_fill_admin,
    input logic [  SHARED_COUNT_W-1:0]                                 dut_shared_count,
    input logic [    SHARED_PTR_W-1:0]                                 dut_shared_read_ptr,
    input logic [    SHARED_PTR_W-1:0]                                 dut_shared_write_ptr,
    input logic [       HID_READS-1:0]                                 dut_shared,
    input logic [     FETCH_SLOTS-1:0]                                 dut_arrived,
    input logic [     FETCH_SLOTS-1:0]                                 dut_unretired,
    input logic [     FETCH_SLOTS-1:0][         GQ_W-1:0]              dut_meta_gq,
    input logic [     FETCH_SLOTS-1:0][      CLAIM_W-1:0]              dut_meta_count,
    input logic [INV_BUFFER_DEPTH-1:0][       WORD_W-1:0]              dut_buffer_word,
    input logic [     FETCH_SLOTS-1:0]                                 dut_meta_admin,
    input logic [     FETCH_SLOTS-1:0]                                 dut_meta_qid_zero,
    input logic [     INV_CLASSES-1:0][ SLOT_COUNT_W-1:0]              dut_list_count,
    input logic [     INV_CLASSES-1:0][       SLOT_W-1:0]              dut_list_read_ptr,
    input logic [     INV_CLASSES-1:0][       SLOT_W-1:0]              dut_list_write_ptr,
    input logic [     INV_CLASSES-1:0][  FETCH_SLOTS-1:0][ SLOT_W-1:0] dut_list_slot,
    input logic [     INV_CLASSES-1:0][      ENTRY_W-1:0]              dut_class_entry,
    input logic [     INV_CLASSES-1:0][  OUT_COUNT_W-1:0]              dut_in_flight,
    input logic                                                        dut_drain_half,
    input logic                                                        dut_drain_class,
    input logic                                                        dut_drain_pick,
    input logic                                                        dut_drain_slot_done,
    input logic                                                        dut_stage_valid,
    input logic                                                        dut_stage_half,
    input logic                                                        dut_stage_admin,
    input logic                                                        dut_stage_qid_zero,
    input logic [          SLOT_W-1:0]                                 dut_stage_slot,
    input logic                                                        dut_stage_first,
    input logic                                                        dut_stage_last,
    input logic [            GQ_W-1:0]                                 dut_stage_gq,
    input logic [         CLAIM_W-1:0]                                 dut_stage_count,
    input logic [          WORD_W-1:0]                                 dut_stage_word,
    input logic [          WORD_W-1:0]                                 dut_low_word,
    input logic [     INV_CLASSES-1:0][  OUT_COUNT_W-1:0]              dut_out_count,
    input logic [     INV_CLASSES-1:0][    OUT_PTR_W-1:0]              dut_out_read_ptr,
    input logic [     INV_CLASSES-1:0][    OUT_PTR_W-1:0]              dut_out_write_ptr,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ WORD_W-1:0] dut_out_low_word,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ WORD_W-1:0] dut_out_high_word,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][   GQ_W-1:0] dut_out_gq,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ SLOT_W-1:0] dut_out_slot,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_first,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_qid_zero,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_last,
    input logic [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][CLAIM_W-1:0] dut_out_entries,
    input logic [  RETIRE_COUNT_W-1:0]                                 dut_retire_count,
    input logic [    RETIRE_PTR_W-1:0]                                 dut_retire_read_ptr,
    input logic [    RETIRE_PTR_W-1:0]                                 dut_retire_write_ptr,
    input logic [INV_RETIRE_DEPTH-1:0][         GQ_W-1:0]              dut_retire_gq,
    input logic [INV_RETIRE_DEPTH-1:0][      CLAIM_W-1:0]              dut_retire_entries,
    input logic [     INV_CLASSES-1:0][FREE_PENDING_W-1:0]              dut_free_pending
);


  localparam int GQ_LSB = NUMBER_LSB + NUMBER_W + 1;
  localparam int SUM_W = CLAIM_W + SLOT_W + 2;
  localparam int ADMIN_ID = ID_FETCH_NUM - 1;
  localparam int ADMIN_SLOTS = FETCH_ADMIN_SLOTS;
  localparam int IO_SLOTS = FETCH_IO_SLOTS;

  // Checks, each a condition and two values that must then agree
  logic [      CHECKS-1:0]                                check_need;
  logic [      CHECKS-1:0][     CHECK_W-1:0]              check_seen;
  logic [      CHECKS-1:0][     CHECK_W-1:0]              check_due;

  // Shadow of the slot rings, one per class
  logic [ INV_CLASSES-1:0][      SLOT_W-1:0]              alloc;
  logic [ INV_CLASSES-1:0][SLOT_COUNT_W-1:0]              live_count;
  logic [ INV_CLASSES-1:0][SLOT_COUNT_W-1:0]              ar_pending;
  logic [SLOT_COUNT_W-1:0]                                low_pending;
  logic [ FETCH_SLOTS-1:0][      WORD_W-1:0]              slot_word;
  logic [ FETCH_SLOTS-1:0][     CLAIM_W-1:0]              slot_count;
  logic [ FETCH_SLOTS-1:0]                                slot_back;

  // Shadow of each class, counted in claim order among the live slots of the class
  logic [ INV_CLASSES-1:0][SLOT_COUNT_W-1:0]              drained_count;
  logic [ INV_CLASSES-1:0][     ENTRY_W-1:0]              pop_entry;

  // Ring positions
  logic                                                   claim_alloc;
  logic                                                   claim_admin;
  logic                                                   admin_ar;
  logic                                                   claim_shared;
  logic                                                   shared_ar;
  logic                                                   low_ar;
  logic                                                   host_last;
  logic [      SLOT_W-1:0]                                host_slot;
  logic [ INV_CLASSES-1:0][      SLOT_W-1:0]              oldest;
  logic [ INV_CLASSES-1:0][SLOT_COUNT_W-1:0]              issued_count;
  logic [ INV_CLASSES-1:0][      SLOT_W-1:0]              ar_next;
  logic [      SLOT_W-1:0]                                fill_slot;
  logic                                                   shared_next;
  logic                                                   fill_shared;
  logic [ FETCH_SLOTS-1:0][      SLOT_W-1:0]              offset;
  logic [ FETCH_SLOTS-1:0]                                slot_admin;
  logic [ FETCH_SLOTS-1:0]                                slot_class;
  logic [ FETCH_SLOTS-1:0]                                live;
  logic [ FETCH_SLOTS-1:0]                                issued;
  logic [ FETCH_SLOTS-1:0]                                slot_shared;
  logic [ FETCH_SLOTS-1:0][SLOT_COUNT_W-1:0]              stream_rank;
  logic [             1:0][SLOT_COUNT_W-1:0]              stream_live;
  logic [             1:0][SLOT_COUNT_W-1:0]              stream_pending;
  logic [ FETCH_SLOTS-1:0]                                watched;
  logic [ FETCH_SLOTS-1:0]                                at_host;
  logic [ FETCH_SLOTS-1:0]                                filled;
  logic [ FETCH_SLOTS-1:0][      HLEN_W-1:0]              slot_len;
  logic [ FETCH_SLOTS-1:0]                                drained;

  // Class positions
  logic [ INV_CLASSES-1:0][ FETCH_SLOTS-1:0][ SLOT_W-1:0] rank_slot;
  logic [ INV_CLASSES-1:0]                                pop_valid;
  logic [ INV_CLASSES-1:0][      SLOT_W-1:0]              pop_slot;
  logic [ INV_CLASSES-1:0]                                head_valid;
  logic [ INV_CLASSES-1:0][      SLOT_W-1:0]              head_slot;
  logic [ INV_CLASSES-1:0]                                last_pop;
  logic [ INV_CLASSES-1:0]                                class_pop;
  logic [ INV_CLASSES-1:0]                                drain_done;
  logic [ INV_CLASSES-1:0]                                class_alloc;
  logic [ INV_CLASSES-1:0]                                class_ar;
  logic [ INV_CLASSES-1:0][ INV_OUT_DEPTH:0][ SLOT_W-1:0] pos_slot;
  logic [ INV_CLASSES-1:0][ INV_OUT_DEPTH:0][ENTRY_W-1:0] pos_entry;

  // Map between ring places and slots
  // I/O claims take the low slots in ring order and admin claims the slots above them.
  function automatic int class_slots(input int c);
    return (c == 1) ? ADMIN_SLOTS : IO_SLOTS;
  endfunction

  function automatic logic [SLOT_W-1:0] ring_add(input int c, input int place, input int step);
    return SLOT_W'((place + step) % class_slots(c));
  endfunction

  function automatic logic [SLOT_W-1:0] ring_sub(input int c, input int place, input int step);
    return SLOT_W'((place + class_slots(c) - step % class_slots(c)) % class_slots(c));
  endfunction

  function automatic logic [SLOT_W-1:0] place_slot(input int c, input int place);
    return SLOT_W'((c == 1) ? IO_SLOTS + place : place);
  endfunction

  function automatic logic [ID_SLOT_W-1:0] slot_read_id(input int s);
    return ID_SLOT_W'((s >= IO_SLOTS) ? ADMIN_ID : s % ID_FETCH_NUM);
  endfunction

  // Places of a FIFO of every slot and rounds of one ID, neither a power of two in general
  // Both operands lie inside the queue, so one compare takes the place of a division.
  function automatic logic [SLOT_W-1:0] fifo_add(input logic [SLOT_W-1:0] pointer,
                                                 input logic [SLOT_W:0] step);
    logic [SLOT_W+1:0] sum;
    sum = (SLOT_W + 2)'(pointer) + (SLOT_W + 2)'(step);
    return (sum >= (SLOT_W + 2)'(FETCH_SLOTS)) ? SLOT_W'(sum - (SLOT_W + 2)'(FETCH_SLOTS))
        : SLOT_W'(sum);
  endfunction

  function automatic logic [SLOT_W-1:0] fifo_sub(input logic [SLOT_W-1:0] pointer,
                                                 input logic [SLOT_W-1:0] step);
    return (pointer >= step) ? pointer - step : SLOT_W'((SLOT_W + 1)'(pointer)
        + (SLOT_W + 1)'(FETCH_SLOTS) - (SLOT_W + 1)'(step));
  endfunction

  function automatic logic [ORDER_PTR_W-1:0] order_sub(input logic [ORDER_PTR_W-1:0] pointer,
                                                       input logic [ORDER_PTR_W-1:0] step);
    return (pointer >= step) ? pointer - step : ORDER_PTR_W'((ORDER_PTR_W + 1)'(pointer)
        + (ORDER_PTR_W + 1)'(INV_ORDER_DEPTH) - (ORDER_PTR_W + 1)'(step));
  endfunction

  // Places of the short queues of the shared ID, given their depth
  function automatic logic [7:0] queue_add(input logic [7:0] pointer, input logic [7:0] step,
                                           input logic [8:0] depth);
    logic [8:0] sum;
    sum = 9'(pointer) + 9'(step);
    return (sum >= depth) ? 8'(sum - depth) : 8'(sum);
  endfunction

  function automatic logic [7:0] queue_sub(input logic [7:0] pointer, input logic [7:0] step,
                                           input logic [8:0] depth);
    return (pointer >= step) ? pointer - step : 8'(9'(pointer) + depth - 9'(step));
  endfunction

  function automatic logic [LOW_PTR_W-1:0] low_add(input logic [LOW_PTR_W-1:0] pointer,
                                                 input logic [LOW_PTR_W:0] step);
    logic [LOW_PTR_W+1:0] sum;
    sum = (LOW_PTR_W + 2)'(pointer) + (LOW_PTR_W + 2)'(step);
    return (sum >= (LOW_PTR_W + 2)'(INV_LOW_DEPTH)) ? LOW_PTR_W'(sum - (LOW_PTR_W + 2)'(INV_LOW_DEPTH))
        : LOW_PTR_W'(sum);
  endfunction

  function automatic logic [LOW_PTR_W-1:0] low_sub(input logic [LOW_PTR_W-1:0] pointer,
                                                 input logic [LOW_PTR_W-1:0] step);
    return (pointer >= step) ? pointer - step : LOW_PTR_W'((LOW_PTR_W + 1)'(pointer)
        + (LOW_PTR_W + 1)'(INV_LOW_DEPTH) - (LOW_PTR_W + 1)'(step));
  endfunction

  function automatic logic [ROUND_W-1:0] round_add(input int round, input int step);
    return ROUND_W'((round + step) % INV_IO_ROUNDS);
  endfunction

  function automatic logic [ROUND_W-1:0] round_sub(input int round, input int step);
    return ROUND_W'((round + INV_IO_ROUNDS - step % INV_IO_ROUNDS) % INV_IO_ROUNDS);
  endfunction

  function automatic int slot_place(input int s);
    return (s >= IO_SLOTS) ? s - IO_SLOTS : s;
  endfunction

  assign claim_alloc = claim_valid && claim_count != '0;
  assign claim_admin = claim_word[GQ_LSB+:QUEUE_ID_W] == '0;
  assign claim_shared = claim_alloc && (claim_admin
      || slot_read_id(int'(place_slot(0, int'(alloc[0])))) == ID_SLOT_W'(ADMIN_ID));
  assign shared_ar   = ar_handshake && ar_shared;
  assign low_ar      = ar_handshake && !ar_shared;
  assign admin_ar    = shared_ar && ar_admin;
  assign host_last   = r_valid && r_last;
  assign shared_next = host_order_count != '0 && host_order[0];
  assign host_slot   = (r_pick == ID_SLOT_W'(ADMIN_ID) && shared_next)
      ? SLOT_W'(IO_SLOTS) + SLOT_W'(host_admin_head) : SLOT_W'({host_head[r_pick], r_pick});
  assign fill_slot   = dut_fill_admin ? SLOT_W'(IO_SLOTS) + SLOT_W'(dut_rx_admin)
      : SLOT_W'({dut_rx_round[dut_fill_id], dut_fill_id});
  assign fill_shared = dut_fill_valid && dut_fill_last && dut_fill_id == ID_SLOT_W'(ADMIN_ID);

  // Place every slot in the ring of its class
  // Live slots of a class run from its oldest one, which is freed next, up to its allocation
  // pointer. The I/O reads of the shared ID and those of the other IDs leave from queues of their
  // own, each in ring order, so the issued I/O slots of each of the two streams are its oldest
  // live ones. Admin reads leave from a third queue in ring order, so the issued admin slots are
  // the oldest live admin slots.
  always_comb begin
    for (int c = 0; c < INV_CLASSES; c++) begin
      oldest[c] = ring_sub(c, int'(alloc[c]), int'(live_count[c]));
      issued_count[c] = live_count[c] - ar_pending[c];
      ar_next[c] = ring_add(c, int'(oldest[c]), int'(issued_count[c]));
      class_alloc[c] = claim_alloc && (claim_admin == (c == 1));
      class_ar[c] = (c == 1) ? admin_ar : (low_ar || (shared_ar && !ar_admin));
      for (int r = 0; r < FETCH_SLOTS; r++) begin
        rank_slot[c][r] = place_slot(c, int'(ring_add(c, int'(oldest[c]), r)));
      end
    end
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      slot_class[s] = s >= IO_SLOTS;
      offset[s] = ring_sub(int'(slot_class[s]), slot_place(s), int'(oldest[slot_class[s]]));
      slot_admin[s] = slot_word[s][GQ_LSB+:QUEUE_ID_W] == '0;
      live[s] = SLOT_COUNT_W'(offset[s]) < live_count[slot_class[s]];
      slot_shared[s] = slot_read_id(s) == ID_SLOT_W'(ADMIN_ID);
      watched[s] = slot_word[s][GQ_LSB+:QUEUE_ID_W] == watch_gq;
      filled[s] = live[s] && slot_back[s]
          && !(dut_fill_valid && dut_fill_last && fill_slot == SLOT_W'(s));
      slot_len[s] = HLEN_W'({slot_count[s], 1'b0}) - 1'b1;
      drained[s] = live[s] && SLOT_COUNT_W'(offset[s]) < drained_count[slot_class[s]];
    end
    stream_pending[0] = low_pending;
    stream_pending[1] = ar_pending[0] - low_pending;
    stream_live = '0;
    for (int s = 0; s < IO_SLOTS; s++) begin
      stream_live[slot_shared[s]] = stream_live[slot_shared[s]] + SLOT_COUNT_W'(live[s]);
    end
    for (int s = 0; s < FETCH_SLOTS; s++) begin
      stream_rank[s] = '0;
      if (s < IO_SLOTS) begin
        for (int k = 0; k < IO_SLOTS; k++) begin
          stream_rank[s] = stream_rank[s] + SLOT_COUNT_W'(live[k]
              && slot_shared[k] == slot_shared[s] && offset[k] < offset[s]);
        end
        issued[s] = live[s] && stream_rank[s]
            < stream_live[slot_shared[s]] - stream_pending[slot_shared[s]];
      end else begin
        issued[s] = SLOT_COUNT_W'(offset[s]) < issued_count[1];
      end
      at_host[s] = live[s] && issued[s] && !slot_back[s];
    end
    for (int c = 0; c < INV_CLASSES; c++) begin
      pop_valid[c]  = live_count[c] != '0;
      pop_slot[c]   = rank_slot[c][0];
      head_valid[c] = drained_count[c] < live_count[c];
      head_slot[c]  = rank_slot[c][drained_count[c][SLOT_W-1:0]];
      class_pop[c]  = sqe_pop && (sqe_admin == (c == 1));
      last_pop[c]   = class_pop[c] && (CLAIM_W'(pop_entry[c]) + 1'b1 == slot_count[pop_slot[c]]);
      drain_done[c] = dut_drain_slot_done && (dut_drain_pick == (c == 1));
    end
  end

  // Follow claims, reads, drains and pops
  // A slot is freed with its last entry to the parser.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc         <= '0;
      live_count    <= '0;
      ar_pending    <= '0;
      low_pending   <= '0;
      drained_count <= '0;
      pop_entry     <= '0;
      slot_back     <= '0;
    end else begin
      for (int c = 0; c < INV_CLASSES; c++) begin
        if (class_alloc[c]) begin
          alloc[c] <= ring_add(c, int'(alloc[c]), 1);
        end
        live_count[c] <= live_count[c] + SLOT_COUNT_W'(class_alloc[c])
            - SLOT_COUNT_W'(last_pop[c]);
        ar_pending[c] <= ar_pending[c] + SLOT_COUNT_W'(class_alloc[c]) - SLOT_COUNT_W'(class_ar[c]);
        drained_count[c] <= drained_count[c] + SLOT_COUNT_W'(drain_done[c])
            - SLOT_COUNT_W'(last_pop[c]);
        if (last_pop[c]) begin
          pop_entry[c] <= '0;
        end else if (class_pop[c]) begin
          pop_entry[c] <= pop_entry[c] + 1'b1;
        end
      end
      low_pending <= low_pending + SLOT_COUNT_W'(claim_alloc && !claim_shared)
          - SLOT_COUNT_W'(low_ar);
      if (claim_alloc) begin
        slot_back[place_slot(int'(claim_admin), int'(alloc[claim_admin]))] <= 1'b0;
      end
      if (host_last) begin
        slot_back[host_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim_alloc) begin
      slot_word[place_slot(int'(claim_admin), int'(alloc[claim_admin]))]  <= claim_word;
      slot_count[place_slot(int'(claim_admin), int'(alloc[claim_admin]))] <= claim_count;
    end
  end

  // Walk the entries of each class from its next pop
  always_comb begin
    for (int c = 0; c < INV_CLASSES; c++) begin
      logic [SLOT_COUNT_W-1:0] walk_rank;
      logic [     ENTRY_W-1:0] walk_entry;
      walk_rank  = '0;
      walk_entry = pop_entry[c];
      for (int j = 0; j <= INV_OUT_DEPTH; j++) begin
        pos_slot[c][j]  = rank_slot[c][walk_rank[SLOT_W-1:0]];
        pos_entry[c][j] = walk_entry;
        if (CLAIM_W'(walk_entry) + 1'b1 < slot_count[pos_slot[c][j]]) begin
          walk_entry = walk_entry + 1'b1;
        end else begin
          walk_rank  = walk_rank + 1'b1;
          walk_entry = '0;
        end
      end
    end
  end

  function automatic logic [SLOT_W-1:0] host_slot_of(input logic [ID_SLOT_W-1:0] id,
                                                     input logic admin,
                                                     input logic [ROUND_W-1:0] round,
                                                     input logic [ADMIN_W-1:0] place);
    return admin ? SLOT_W'(IO_SLOTS) + SLOT_W'(place) : SLOT_W'({round, id});
  endfunction

  function automatic logic [WORD_W-1:0] beat_word(input logic [WORD_W-1:0] base,
                                                  input logic [BEAT_W-1:0] beat);
    return base + WORD_W'(beat) * WORD_W'(HBEAT_BYTES);
  endfunction

  function automatic logic [WORD_W-1:0] entry_word(input logic [WORD_W-1:0] base,
                                                   input logic [ENTRY_W-1:0] entry);
    return base + WORD_W'(entry) * WORD_W'(SQE_BYTES);
  endfunction

  // Compare the fetcher and the host model with the shadow
  always_comb begin
    logic [SLOT_COUNT_W-1:0] host_due;
    logic [   ID_SLOT_W-1:0] slot_id;
    logic [     ROUND_W-1:0] slot_round;
    logic [     ROUND_W-1:0] next_round;
    logic [      SLOT_W-1:0] due_slot;
    logic [   OUT_PTR_W-1:0] out_place;
    logic [RETIRE_PTR_W-1:0] retire_place;
    logic [$clog2(INV_AR_DEPTH)-1:0] ar_place;
    logic [      SLOT_W-1:0] list_place;
    logic [      SLOT_W-1:0] list_rank;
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
    logic                    stage_class;
    logic                    class_drain_half;
    logic                    class_stage_half;
    logic [      SLOT_W-1:0] stage_pos_slot;
    logic [     ENTRY_W-1:0] stage_pos_entry;
    logic [      WORD_W-1:0] entry_low;
    logic                    counts_ok;
    logic [   ID_SLOT_W-1:0] front_id;
    logic [      SLOT_W-1:0] front_slot;
    logic                    front_valid;
    logic [SLOT_COUNT_W-1:0] admin_due;
    logic [ORDER_COUNT_W-1:0] order_admin;
    logic [      SLOT_W-1:0] rx_slot;
    logic [ ORDER_PTR_W-1:0] shared_place;

    for (int k = 0; k < CHECKS; k++) begin
      check_need[k] = 1'b0;
      check_seen[k] = '0;
      check_due[k]  = '0;
    end

    // Slot and credit counts
    check_need[C_ALLOC] = 1'b1;
    check_seen[C_ALLOC] = CHECK_W'(dut_io_alloc_slot);
    check_due[C_ALLOC] = CHECK_W'(place_slot(0, int'(alloc[0])));

    check_need[C_ADMIN_ALLOC] = 1'b1;
    check_seen[C_ADMIN_ALLOC] = CHECK_W'(dut_admin_alloc_place);
    check_due[C_ADMIN_ALLOC] = CHECK_W'(alloc[1]);

    counts_ok = low_pending <= ar_pending[0] && stream_pending[0] <= stream_live[0]
        && stream_pending[1] <= stream_live[1]
        && 32'(stream_pending[1]) <= INV_SHARED_IO_DEPTH
        && 32'(ar_pending[1]) <= INV_ADMIN_AR_DEPTH;
    for (int c = 0; c < INV_CLASSES; c++) begin
      counts_ok = counts_ok && live_count[c] <= SLOT_COUNT_W'(class_slots(c))
          && ar_pending[c] <= live_count[c] && slots_used[c] <= SLOT_COUNT_W'(class_slots(c))
          && drained_count[c] <= live_count[c] && 32'(alloc[c]) < class_slots(c);
    end
    // Keep every pointer inside its queue, because not every depth is a power of two
    counts_ok = counts_ok && 32'(dut_low_read_ptr) < INV_LOW_DEPTH
        && 32'(dut_low_write_ptr) < INV_LOW_DEPTH
        && 32'(dut_sar_read_ptr) < INV_SHARED_IO_DEPTH
        && 32'(dut_sar_write_ptr) < INV_SHARED_IO_DEPTH
        && 32'(dut_aar_read_ptr) < INV_ADMIN_AR_DEPTH
        && 32'(dut_aar_write_ptr) < INV_ADMIN_AR_DEPTH
        && 32'(dut_shared_read_ptr) < HID_READS && 32'(dut_shared_write_ptr) < HID_READS
        && 32'(host_order_head) < INV_ORDER_DEPTH && 32'(host_order_tail) < INV_ORDER_DEPTH
        && 32'(host_admin_head) < FETCH_ADMIN_SLOTS && 32'(host_admin_tail) < FETCH_ADMIN_SLOTS
        && 32'(dut_rx_admin) < FETCH_ADMIN_SLOTS && 32'(dut_admin_alloc_place) < FETCH_ADMIN_SLOTS
        && 32'(dut_io_alloc_slot) < IO_SLOTS
        && queue_sub(8'(dut_shared_write_ptr), 8'(dut_shared_read_ptr), 9'(HID_READS))
            == queue_add('0, 8'(dut_shared_count), 9'(HID_READS))
        && order_sub(host_order_tail, host_order_head)
            == ((32'(host_order_count) == INV_ORDER_DEPTH) ? '0 : ORDER_PTR_W'(host_order_count))
        && 32'(dut_shared_count) <= HID_READS && 32'(host_order_count) <= INV_ORDER_DEPTH;
    for (int c = 0; c < INV_CLASSES; c++) begin
      counts_ok = counts_ok && 32'(dut_list_read_ptr[c]) < FETCH_SLOTS
          && 32'(dut_list_write_ptr[c]) < FETCH_SLOTS;
    end
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      counts_ok = counts_ok && 32'(dut_rx_round[id]) < INV_IO_ROUNDS
          && 32'(host_head[id]) < INV_IO_ROUNDS && 32'(host_tail[id]) < INV_IO_ROUNDS;
    end

    check_need[C_COUNTS] = 1'b1;
    check_seen[C_COUNTS] = CHECK_W'(counts_ok);
    check_due[C_COUNTS] = CHECK_W'(1);

    check_need[C_CREDIT] = 1'b1;
    check_seen[C_CREDIT] = CHECK_W'({32'(slots_used[1]), 32'(slots_used[0])});
    check_due[C_CREDIT] = CHECK_W'({
      32'(live_count[1]) + 32'(dut_free_pending[1]), 32'(live_count[0]) + 32'(dut_free_pending[0])
    });

    // Read queues, the low one and the I/O and admin ones of the shared ID
    check_need[C_AR_COUNT] = 1'b1;
    check_seen[C_AR_COUNT] = CHECK_W'({
      16'(dut_low_count), 16'(dut_sar_count), 16'(dut_aar_count)
    });
    check_due[C_AR_COUNT] = CHECK_W'({
      16'(low_pending), 16'(stream_pending[1]), 16'(ar_pending[1])
    });

    check_need[C_AR_PTRS] = 1'b1;
    check_seen[C_AR_PTRS] = CHECK_W'({
      16'(low_sub(dut_low_write_ptr, dut_low_read_ptr)),
      16'(queue_sub(8'(dut_sar_write_ptr), 8'(dut_sar_read_ptr), 9'(INV_SHARED_IO_DEPTH))),
      16'(queue_sub(8'(dut_aar_write_ptr), 8'(dut_aar_read_ptr), 9'(INV_ADMIN_AR_DEPTH)))
    });
    check_due[C_AR_PTRS] = CHECK_W'({
      16'(low_add('0, (LOW_PTR_W + 1)'(low_pending))),
      16'(queue_add('0, 8'(stream_pending[1]), 9'(INV_SHARED_IO_DEPTH))),
      16'(queue_add('0, 8'(ar_pending[1]), 9'(INV_ADMIN_AR_DEPTH)))
    });

    for (int j = 0; j < INV_LOW_DEPTH; j++) begin
      ar_place = $clog2(INV_AR_DEPTH)'(low_add(dut_low_read_ptr, (LOW_PTR_W + 1)'(j)));
      due_slot = '0;
      for (int s = 0; s < IO_SLOTS; s++) begin
        if (live[s] && !slot_shared[s]
            && stream_rank[s] == stream_live[0] - stream_pending[0] + SLOT_COUNT_W'(j)) begin
          due_slot = SLOT_W'(s);
        end
      end
      check_need[C_AR_ENTRY+j] = SLOT_COUNT_W'(j) < low_pending;
      check_seen[C_AR_ENTRY+j] = CHECK_W'({
        dut_ar_id[ar_place], dut_ar_word[ar_place], dut_ar_len[ar_place]
      });
      check_due[C_AR_ENTRY+j] = CHECK_W'({
        slot_read_id(int'(due_slot)), slot_word[due_slot], slot_len[due_slot]
      });
    end

    // Each queue of the shared ID holds the oldest unissued reads of its class in claim order
    for (int j = 0; j < INV_SHARED_IO_DEPTH; j++) begin
      ar_place = $clog2(INV_AR_DEPTH)'(INV_LOW_DEPTH) + $clog2(INV_AR_DEPTH)'(
          queue_add(8'(dut_sar_read_ptr), 8'(j), 9'(INV_SHARED_IO_DEPTH)));
      due_slot = '0;
      for (int s = 0; s < IO_SLOTS; s++) begin
        if (live[s] && slot_shared[s]
            && stream_rank[s] == stream_live[1] - stream_pending[1] + SLOT_COUNT_W'(j)) begin
          due_slot = SLOT_W'(s);
        end
      end
      check_need[C_AR_ENTRY+INV_LOW_DEPTH+j] = SLOT_COUNT_W'(j) < stream_pending[1];
      check_seen[C_AR_ENTRY+INV_LOW_DEPTH+j] = CHECK_W'({
        dut_ar_word[ar_place], dut_ar_len[ar_place]
      });
      check_due[C_AR_ENTRY+INV_LOW_DEPTH+j] = CHECK_W'({slot_word[due_slot], slot_len[due_slot]});
    end

    for (int j = 0; j < INV_ADMIN_AR_DEPTH; j++) begin
      ar_place = $clog2(INV_AR_DEPTH)'(INV_LOW_DEPTH + INV_SHARED_IO_DEPTH)
          + $clog2(INV_AR_DEPTH)'(queue_add(8'(dut_aar_read_ptr), 8'(j), 9'(INV_ADMIN_AR_DEPTH)));
      due_slot = rank_slot[1][issued_count[1]+SLOT_COUNT_W'(j)];
      check_need[C_AR_ENTRY+INV_LOW_DEPTH+INV_SHARED_IO_DEPTH+j] = SLOT_COUNT_W'(j) < ar_pending[1];
      check_seen[C_AR_ENTRY+INV_LOW_DEPTH+INV_SHARED_IO_DEPTH+j] = CHECK_W'({
        dut_ar_word[ar_place], dut_ar_len[ar_place]
      });
      check_due[C_AR_ENTRY+INV_LOW_DEPTH+INV_SHARED_IO_DEPTH+j] = CHECK_W'({
        slot_word[due_slot], slot_len[due_slot]
      });
    end

    // Held offer and the harness view of the read port
    // An offer that waits stays with the queue it came from, and one of the shared ID waits only
    // while the ID has room. The harness follows the held offer, the admin reads not yet issued
    // and the answer that frees a place on the shared ID from the ports alone.
    check_need[C_AR_WAIT] = dut_ar_waiting;
    check_seen[C_AR_WAIT] = CHECK_W'(dut_ar_waiting_shared ? ((dut_ar_waiting_admin
        ? ar_pending[1] != '0 : stream_pending[1] != '0)
        && dut_shared_count < SHARED_COUNT_W'(HID_READS)) : (!dut_ar_waiting_admin
        && low_pending != '0));
    check_due[C_AR_WAIT] = CHECK_W'(1);

    check_need[C_PORT_VIEW] = 1'b1;
    check_seen[C_PORT_VIEW] = CHECK_W'({ar_held, shared_answered, 16'(admin_queued)});
    check_due[C_PORT_VIEW] = CHECK_W'({dut_ar_waiting, fill_shared, 16'(ar_pending[1])});

    // Host reads by ID and the registered beat
    // The next I/O read of an ID is the oldest I/O slot of that ID not yet issued, or its oldest
    // slot when all of them are out.
    // The last ID also carries the admin reads, and its class order decides which read is
    // answered next.
    for (int id = 0; id < ID_FETCH_NUM; id++) begin
      next_round = '0;
      for (int o = IO_SLOTS - 1; o >= 0; o--) begin
        logic [SLOT_W-1:0] ring_slot;
        ring_slot = place_slot(0, int'(ring_add(0, int'(oldest[0]), o)));
        if (32'(ring_slot) % ID_FETCH_NUM == id) begin
          next_round = ROUND_W'(32'(ring_slot) / ID_FETCH_NUM);
        end
      end
      for (int o = IO_SLOTS - 1; o >= 0; o--) begin
        logic [SLOT_W-1:0] ring_slot;
        ring_slot = place_slot(0, int'(ring_add(0, int'(oldest[0]), o)));
        if (32'(ring_slot) % ID_FETCH_NUM == id && !issued[ring_slot]) begin
          next_round = ROUND_W'(32'(ring_slot) / ID_FETCH_NUM);
        end
      end
      host_due = '0;
      for (int s = 0; s < IO_SLOTS; s++) begin
        if (s % ID_FETCH_NUM == id) begin
          host_due = host_due + SLOT_COUNT_W'(at_host[s]);
        end
      end
      fill_here = dut_fill_valid && dut_fill_id == ID_SLOT_W'(id);
      front_id = ID_SLOT_W'(id);
      if (id == ADMIN_ID) begin
        front_valid = host_order_count != '0;
        front_slot  = host_slot_of(front_id, shared_next, host_head[id], host_admin_head);
      end else begin
        front_valid = host_count[id] != '0;
        front_slot  = host_slot_of(front_id, 1'b0, host_head[id], host_admin_head);
      end

      check_need[C_HOST_TAIL+id] = 1'b1;
      check_seen[C_HOST_TAIL+id] = CHECK_W'(host_tail[id]);
      check_due[C_HOST_TAIL+id] = CHECK_W'(next_round);

      check_need[C_HOST_COUNT+id] = 1'b1;
      check_seen[C_HOST_COUNT+id] = CHECK_W'(host_count[id]);
      check_due[C_HOST_COUNT+id] = CHECK_W'(host_due);

      check_need[C_HOST_HEAD+id] = 1'b1;
      check_seen[C_HOST_HEAD+id] = CHECK_W'(host_head[id]);
      check_due[C_HOST_HEAD+id] = CHECK_W'(round_sub(int'(host_tail[id]), int'(host_count[id])));

      check_need[C_HOST_BEAT+id] = 1'b1;
      check_seen[C_HOST_BEAT+id] = CHECK_W'(!front_valid ? host_beat[id] == '0
          : host_beat[id] <= slot_len[front_slot]);
      check_due[C_HOST_BEAT+id] = CHECK_W'(1);

      check_need[C_RX+id] = 1'b1;
      check_seen[C_RX+id] = CHECK_W'({host_head[id], host_beat[id]});
      if (fill_here && dut_fill_last && !dut_fill_admin) begin
        check_due[C_RX+id] = CHECK_W'({round_add(int'(dut_rx_round[id]), 1), HLEN_W'(0)});
      end else if (fill_here && dut_fill_last) begin
        check_due[C_RX+id] = CHECK_W'({dut_rx_round[id], HLEN_W'(0)});
      end else if (fill_here) begin
        check_due[C_RX+id] = CHECK_W'({dut_rx_round[id], HLEN_W'(dut_rx_beat[id]) + 1'b1});
      end else begin
        check_due[C_RX+id] = CHECK_W'({dut_rx_round[id], HLEN_W'(dut_rx_beat[id])});
      end
    end

    // Admin reads at the host and the class order of the shared ID
    admin_due = '0;
    for (int s = IO_SLOTS; s < FETCH_SLOTS; s++) begin
      admin_due = admin_due + SLOT_COUNT_W'(at_host[s]);
    end
    order_admin = '0;
    for (int k = 0; k < INV_ORDER_DEPTH; k++) begin
      order_admin = order_admin + ORDER_COUNT_W'(ORDER_COUNT_W'(k) < host_order_count
          && host_order[k]);
    end

    check_need[C_ADMIN_TAIL] = 1'b1;
    check_seen[C_ADMIN_TAIL] = CHECK_W'(host_admin_tail);
    check_due[C_ADMIN_TAIL] = CHECK_W'(ADMIN_W'(ar_next[1]));

    check_need[C_ADMIN_COUNT] = 1'b1;
    check_seen[C_ADMIN_COUNT] = CHECK_W'({32'(host_admin_count), 32'(order_admin)});
    check_due[C_ADMIN_COUNT] = CHECK_W'({32'(admin_due), 32'(admin_due)});

    check_need[C_ADMIN_HEAD] = 1'b1;
    check_seen[C_ADMIN_HEAD] = CHECK_W'(host_admin_head);
    check_due[C_ADMIN_HEAD] = CHECK_W'(ADMIN_W'(ring_sub(1, int'(host_admin_tail),
                                                          int'(host_admin_count))));

    check_need[C_ADMIN_RX] = 1'b1;
    check_seen[C_ADMIN_RX] = CHECK_W'(host_admin_head);
    check_due[C_ADMIN_RX] = CHECK_W'((fill_shared && dut_fill_admin)
        ? ADMIN_W'(ring_add(1, int'(dut_rx_admin), 1)) : dut_rx_admin);

    check_need[C_ORDER_COUNT] = 1'b1;
    check_seen[C_ORDER_COUNT] = CHECK_W'(host_order_count);
    check_due[C_ORDER_COUNT] = CHECK_W'(32'(host_count[ADMIN_ID]) + 32'(host_admin_count));

    // The class queue of the shared ID holds the read whose last beat is registered, then the
    // class order that the host keeps for that ID
    check_need[C_SHARED_COUNT] = 1'b1;
    check_seen[C_SHARED_COUNT] = CHECK_W'(dut_shared_count);
    check_due[C_SHARED_COUNT] = CHECK_W'(32'(fill_shared) + 32'(host_order_count));

    for (int k = 0; k < HID_READS; k++) begin
      shared_place = ORDER_PTR_W'((fill_shared && k > 0) ? k - 1 : k);
      check_need[C_SHARED_ENTRY+k] = SHARED_COUNT_W'(k) < dut_shared_count
          && !(fill_shared && k == 0);
      check_seen[C_SHARED_ENTRY+k] = CHECK_W'(dut_shared[k]);
      check_due[C_SHARED_ENTRY+k] = CHECK_W'(host_order[shared_place]);
    end

    check_need[C_FILL_SLOT] = dut_fill_valid;
    check_seen[C_FILL_SLOT] = CHECK_W'(live[fill_slot] && issued[fill_slot]
        && (dut_fill_last == slot_back[fill_slot]));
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
      if (s >= IO_SLOTS) begin
        check_due[C_HOST_WINDOW+s] = CHECK_W'(ADMIN_COUNT_W'(ring_sub(1, int'(host_admin_tail),
            slot_place(s) + 1)) < host_admin_count);
      end else begin
        check_due[C_HOST_WINDOW+s] = CHECK_W'(READ_COUNT_W'(round_sub(int'(host_tail[slot_id]),
            int'(slot_round) + 1)) < host_count[slot_id]);
      end

      check_need[C_META+s] = live[s];
      check_seen[C_META+s] = CHECK_W'({
        dut_meta_gq[s], dut_meta_count[s], dut_meta_admin[s], dut_meta_qid_zero[s]
      });
      check_due[C_META+s] = CHECK_W'({
        GQ_W'(slot_word[s][GQ_LSB+:QUEUE_ID_W]), slot_count[s], slot_admin[s], slot_admin[s]
      });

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
      check_seen[C_DONE+s] = CHECK_W'(slot_back[s]);
      check_due[C_DONE+s] = CHECK_W'(0);

      check_need[C_CLASS+s] = live[s];
      check_seen[C_CLASS+s] = CHECK_W'(slot_admin[s]);
      check_due[C_CLASS+s] = CHECK_W'(slot_class[s]);

      check_need[C_UNRETIRED_LIVE+s] = dut_unretired[s];
      check_seen[C_UNRETIRED_LIVE+s] = CHECK_W'(live[s]
          && !(pop_slot[slot_admin[s]] == SLOT_W'(s) && pop_entry[slot_admin[s]] != '0));
      check_due[C_UNRETIRED_LIVE+s] = CHECK_W'(1);
    end

    // Slot lists, drain positions and the entries between them and the next pops
    for (int c = 0; c < INV_CLASSES; c++) begin
      class_drain_half = dut_drain_half && (dut_drain_class == (c == 1));
      class_stage_half = dut_stage_valid && dut_stage_half && (dut_stage_admin == (c == 1));

      check_need[C_LIST_COUNT+c] = 1'b1;
      check_seen[C_LIST_COUNT+c] = CHECK_W'(dut_list_count[c]);
      check_due[C_LIST_COUNT+c] = CHECK_W'(live_count[c] - drained_count[c]);

      check_need[C_LIST_PTRS+c] = 1'b1;
      check_seen[C_LIST_PTRS+c] = CHECK_W'(fifo_sub(dut_list_write_ptr[c], dut_list_read_ptr[c]));
      check_due[C_LIST_PTRS+c] = CHECK_W'(fifo_add('0, (SLOT_W + 1)'(dut_list_count[c])));

      for (int j = 0; j < FETCH_SLOTS; j++) begin
        list_place = fifo_add(dut_list_read_ptr[c], (SLOT_W + 1)'(j));
        list_rank = SLOT_W'(drained_count[c]) + SLOT_W'(j);
        check_need[C_LIST_ENTRY+c*FETCH_SLOTS+j] = SLOT_COUNT_W'(j) < dut_list_count[c];
        check_seen[C_LIST_ENTRY+c*FETCH_SLOTS+j] = CHECK_W'(dut_list_slot[c][list_place]);
        check_due[C_LIST_ENTRY+c*FETCH_SLOTS+j] = CHECK_W'(rank_slot[c][list_rank]);
      end

      check_need[C_DRAIN_POS+c] = 1'b1;
      check_seen[C_DRAIN_POS+c] = CHECK_W'(head_valid[c] ? (CLAIM_W'(dut_class_entry[c]) <
          slot_count[head_slot[c]] && ((dut_class_entry[c] == '0 && !class_drain_half)
          || dut_arrived[head_slot[c]])) : (dut_class_entry[c] == '0 && !class_drain_half));
      check_due[C_DRAIN_POS+c] = CHECK_W'(1);

      check_need[C_IN_FLIGHT+c] = 1'b1;
      check_seen[C_IN_FLIGHT+c] = CHECK_W'(dut_in_flight[c]);
      check_due[C_IN_FLIGHT+c] = CHECK_W'(class_drain_half) + CHECK_W'(class_stage_half);

      between = SUM_W'(dut_class_entry[c]) - SUM_W'(pop_entry[c]);
      for (int s = 0; s < FETCH_SLOTS; s++) begin
        if (drained[s] && slot_class[s] == (c == 1)) begin
          between = between + SUM_W'(slot_count[s]);
        end
      end
      check_need[C_BETWEEN+c] = 1'b1;
      check_seen[C_BETWEEN+c] = CHECK_W'(between);
      check_due[C_BETWEEN+c] = CHECK_W'(dut_out_count[c]) + CHECK_W'(class_stage_half);

      check_need[C_OUT_RANGE+c] = 1'b1;
      check_seen[C_OUT_RANGE+c] = CHECK_W'(CHECK_W'(dut_out_count[c])
          + CHECK_W'(dut_in_flight[c]) <= CHECK_W'(INV_OUT_DEPTH));
      check_due[C_OUT_RANGE+c] = CHECK_W'(1);

      check_need[C_OUT_PTRS+c] = 1'b1;
      check_seen[C_OUT_PTRS+c] = CHECK_W'(OUT_PTR_W'(dut_out_write_ptr[c] - dut_out_read_ptr[c]));
      check_due[C_OUT_PTRS+c] = CHECK_W'(OUT_PTR_W'(dut_out_count[c]));

      check_need[C_POP_ENTRY+c] = 1'b1;
      check_seen[C_POP_ENTRY+c] = CHECK_W'(pop_valid[c] ?
          CLAIM_W'(pop_entry[c]) < slot_count[pop_slot[c]] : pop_entry[c] == '0);
      check_due[C_POP_ENTRY+c] = CHECK_W'(1);

      // Entries queued for the parser
      for (int j = 0; j < INV_OUT_DEPTH; j++) begin
        out_place = dut_out_read_ptr[c] + OUT_PTR_W'(j);
        entry_low = entry_word(slot_word[pos_slot[c][j]], pos_entry[c][j]);
        check_need[C_OUT_ENTRY+c*INV_OUT_DEPTH+j] = OUT_COUNT_W'(j) < dut_out_count[c];
        check_seen[C_OUT_ENTRY+c*INV_OUT_DEPTH+j] = CHECK_W'({
          dut_out_low_word[c][out_place],
          dut_out_high_word[c][out_place],
          dut_out_gq[c][out_place],
          dut_out_slot[c][out_place],
          dut_out_first[c][out_place],
          dut_out_qid_zero[c][out_place],
          dut_out_last[c][out_place],
          dut_out_entries[c][out_place]
        });
        check_due[C_OUT_ENTRY+c*INV_OUT_DEPTH+j] = CHECK_W'({
          entry_low,
          entry_low + WORD_W'(HBEAT_BYTES),
          GQ_W'(slot_word[pos_slot[c][j]][GQ_LSB+:QUEUE_ID_W]),
          pos_slot[c][j],
          pos_entry[c][j] == '0,
          c == 1,
          CLAIM_W'(pos_entry[c][j]) + 1'b1 == slot_count[pos_slot[c][j]],
          slot_count[pos_slot[c][j]]
        });
      end
    end

    // Entry between its second read and the push
    stage_class = dut_stage_admin;
    stage_pos_slot = pos_slot[stage_class][dut_out_count[stage_class]];
    stage_pos_entry = pos_entry[stage_class][dut_out_count[stage_class]];
    entry_low = entry_word(slot_word[stage_pos_slot], stage_pos_entry);
    check_need[C_STAGE_HIGH] = dut_stage_valid && dut_stage_half;
    check_seen[C_STAGE_HIGH] = CHECK_W'({
      dut_stage_qid_zero,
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
      stage_class,
      1'b0,
      stage_pos_slot,
      GQ_W'(slot_word[stage_pos_slot][GQ_LSB+:QUEUE_ID_W]),
      slot_count[stage_pos_slot],
      stage_pos_entry == '0,
      CLAIM_W'(stage_pos_entry) + 1'b1 == slot_count[stage_pos_slot],
      entry_low + WORD_W'(HBEAT_BYTES),
      entry_low
    });

    // First half of the entry at the drain position of its class
    entry_low = entry_word(slot_word[head_slot[stage_class]], dut_class_entry[stage_class]);
    check_need[C_STAGE_LOW] = dut_stage_valid && !dut_stage_half;
    check_seen[C_STAGE_LOW] = CHECK_W'({
      dut_stage_qid_zero,
      dut_drain_half,
      dut_drain_class,
      head_valid[stage_class],
      dut_stage_slot,
      dut_stage_gq,
      dut_stage_count,
      dut_stage_first,
      dut_stage_last,
      dut_stage_word
    });
    check_due[C_STAGE_LOW] = CHECK_W'({
      stage_class,
      1'b1,
      stage_class,
      1'b1,
      head_slot[stage_class],
      GQ_W'(slot_word[head_slot[stage_class]][GQ_LSB+:QUEUE_ID_W]),
      slot_count[head_slot[stage_class]],
      dut_class_entry[stage_class] == '0,
      CLAIM_W'(dut_class_entry[stage_class]) + 1'b1 == slot_count[head_slot[stage_class]],
      entry_low
    });

    entry_low = entry_word(slot_word[head_slot[dut_drain_class]], dut_class_entry[dut_drain_class]);
    check_need[C_LOW_HELD] = dut_drain_half && !(dut_stage_valid && !dut_stage_half);
    check_seen[C_LOW_HELD] = CHECK_W'(dut_low_word);
    check_due[C_LOW_HELD] = CHECK_W'(entry_low);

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

    popped_watched = '0;
    for (int c = 0; c < INV_CLASSES; c++) begin
      if (pop_valid[c] && watched[pop_slot[c]]) begin
        popped_watched = popped_watched + NUMBER_W'(pop_entry[c]);
      end
    end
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
        if (live[k] && watched[k] && slot_class[k] == slot_class[s] && offset[k] < offset[s]) begin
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
      beat_id = slot_read_id(int'(beat_slot));
      rx_slot = host_slot_of(beat_id, beat_id == ID_SLOT_W'(ADMIN_ID) && dut_shared_count != '0
          && dut_shared[0], dut_rx_round[beat_id], dut_rx_admin);
      beat_seen  = filled[beat_slot] || (issued[beat_slot] && !filled[beat_slot]
          && rx_slot == beat_slot && beat_index < dut_rx_beat[beat_id]);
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
