// Fetcher proof harness

module mbo_sq_fetch_fv
  import mbo_pkg::*;
  import mbo_sq_fetch_fv_pkg::*;
#(
    parameter int QUEUE_ID_W = 2,
    parameter int FUNCS = MAX_FUNCS,
    parameter bit STALLS = 1'b1,
    parameter bit INVARIANTS = 1'b1,
    // Largest RAM kept in flops by the RAM model the harness is built with
    parameter int RAM_FLOP_BITS = 4096,
    localparam int NUMBER_W = $clog2(FETCH_SLOTS * FETCH_MAX_ENTRIES) + 1,
    localparam int ID_SLOT_W = $clog2(ID_FETCH_NUM)
) (
    input logic clk,
    input logic rst_n,

    // Queue under watch, taken while in reset
    input logic [QUEUE_ID_W-1:0] watch_gq_in,

    // Claim choices
    input logic                  claim_try,
    input logic [QUEUE_ID_W-1:0] claim_gq,
    input logic [      FN_W-1:0] claim_fn,
    input logic [     QID_W-1:0] claim_qid,
    input logic [    QPTR_W-1:0] claim_index,
    input logic [   CLAIM_W-1:0] claim_count,

    // Host port choices
    input logic                 ar_accept,
    input logic                 r_try,
    input logic [ID_SLOT_W-1:0] r_pick,
    input logic [          1:0] r_resp,

    // Consumer choices
    input logic                          parse_io_ready,
    input logic                          parse_admin_ready,
    input logic                          retire_ready,
    input logic                          err_ready,
    input mbo_fn_state_t [MAX_FUNCS-1:0] fn_state
);

  localparam int SLOT_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam int READS_PER_ID = INV_IO_ROUNDS;
  localparam int READ_PTR_W = (READS_PER_ID > 1) ? $clog2(READS_PER_ID) : 1;
  localparam int READ_COUNT_W = $clog2(READS_PER_ID + 1);
  localparam int ADMIN_PTR_W = (FETCH_ADMIN_SLOTS > 1) ? $clog2(FETCH_ADMIN_SLOTS) : 1;
  localparam int ADMIN_COUNT_W = $clog2(FETCH_ADMIN_SLOTS + 1);
  localparam int ORDER_PTR_W = $clog2(INV_ORDER_DEPTH);
  localparam int ORDER_COUNT_W = $clog2(INV_ORDER_DEPTH + 1);
  localparam int NUMBER_LSB = 6;
  localparam int GQ_LSB = NUMBER_LSB + NUMBER_W + 1;
  localparam int WORD_W = GQ_LSB + QUEUE_ID_W;
  localparam int BEAT_SHIFT = 5;
  localparam logic [NUMBER_W-1:0] HELD_MAX = NUMBER_W'(FETCH_SLOTS * FETCH_MAX_ENTRIES);
  // Retires of two slots can wait in the fetcher after their slots are free again
  localparam logic [NUMBER_W-1:0] UNRETIRED_MAX = NUMBER_W'((FETCH_SLOTS + 2) * FETCH_MAX_ENTRIES);
  localparam int USES_W = $clog2(3 * FETCH_SLOTS + 1);
  localparam int ADMIN_SLOTS = FETCH_ADMIN_SLOTS;
  localparam int IO_SLOTS = FETCH_IO_SLOTS;
  localparam logic [USES_W-1:0] USES_REUSED = USES_W'(3 * IO_SLOTS);

  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [HLEN_W-1:0]  len;
  } read_t;

  // Place of a fetcher queue of the shared ID, which leaves out the ID
  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [HLEN_W-1:0]  len;
    logic [FN_W-1:0]    fn;
  } shared_read_t;

  // Fetcher ports
  logic claim_valid;
  mbo_claim_t claim;
  logic [1:0] slot_free;
  logic claim_admin;
  logic retire_valid;
  mbo_retire_t retire;
  logic ar_valid;
  logic ar_ready;
  mbo_ax_t ar;
  logic r_valid;
  mbo_r_t r;
  logic sqe_valid;
  logic sqe_ready;
  logic sqe_admin;
  mbo_sqe_t sqe;
  // verilator lint_off UNUSEDSIGNAL
  // The error output is stalled but not checked.
  logic err_valid;
  mbo_err_rec_t err_record;
  // verilator lint_on UNUSEDSIGNAL

  // Host memory model
  read_t read_queue[ID_FETCH_NUM][READS_PER_ID];
  logic [ID_FETCH_NUM-1:0][READ_PTR_W-1:0] read_head;
  logic [ID_FETCH_NUM-1:0][READ_PTR_W-1:0] read_tail;
  logic [ID_FETCH_NUM-1:0][READ_COUNT_W-1:0] read_count;
  logic [ID_FETCH_NUM-1:0][HLEN_W-1:0] read_beat;
  read_t admin_queue[FETCH_ADMIN_SLOTS];
  logic [ADMIN_PTR_W-1:0] admin_head;
  logic [ADMIN_PTR_W-1:0] admin_tail;
  logic [ADMIN_COUNT_W-1:0] admin_count;
  logic [INV_ORDER_DEPTH-1:0] order;
  logic [ORDER_PTR_W-1:0] order_head;
  logic [ORDER_PTR_W-1:0] order_tail;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [ID_SLOT_W-1:0] ar_slot;
  logic ar_admin;
  logic ar_push;
  logic r_admin;
  logic r_pop;
  read_t r_read;
  logic [HADDR_W-1:0] r_addr;

  // Read port as the fetcher sees it
  logic ar_held;
  logic shared_answered;
  logic shared_room;
  logic [ADMIN_COUNT_W-1:0] admin_queued;

  // Shadow state
  logic reset_seen = 1'b0;
  logic released = 1'b0;
  logic [QUEUE_ID_W-1:0] watch_gq;
  logic [1:0][SLOT_COUNT_W-1:0] slots_used;
  logic [SLOT_COUNT_W-1:0] slots_total;
  logic [NUMBER_W-1:0] claimed;
  logic [NUMBER_W-1:0] delivered;
  logic [NUMBER_W-1:0] held;
  logic sqe_pop;
  logic watch_claim;
  logic watch_pop;
  logic [WORD_W-1:0] low_addr;
  logic [WORD_W-1:0] high_addr;
  logic [QUEUE_ID_W-1:0] sqe_data_gq;
  logic [NUMBER_W-1:0] sqe_number;
  logic retire_pop;
  logic watch_retire;
  logic [NUMBER_W-1:0] retired;
  logic [NUMBER_W-1:0] unretired;
  logic [USES_W-1:0] uses;
  logic [USES_W-1:0] admin_uses;
  logic [NUMBER_W-1:0] first_use_entries;
  logic [NUMBER_W-1:0] popped;
  mbo_fn_state_t [MAX_FUNCS-1:0] dut_fn_state;

  // Start in reset and stay out of it once released
  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
    released   <= released || rst_n;
  end

  always_ff @(posedge clk) begin
    assume (reset_seen || !rst_n);
    assume (!released || rst_n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_gq <= watch_gq_in;
    end
  end

  // Offer claims inside the slot credit
  // The address carries the queue and a running entry number, so the entry data names its own
  // place in the queue. A spare bit between the two fields takes the carry of a number that wraps
  // inside a claim.
  always_ff @(posedge clk) begin
    assume (claim_count <= CLAIM_W'(FETCH_MAX_ENTRIES));
    assume (32'(claim_fn) < FUNCS);
    // Queue 0 is the admin queue, so each queue has one class
    assume ((claim_qid == '0) == (claim_gq == '0));
  end

  // Keep the functions outside the harness ready and idle
  always_comb begin
    for (int f = 0; f < MAX_FUNCS; f++) begin
      dut_fn_state[f] = fn_state[f];
      if (f >= FUNCS) begin
        dut_fn_state[f] = '{
            resetting: 1'b0,
            ready: 1'b1,
            disabling: 1'b0,
            quiesce: 1'b0,
            epoch: '0
        };
      end
    end
  end

  // Each class has its own share of the slots, as the arbiter grants them
  assign claim_admin = claim_gq == '0;
  assign claim_valid = claim_try && (claim_admin ? slots_used[1] != SLOT_COUNT_W'(ADMIN_SLOTS)
      : slots_used[0] != SLOT_COUNT_W'(IO_SLOTS));
  assign watch_claim = claim_valid && claim_gq == watch_gq;

  always_comb begin
    claim = '0;
    claim.gq = GQ_W'(claim_gq);
    claim.fn = claim_fn;
    claim.qid = claim_qid;
    claim.index = claim_index;
    claim.count = claim_count;
    claim.addr  = (HADDR_W'(claim_gq) << GQ_LSB)
        | (HADDR_W'(watch_claim ? claimed : '0) << NUMBER_LSB);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        slots_used[c] <= slots_used[c] + SLOT_COUNT_W'(claim_valid && (claim_admin == (c == 1)))
            - SLOT_COUNT_W'(slot_free[c]);
      end
    end
  end

  assign slots_total = slots_used[0] + slots_used[1];

  // Accept reads while the queue of their class has room
  // The queue shows in the address, and admin reads share the last ID with I/O reads, so that
  // ID also keeps the class of each read in issue order.
  assign ar_slot  = ar.id[ID_SLOT_W-1:0];
  assign ar_admin = ar.addr[GQ_LSB+:QUEUE_ID_W] == '0;
  assign ar_ready = (ar_accept || !STALLS) && (ar_admin ?
      admin_count != ADMIN_COUNT_W'(FETCH_ADMIN_SLOTS) :
      read_count[ar_slot] != READ_COUNT_W'(READS_PER_ID));
  assign ar_push  = ar_valid && ar_ready;

  // Return beats of any ID, in order within the ID
  assign r_admin  = r_pick == ID_SLOT_W'(INV_ADMIN_ID) && order_count != '0 && order[order_head];
  assign r_read   = r_admin ? admin_queue[admin_head] : read_queue[r_pick][read_head[r_pick]];
  assign r_addr   = r_read.addr + (HADDR_W'(read_beat[r_pick]) << BEAT_SHIFT);
  assign r_valid  = r_try && (r_admin || read_count[r_pick] != '0);
  assign r_pop    = r_valid && r.last;

  always_comb begin
    r      = '0;
    r.id   = HID_W'(ID_FETCH_BASE) + HID_W'(r_pick);
    r.data = HDATA_W'(r_addr[WORD_W-1:0]);
    r.resp = r_resp;
    r.last = read_beat[r_pick] == r_read.len;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head  <= '0;
      read_tail  <= '0;
      read_count <= '0;
      read_beat  <= '0;
    end else begin
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        logic push;
        logic pop;
        push = ar_push && !ar_admin && ar_slot == ID_SLOT_W'(id);
        pop  = r_pop && !r_admin && r_pick == ID_SLOT_W'(id);
        if (push) begin
          read_tail[id] <= (read_tail[id] == READ_PTR_W'(READS_PER_ID - 1)) ? '0
              : read_tail[id] + 1'b1;
        end
        if (pop) begin
          read_head[id] <= (read_head[id] == READ_PTR_W'(READS_PER_ID - 1)) ? '0
              : read_head[id] + 1'b1;
        end
        if (r_pop && r_pick == ID_SLOT_W'(id)) begin
          read_beat[id] <= '0;
        end else if (r_valid && r_pick == ID_SLOT_W'(id)) begin
          read_beat[id] <= read_beat[id] + 1'b1;
        end
        read_count[id] <= read_count[id] + READ_COUNT_W'(push) - READ_COUNT_W'(pop);
      end
    end
  end

  // Admin reads and the class order of the shared ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_head  <= '0;
      admin_tail  <= '0;
      admin_count <= '0;
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (ar_push && ar_admin) begin
        admin_tail <= (admin_tail == ADMIN_PTR_W'(FETCH_ADMIN_SLOTS - 1)) ? '0 : admin_tail + 1'b1;
      end
      if (r_pop && r_admin) begin
        admin_head <= (admin_head == ADMIN_PTR_W'(FETCH_ADMIN_SLOTS - 1)) ? '0 : admin_head + 1'b1;
      end
      admin_count <= admin_count + ADMIN_COUNT_W'(ar_push && ar_admin)
          - ADMIN_COUNT_W'(r_pop && r_admin);
      if (ar_push && ar_slot == ID_SLOT_W'(INV_ADMIN_ID)) begin
        order_tail <= (order_tail == ORDER_PTR_W'(INV_ORDER_DEPTH - 1)) ? '0 : order_tail + 1'b1;
      end
      if (r_pop && r_pick == ID_SLOT_W'(INV_ADMIN_ID)) begin
        order_head <= (order_head == ORDER_PTR_W'(INV_ORDER_DEPTH - 1)) ? '0 : order_head + 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(ar_push && ar_slot == ID_SLOT_W'(INV_ADMIN_ID))
          - ORDER_COUNT_W'(r_pop && r_pick == ID_SLOT_W'(INV_ADMIN_ID));
    end
  end

  always_ff @(posedge clk) begin
    if (ar_push && ar_admin) begin
      admin_queue[admin_tail] <= '{addr: ar.addr, len: ar.len};
    end else if (ar_push) begin
      read_queue[ar_slot][read_tail[ar_slot]] <= '{addr: ar.addr, len: ar.len};
    end
    if (ar_push && ar_slot == ID_SLOT_W'(INV_ADMIN_ID)) begin
      order[order_tail] <= ar_admin;
    end
  end

  // Follow held offers, the admin reads not yet issued and the room of the shared ID
  // A read of the shared ID keeps its place in the fetcher until the cycle after its last beat,
  // when that beat is registered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held         <= 1'b0;
      shared_answered <= 1'b0;
      admin_queued    <= '0;
    end else begin
      ar_held         <= ar_valid && !ar_ready;
      shared_answered <= r_pop && r_pick == ID_SLOT_W'(INV_ADMIN_ID);
      admin_queued    <= admin_queued + ADMIN_COUNT_W'(claim_valid && claim_admin
          && claim_count != '0) - ADMIN_COUNT_W'(ar_push && ar_admin);
    end
  end

  assign shared_room = 32'(order_count) + 32'(shared_answered) < HID_READS;

  /* verilator lint_off PINCONNECTEMPTY */
  mbo_sq_fetch u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_fn_state      (dut_fn_state),
      .qctx_fetch_claim_valid (claim_valid),
      .qctx_fetch_claim       (claim),
      .fetch_arb_slot_free    (slot_free),
      .fetch_arb_admin_held   (),
      .fetch_qctx_retire_valid(retire_valid),
      .qctx_fetch_retire_ready(retire_ready || !STALLS),
      .fetch_qctx_retire      (retire),
      .fetch_hport_ar_valid   (ar_valid),
      .hport_fetch_ar_ready   (ar_ready),
      .fetch_hport_ar         (ar),
      .hport_fetch_r_valid    (r_valid),
      .hport_fetch_r          (r),
      .fetch_parse_sqe_valid  (sqe_valid),
      .parse_fetch_sqe_ready  (sqe_ready),
      .parse_fetch_io_ready   (parse_io_ready || !STALLS),
      .parse_fetch_admin_ready(parse_admin_ready || !STALLS),
      .fetch_parse_sqe        (sqe),
      .fetch_err_valid        (err_valid),
      .err_fetch_ready        (err_ready || !STALLS),
      .fetch_err_record       (err_record)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Take an entry while its class has room, as the parser does
  assign sqe_admin   = sqe.qid == '0;
  assign sqe_ready   = (sqe_admin ? parse_admin_ready : parse_io_ready) || !STALLS;

  // Decode the delivered entry
  assign sqe_pop     = sqe_valid && sqe_ready;
  assign low_addr    = sqe.sqe[WORD_W-1:0];
  assign high_addr   = sqe.sqe[HDATA_W+:WORD_W];
  assign sqe_data_gq = low_addr[GQ_LSB+:QUEUE_ID_W];
  assign sqe_number  = low_addr[NUMBER_LSB+:NUMBER_W];
  assign watch_pop   = sqe_pop && sqe.gq == GQ_W'(watch_gq);

  // Count entries of the watched queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed   <= '0;
      delivered <= '0;
    end else begin
      if (watch_claim) begin
        claimed <= claimed + NUMBER_W'(claim_count);
      end
      if (watch_pop) begin
        delivered <= delivered + 1'b1;
      end
    end
  end

  assign held = claimed - delivered;

  // Count retired entries of the watched queue and I/O slot uses
  // An I/O claim with entries takes the next I/O slot in turn, so three uses of every I/O slot
  // have been made once three times as many such claims as I/O slots have been taken.
  assign retire_pop   = retire_valid && (retire_ready || !STALLS);
  assign watch_retire = retire_pop && retire.gq == GQ_W'(watch_gq);
  assign unretired    = claimed - retired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired           <= '0;
      uses              <= '0;
      admin_uses        <= '0;
      first_use_entries <= '0;
      popped            <= '0;
    end else begin
      if (watch_retire) begin
        retired <= retired + NUMBER_W'(retire.count);
      end
      if (claim_valid && !claim_admin && claim_count != '0 && uses != USES_REUSED) begin
        uses <= uses + 1'b1;
      end
      if (claim_valid && claim_admin && claim_count != '0 && admin_uses != USES_REUSED) begin
        admin_uses <= admin_uses + 1'b1;
      end
      if (claim_valid && !claim_admin && uses < USES_W'(IO_SLOTS)) begin
        first_use_entries <= first_use_entries + NUMBER_W'(claim_count);
      end
      if (sqe_pop && !sqe_admin && popped != '1) begin
        popped <= popped + 1'b1;
      end
    end
  end

  // Observe the fetcher state for the invariants
  // The cover task leaves the invariants out, because it only needs the ring to reach reuse.
  if (INVARIANTS) begin : g_invariants
    localparam int SLOT_W = $clog2(FETCH_SLOTS);
    localparam int ENTRY_W = $clog2(FETCH_MAX_ENTRIES);
    localparam int BEAT_W = ENTRY_W + 1;
    localparam int OUT_PTR_W = $clog2(INV_OUT_DEPTH);
    localparam int BUFFER_BITS = INV_MAIN_DEPTH * HDATA_W;
    // The buffer words are read only while the buffer is kept in flops, as at the proof sizes.
    // The second RAM is never larger than the first.
    localparam bit BUFFER_SEEN = BUFFER_BITS <= RAM_FLOP_BITS;

    logic        [    ID_FETCH_NUM-1:0][   READ_PTR_W-1:0]              host_head;
    logic        [    ID_FETCH_NUM-1:0][   READ_PTR_W-1:0]              host_tail;
    logic        [     FETCH_SLOTS-1:0][       WORD_W-1:0]              host_word;
    logic        [     FETCH_SLOTS-1:0][       HLEN_W-1:0]              host_len;
    logic        [    INV_AR_DEPTH-1:0][    ID_SLOT_W-1:0]              dut_ar_id;
    logic        [    INV_AR_DEPTH-1:0][       WORD_W-1:0]              dut_ar_word;
    logic        [    INV_AR_DEPTH-1:0][       HLEN_W-1:0]              dut_ar_len;
    logic        [    ID_FETCH_NUM-1:0][   READ_PTR_W-1:0]              dut_rx_round;
    logic        [    ID_FETCH_NUM-1:0][       BEAT_W-1:0]              dut_rx_beat;
    logic        [ INV_ORDER_DEPTH-1:0]                                 host_order;
    logic        [       HID_READS-1:0]                                 dut_shared;
    logic        [     FETCH_SLOTS-1:0][         GQ_W-1:0]              dut_meta_gq;
    logic        [     FETCH_SLOTS-1:0][      CLAIM_W-1:0]              dut_meta_count;
    logic        [     FETCH_SLOTS-1:0]                                 dut_meta_admin;
    logic        [     FETCH_SLOTS-1:0]                                 dut_meta_qid_zero;
    logic        [INV_BUFFER_DEPTH-1:0][       WORD_W-1:0]              dut_buffer_word;
    logic        [     INV_CLASSES-1:0][ SLOT_COUNT_W-1:0]              dut_list_count;
    logic        [     INV_CLASSES-1:0][       SLOT_W-1:0]              dut_list_read_ptr;
    logic        [     INV_CLASSES-1:0][       SLOT_W-1:0]              dut_list_write_ptr;
    logic        [     INV_CLASSES-1:0][  FETCH_SLOTS-1:0][ SLOT_W-1:0] dut_list_slot;
    logic        [     INV_CLASSES-1:0][    OUT_PTR_W-1:0]              dut_out_read_ptr;
    logic        [     INV_CLASSES-1:0][    OUT_PTR_W-1:0]              dut_out_write_ptr;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ WORD_W-1:0] dut_out_low_word;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ WORD_W-1:0] dut_out_high_word;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][   GQ_W-1:0] dut_out_gq;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][ SLOT_W-1:0] dut_out_slot;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_first;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_qid_zero;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0]              dut_out_last;
    logic        [     INV_CLASSES-1:0][INV_OUT_DEPTH-1:0][CLAIM_W-1:0] dut_out_entries;
    logic        [INV_RETIRE_DEPTH-1:0][         GQ_W-1:0]              dut_retire_gq;
    logic        [INV_RETIRE_DEPTH-1:0][      CLAIM_W-1:0]              dut_retire_entries;
    // verilator lint_off UNUSEDSIGNAL
    // Only the queue and number bits of each word take part.
    mbo_ax_t                                                            ar_entry;
    shared_read_t                                                       shared_entry;
    mbo_retire_t                                                        retire_entry;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        host_head[id]    = read_head[id];
        host_tail[id]    = read_tail[id];
        dut_rx_round[id] = u_dut.rx_round[id];
        dut_rx_beat[id]  = u_dut.rx_beat[id];
      end
      for (int s = 0; s < FETCH_SLOTS; s++) begin
        if (s >= FETCH_IO_SLOTS) begin
          host_word[s] = admin_queue[s-FETCH_IO_SLOTS].addr[WORD_W-1:0];
          host_len[s]  = admin_queue[s-FETCH_IO_SLOTS].len;
        end else begin
          host_word[s] = read_queue[s%ID_FETCH_NUM][s/ID_FETCH_NUM].addr[WORD_W-1:0];
          host_len[s]  = read_queue[s%ID_FETCH_NUM][s/ID_FETCH_NUM].len;
        end
        dut_meta_gq[s]       = u_dut.slot_meta[s].gq;
        dut_meta_count[s]    = u_dut.slot_meta[s].count;
        dut_meta_admin[s]    = u_dut.slot_meta[s].admin;
        dut_meta_qid_zero[s] = u_dut.slot_meta[s].qid == '0;
      end
      // List the low queue, then the I/O and admin queues of the shared ID, which hold no ID
      for (int k = 0; k < INV_AR_DEPTH; k++) begin
        if (k < INV_LOW_DEPTH) begin
          ar_entry       = u_dut.u_ar_low.g_flop.memory[k];
          dut_ar_id[k]   = ar_entry.id[ID_SLOT_W-1:0];
          dut_ar_word[k] = ar_entry.addr[WORD_W-1:0];
          dut_ar_len[k]  = ar_entry.len;
        end else begin
          if (k < INV_LOW_DEPTH + INV_SHARED_IO_DEPTH) begin
            shared_entry = u_dut.u_ar_shared.g_flop.memory[k-INV_LOW_DEPTH];
          end else begin
            shared_entry = u_dut.u_ar_admin.g_flop.memory[k-INV_LOW_DEPTH-INV_SHARED_IO_DEPTH];
          end
          dut_ar_id[k]   = '0;
          dut_ar_word[k] = shared_entry.addr[WORD_W-1:0];
          dut_ar_len[k]  = shared_entry.len;
        end
      end
      for (int k = 0; k < INV_ORDER_DEPTH; k++) begin
        host_order[k] = order[(int'(order_head) + k) % INV_ORDER_DEPTH];
      end
      for (int k = 0; k < HID_READS; k++) begin
        dut_shared[k] = u_dut.u_shared.g_flop.memory[(int'(u_dut.u_shared.g_flop.read_pointer) + k)
            % HID_READS];
      end
      for (int i = 0; i < INV_RETIRE_DEPTH; i++) begin
        retire_entry          = u_dut.u_retire_fifo.g_flop.memory[i];
        dut_retire_gq[i]      = retire_entry.gq;
        dut_retire_entries[i] = retire_entry.count;
      end
    end

    // Slot lists and parser queues of each class
    for (genvar c = 0; c < INV_CLASSES; c++) begin : g_class
      always_comb begin
        dut_list_count[c]     = u_dut.class_list_count[c];
        dut_list_read_ptr[c]  = u_dut.g_class_list[c].u_list.g_flop.read_pointer;
        dut_list_write_ptr[c] = u_dut.g_class_list[c].u_list.g_flop.write_pointer;
        dut_out_read_ptr[c]   = u_dut.g_out[c].read_pointer;
        dut_out_write_ptr[c]  = u_dut.g_out[c].write_pointer;
        for (int s = 0; s < FETCH_SLOTS; s++) begin
          dut_list_slot[c][s] = u_dut.g_class_list[c].u_list.g_flop.memory[s];
        end
        for (int i = 0; i < INV_OUT_DEPTH; i++) begin
          dut_out_low_word[c][i]  = u_dut.g_out[c].memory[i].sqe.sqe[WORD_W-1:0];
          dut_out_high_word[c][i] = u_dut.g_out[c].memory[i].sqe.sqe[HDATA_W+:WORD_W];
          dut_out_gq[c][i]        = u_dut.g_out[c].memory[i].sqe.gq;
          dut_out_slot[c][i]      = u_dut.g_out[c].memory[i].slot;
          dut_out_first[c][i]     = u_dut.g_out[c].memory[i].first;
          dut_out_qid_zero[c][i]  = u_dut.g_out[c].memory[i].sqe.qid == '0;
          dut_out_last[c][i]      = u_dut.g_out[c].memory[i].last;
          dut_out_entries[c][i]   = u_dut.g_out[c].memory[i].count;
        end
      end
    end

    if (BUFFER_SEEN) begin : g_buffer_seen
      for (genvar a = 0; a < INV_BUFFER_DEPTH; a++) begin : g_word
        if (a < INV_MAIN_DEPTH) begin : g_main
          assign dut_buffer_word[a] = u_dut.u_buffer.g_flop.memory[a][WORD_W-1:0];
        end else begin : g_extra
          assign dut_buffer_word[a] = u_dut.g_extra.u_extra.g_flop.memory[a-INV_MAIN_DEPTH][WORD_W-1:0];
        end
      end
    end else begin : g_buffer_unseen
      always_comb begin
        for (int a = 0; a < INV_BUFFER_DEPTH; a++) begin
          dut_buffer_word[a] = '0;
        end
      end
    end

    mbo_sq_fetch_fv_inv #(
        .QUEUE_ID_W (QUEUE_ID_W),
        .NUMBER_W   (NUMBER_W),
        .NUMBER_LSB (NUMBER_LSB),
        .WORD_W     (WORD_W),
        .BUFFER_SEEN(BUFFER_SEEN)
    ) u_inv (
        .clk                 (clk),
        .rst_n               (rst_n),
        .claim_valid         (claim_valid),
        .claim_count         (claim_count),
        .claim_word          (claim.addr[WORD_W-1:0]),
        .ar_handshake        (ar_valid && ar_ready),
        .ar_shared           (ar_slot == ID_SLOT_W'(INV_ADMIN_ID)),
        .ar_admin            (ar_admin),
        .ar_held             (ar_held),
        .shared_answered     (shared_answered),
        .admin_queued        (admin_queued),
        .r_valid             (r_valid),
        .r_pick              (r_pick),
        .r_last              (r.last),
        .sqe_pop             (sqe_pop),
        .sqe_admin           (sqe_admin),
        .watch_gq            (watch_gq),
        .slots_used          (slots_used),
        .delivered           (delivered),
        .held                (held),
        .unretired           (unretired),
        .host_head           (host_head),
        .host_tail           (host_tail),
        .host_count          (read_count),
        .host_beat           (read_beat),
        .host_word           (host_word),
        .host_len            (host_len),
        .host_admin_head     (admin_head),
        .host_admin_tail     (admin_tail),
        .host_admin_count    (admin_count),
        .host_order_count    (order_count),
        .host_order_head     (order_head),
        .host_order_tail     (order_tail),
        .host_order          (host_order),
        .dut_io_alloc_slot   (u_dut.io_alloc_slot),
        .dut_admin_alloc_place(u_dut.admin_alloc_place),
        .dut_low_count       (u_dut.ar_low_count),
        .dut_low_read_ptr    (u_dut.u_ar_low.g_flop.read_pointer),
        .dut_low_write_ptr   (u_dut.u_ar_low.g_flop.write_pointer),
        .dut_sar_count       (u_dut.ar_shared_count),
        .dut_sar_read_ptr    (u_dut.u_ar_shared.g_flop.read_pointer),
        .dut_sar_write_ptr   (u_dut.u_ar_shared.g_flop.write_pointer),
        .dut_aar_count       (u_dut.ar_admin_count),
        .dut_aar_read_ptr    (u_dut.u_ar_admin.g_flop.read_pointer),
        .dut_aar_write_ptr   (u_dut.u_ar_admin.g_flop.write_pointer),
        .dut_ar_id           (dut_ar_id),
        .dut_ar_word         (dut_ar_word),
        .dut_ar_len          (dut_ar_len),
        .dut_ar_waiting      (u_dut.ar_waiting),
        .dut_ar_waiting_shared(u_dut.ar_waiting_shared),
        .dut_ar_waiting_admin(u_dut.ar_waiting_admin),
        .dut_fill_valid      (u_dut.r_valid_s1),
        .dut_fill_id         (u_dut.fill_id_s1),
        .dut_fill_word       (u_dut.r_s1.data[WORD_W-1:0]),
        .dut_fill_last       (u_dut.r_s1.last),
        .dut_rx_round        (dut_rx_round),
        .dut_rx_beat         (dut_rx_beat),
        .dut_rx_admin        (u_dut.rx_admin_place),
        .dut_fill_admin      (u_dut.fill_admin_s1),
        .dut_shared_count    (u_dut.shared_count),
        .dut_shared_read_ptr (u_dut.u_shared.g_flop.read_pointer),
        .dut_shared_write_ptr(u_dut.u_shared.g_flop.write_pointer),
        .dut_shared          (dut_shared),
        .dut_arrived         (u_dut.slot_arrived),
        .dut_unretired       (u_dut.slot_unretired),
        .dut_meta_gq         (dut_meta_gq),
        .dut_meta_count      (dut_meta_count),
        .dut_buffer_word     (dut_buffer_word),
        .dut_meta_admin      (dut_meta_admin),
        .dut_meta_qid_zero   (dut_meta_qid_zero),
        .dut_list_count      (dut_list_count),
        .dut_list_read_ptr   (dut_list_read_ptr),
        .dut_list_write_ptr  (dut_list_write_ptr),
        .dut_list_slot       (dut_list_slot),
        .dut_class_entry     (u_dut.class_entry),
        .dut_in_flight       (u_dut.class_in_flight),
        .dut_drain_half      (u_dut.drain_half),
        .dut_drain_class     (u_dut.drain_class),
        .dut_drain_pick      (u_dut.drain_pick),
        .dut_drain_slot_done (u_dut.drain_slot_done),
        .dut_stage_valid     (u_dut.drain_read_s1),
        .dut_stage_half      (u_dut.drain_info_s1.half),
        .dut_stage_admin     (u_dut.drain_info_s1.admin),
        .dut_stage_qid_zero  (u_dut.drain_info_s1.meta.qid == '0),
        .dut_stage_slot      (u_dut.drain_info_s1.slot),
        .dut_stage_first     (u_dut.drain_info_s1.first),
        .dut_stage_last      (u_dut.drain_info_s1.last),
        .dut_stage_gq        (u_dut.drain_info_s1.meta.gq),
        .dut_stage_count     (u_dut.drain_info_s1.meta.count),
        .dut_stage_word      (u_dut.buffer_rdata_s1[WORD_W-1:0]),
        .dut_low_word        (u_dut.drain_low_s2[WORD_W-1:0]),
        .dut_out_count       (u_dut.out_count),
        .dut_out_read_ptr    (dut_out_read_ptr),
        .dut_out_write_ptr   (dut_out_write_ptr),
        .dut_out_low_word    (dut_out_low_word),
        .dut_out_high_word   (dut_out_high_word),
        .dut_out_gq          (dut_out_gq),
        .dut_out_slot        (dut_out_slot),
        .dut_out_first       (dut_out_first),
        .dut_out_qid_zero    (dut_out_qid_zero),
        .dut_out_last        (dut_out_last),
        .dut_out_entries     (dut_out_entries),
        .dut_retire_count    (u_dut.retire_count),
        .dut_retire_read_ptr (u_dut.u_retire_fifo.g_flop.read_pointer),
        .dut_retire_write_ptr(u_dut.u_retire_fifo.g_flop.write_pointer),
        .dut_retire_gq       (dut_retire_gq),
        .dut_retire_entries  (dut_retire_entries),
        .dut_free_pending    (u_dut.free_pending)
    );
  end

  // Check delivery
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!sqe_pop || GQ_W'(sqe_data_gq) == sqe.gq);
      assert (!sqe_pop || high_addr == low_addr + WORD_W'(HBEAT_BYTES));
      assert (!watch_pop || sqe_number == delivered);
      assert (held <= HELD_MAX);
      assert (slots_total != '0 || held == '0);
      assert (!retire_pop || (retire.count != '0 && retire.count <= CLAIM_W'(FETCH_MAX_ENTRIES)));
      assert (unretired <= UNRETIRED_MAX);
      assert (slots_total != '0 || retire_valid || unretired == '0);
      assert (!ar_valid || ar_slot != ID_SLOT_W'(INV_ADMIN_ID)
          || order_count < ORDER_COUNT_W'(HID_READS));
      assert (!ar_valid || !ar_admin || ar_slot == ID_SLOT_W'(INV_ADMIN_ID));
      assert (ar_held || admin_queued == '0 || !shared_room || (ar_valid && ar_admin));
    end
  end

  // Reach a second entry of the watched queue, a full drain after its claims, the claim that
  // reuses the first I/O slot, an I/O entry at the parser once as many I/O entries have passed
  // as the first I/O claims held, and an admin claim that reuses an admin slot
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (watch_pop && delivered == NUMBER_W'(1));
      cover (slots_total == '0 && claimed != '0);
      cover (claim_valid && !claim_admin && claim_count != '0 && uses == USES_W'(IO_SLOTS));
      cover (sqe_pop && !sqe_admin && uses > USES_W'(IO_SLOTS) && popped == first_use_entries);
      cover (claim_valid && claim_admin && claim_count != '0 && admin_uses == USES_W'(ADMIN_SLOTS));
    end
  end

endmodule
