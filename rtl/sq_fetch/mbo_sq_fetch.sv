// Submission fetcher

module mbo_sq_fetch
  import mbo_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Kept for a uniform instance in the top, the fetcher does not depend on the build.
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    /* verilator lint_on UNUSEDPARAM */
    // Fetch slots of each class, reduced only for layout
    parameter int IO_SLOTS = FETCH_IO_SLOTS,
    parameter int ADMIN_SLOTS = FETCH_ADMIN_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // Claims from the queue context store
    input  logic        qctx_fetch_claim_valid,
    input  mbo_claim_t  qctx_fetch_claim,
    output logic [1:0]  fetch_arb_slot_free,
    output logic        fetch_arb_admin_held,
    output logic        fetch_qctx_retire_valid,
    input  logic        qctx_fetch_retire_ready,
    output mbo_retire_t fetch_qctx_retire,

    // Host port reads
    output logic    fetch_hport_ar_valid,
    input  logic    hport_fetch_ar_ready,
    output mbo_ax_t fetch_hport_ar,
    input  logic    hport_fetch_r_valid,
    input  mbo_r_t  hport_fetch_r,

    // Entries to the parser
    output logic     fetch_parse_sqe_valid,
    input  logic     parse_fetch_sqe_ready,
    input  logic     parse_fetch_io_ready,
    input  logic     parse_fetch_admin_ready,
    output mbo_sqe_t fetch_parse_sqe,

    // Error records
    output logic         fetch_err_valid,
    input  logic         err_fetch_ready,
    output mbo_err_rec_t fetch_err_record
);

  localparam int SLOTS = IO_SLOTS + ADMIN_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ID_SLOT_W = $clog2(ID_FETCH_NUM);
  localparam int IO_ROUNDS = IO_SLOTS / ID_FETCH_NUM;
  localparam int ROUND_W = (IO_ROUNDS > 1) ? $clog2(IO_ROUNDS) : 1;
  localparam int ADMIN_W = (ADMIN_SLOTS > 1) ? $clog2(ADMIN_SLOTS) : 1;
  // Keep two places at the smallest proof size, where one would leave a FIFO no pointer bit
  localparam int LOW_DEPTH = (IO_SLOTS - IO_ROUNDS > 1) ? IO_SLOTS - IO_ROUNDS : 2;
  localparam int SHARED_IO_DEPTH = (IO_ROUNDS > 1) ? IO_ROUNDS : 2;
  localparam int ADMIN_QUEUE_DEPTH = (ADMIN_SLOTS > 1) ? ADMIN_SLOTS : 2;
  localparam int SHARED_OUT_W = $clog2(HID_READS + 1);
  localparam int ENTRY_W = $clog2(FETCH_MAX_ENTRIES);
  localparam int BEATS_PER_ENTRY = SQE_BYTES / HBEAT_BYTES;
  localparam int HALF_W = $clog2(BEATS_PER_ENTRY);
  localparam int BEAT_W = ENTRY_W + HALF_W;
  localparam int BUFFER_DEPTH = SLOTS * FETCH_MAX_ENTRIES * BEATS_PER_ENTRY;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int SLOT_DEPTH = FETCH_MAX_ENTRIES * BEATS_PER_ENTRY;
  localparam int MAIN_SLOTS = (SLOTS == 2 ** SLOT_W) ? SLOTS : 2 ** (SLOT_W - 1);
  localparam int MAIN_DEPTH = MAIN_SLOTS * SLOT_DEPTH;
  localparam int EXTRA_DEPTH = (SLOTS - MAIN_SLOTS) * SLOT_DEPTH;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int RETIRE_DEPTH = 2;
  localparam int ERR_DEPTH = 2;
  localparam int FREE_PENDING_W = $clog2(SLOTS + 1) + 1;
  localparam int LIST_COUNT_W = $clog2(SLOTS + 1);
  localparam int CLASS_IO = 0;
  localparam int CLASS_ADMIN = 1;
  localparam int CLASSES = 2;
  localparam int ADMIN_ID = ID_FETCH_NUM - 1;

  typedef struct packed {
    logic [GQ_W-1:0]    gq;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [QPTR_W-1:0]  index;
    logic [CLAIM_W-1:0] count;
    logic [EPOCH_W-1:0] epoch;
    logic               admin;
  } slot_meta_t;

  typedef struct packed {
    logic [HADDR_W-1:0] addr;
    logic [HLEN_W-1:0]  len;
    logic [FN_W-1:0]    fn;
  } shared_read_t;

  typedef struct packed {
    mbo_sqe_t           sqe;
    logic [SLOT_W-1:0]  slot;
    logic               first;
    logic               last;
    logic [CLAIM_W-1:0] count;
    logic [QPTR_W-1:0]  index;
  } out_entry_t;

  typedef struct packed {
    slot_meta_t        meta;
    logic [SLOT_W-1:0] slot;
    logic              half;
    logic              first;
    logic              last;
    logic              drop;
    logic              failed;
    logic              admin;
  } drain_read_t;

  // Slot bookkeeping
  slot_meta_t                                                  slot_meta           [       SLOTS];
  logic         [                 SLOTS-1:0]                   slot_failed;
  logic         [                 SLOTS-1:0]                   slot_dropped;
  logic         [                 SLOTS-1:0]                   slot_arrived;
  logic         [                 SLOTS-1:0]                   slot_returned;
  logic         [                 SLOTS-1:0]                   slot_unretired;
  logic         [                SLOT_W-1:0]                   alloc_slot;
  logic         [             ID_SLOT_W-1:0]                   alloc_id;
  logic         [                SLOT_W-1:0]                   io_alloc_slot;
  logic         [               ADMIN_W-1:0]                   admin_alloc_place;

  // Claim intake
  logic                                                        claim_alloc;
  logic                                                        claim_zero;
  mbo_ax_t                                                     claim_ar;
  shared_read_t                                                claim_shared_read;
  logic                                                        claim_fn_live;
  logic         [               EPOCH_W-1:0]                   claim_epoch;
  logic                                                        claim_admin;

  // Read queues
  logic                                                        ar_low_valid;
  logic                                                        ar_low_pop;
  mbo_ax_t                                                     ar_low_head;
  logic                                                        ar_shared_push;
  logic                                                        ar_shared_valid;
  logic                                                        ar_shared_pop;
  shared_read_t                                                ar_shared_head;
  logic                                                        ar_admin_push;
  logic                                                        ar_admin_valid;
  logic                                                        ar_admin_pop;
  shared_read_t                                                ar_admin_head;
  shared_read_t                                                ar_shared_pick;
  logic                                                        ar_shared_room;
  logic                                                        ar_shared_open;
  logic                                                        ar_admin_open;
  logic                                                        ar_pick_shared;
  logic                                                        ar_pick_admin;
  logic                                                        ar_waiting;
  logic                                                        ar_waiting_shared;
  logic                                                        ar_waiting_admin;

  // Disable starts
  logic         [             MAX_FUNCS-1:0]                   disabling_prev;
  logic         [             MAX_FUNCS-1:0]                   disable_start;

  // Fill path
  logic                                                        r_valid_s1;
  mbo_r_t                                                      r_s1;
  logic         [             ID_SLOT_W-1:0]                   fill_id_s1;
  logic         [                SLOT_W-1:0]                   fill_slot_s1;
  logic         [                BEAT_W-1:0]                   fill_beat_s1;
  logic         [               ROUND_W-1:0]                   rx_round            [ID_FETCH_NUM];
  logic         [                BEAT_W-1:0]                   rx_beat             [ID_FETCH_NUM];
  logic         [               ADMIN_W-1:0]                   rx_admin_place;
  logic                                                        fill_admin_s1;
  logic                                                        shared_push;
  logic                                                        shared_pop;
  logic                                                        shared_head_admin;

  // Drain path
  logic         [               CLASSES-1:0][      SLOT_W-1:0] class_head_slot;
  logic         [               CLASSES-1:0]                   class_pending;
  logic         [               CLASSES-1:0][     ENTRY_W-1:0] class_entry;
  logic         [               CLASSES-1:0]                   class_credit;
  logic         [               CLASSES-1:0]                   class_drain_ready;
  logic         [               CLASSES-1:0][ OUT_COUNT_W-1:0] class_in_flight;
  logic                                                        drain_class;
  logic                                                        drain_turn;
  logic                                                        drain_pick;
  logic         [                SLOT_W-1:0]                   head_slot;
  logic         [               ENTRY_W-1:0]                   drain_entry;
  logic                                                        drain_half;
  logic                                                        drain_read;
  logic                                                        drain_last_entry;
  logic                                                        drain_slot_done;
  logic                                                        drain_read_s1;
  drain_read_t                                                 drain_info_s1;
  logic         [               HDATA_W-1:0]                   drain_low_s2;
  slot_meta_t                                                  head_meta;

  // Buffer port
  logic                                                        buffer_en;
  logic                                                        buffer_we;
  logic         [         BUFFER_ADDR_W-1:0]                   buffer_addr;
  logic         [               HDATA_W-1:0]                   buffer_rdata_s1;
  logic                                                        buffer_extra;
  logic                                                        buffer_extra_s1;
  logic         [               HDATA_W-1:0]                   main_rdata_s1;
  logic         [               HDATA_W-1:0]                   extra_rdata_s1;

  // Output queues
  logic         [               CLASSES-1:0]                   out_push;
  out_entry_t                                                  out_in;
  logic         [               CLASSES-1:0]                   out_valid;
  logic         [               CLASSES-1:0]                   out_pop_class;
  out_entry_t   [               CLASSES-1:0]                   out_head;
  logic         [               CLASSES-1:0][ OUT_COUNT_W-1:0] out_count;
  logic         [               CLASSES-1:0]                   class_ready;
  logic         [               CLASSES-1:0]                   class_side_room;
  logic         [               CLASSES-1:0]                   class_offer;
  logic                                                        offer_turn;
  logic                                                        offer_pick;
  out_entry_t                                                  offer_head;
  logic                                                        out_pop;
  logic                                                        out_first_pop;
  logic                                                        out_last_pop;
  logic         [               CLASSES-1:0]                   class_zero;
  logic         [               CLASSES-1:0]                   class_freed;
  logic                                                        first_retire;
  logic         [                 SLOTS-1:0]                   early_ready;
  logic                                                        early_any;
  logic         [                SLOT_W-1:0]                   early_slot;
  logic                                                        early_retire;
  logic                                                        retire_push;
  mbo_retire_t                                                 retire_in;
  logic                                                        retire_in_ready;
  mbo_err_rec_t                                                err_in;
  logic                                                        err_in_ready;

  // Queue levels seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                        ar_queue_in_ready;
  logic                                                        ar_low_in_ready;
  logic                                                        ar_shared_in_ready;
  logic         [   $clog2(LOW_DEPTH+1)-1:0]                   ar_low_count;
  logic                                                        ar_admin_in_ready;
  logic         [$clog2(SHARED_IO_DEPTH+1)-1:0]                ar_shared_count;
  logic         [$clog2(ADMIN_QUEUE_DEPTH+1)-1:0]              ar_admin_count;
  logic         [               CLASSES-1:0][LIST_COUNT_W-1:0] class_list_count;
  logic         [               CLASSES-1:0]                   class_list_in_ready;
  logic         [               CLASSES-1:0]                   out_in_ready;
  logic         [   $clog2(ERR_DEPTH+1)-1:0]                   err_count;
  logic                                                        shared_in_ready;
  logic                                                        shared_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          SHARED_OUT_W-1:0]                   shared_count;
  logic         [$clog2(RETIRE_DEPTH+1)-1:0]                   retire_count;
  logic         [               CLASSES-1:0][FREE_PENDING_W-1:0] free_pending;

  // Take every claim
  assign claim_alloc = qctx_fetch_claim_valid && (qctx_fetch_claim.count != '0);
  assign claim_zero = qctx_fetch_claim_valid && (qctx_fetch_claim.count == '0);
  assign claim_fn_live  = ctrl_all_fn_state[qctx_fetch_claim.fn].ready
      && !ctrl_all_fn_state[qctx_fetch_claim.fn].disabling;
  assign claim_epoch = ctrl_all_fn_state[qctx_fetch_claim.fn].epoch;
  assign claim_admin = qctx_fetch_claim.qid == '0;

  // Register the disable starts
  // Held slots and queued entries are marked from this registered pulse. An entry that slips
  // past the mark in the cycle of the start still meets the disabling bit in the parser.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabling_prev <= '0;
      disable_start  <= '0;
    end else begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        disabling_prev[f] <= ctrl_all_fn_state[f].disabling;
        disable_start[f]  <= ctrl_all_fn_state[f].disabling && !disabling_prev[f];
      end
    end
  end

  // Give each class slots of its own
  // I/O claims take the low slots in ring order, so the ID of an I/O slot is its low bits and
  // every ID carries the same number of I/O reads, which is what the host port allows per ID.
  // Admin claims take the slots above them in their own ring and read on the last ID. A held
  // class then never holds a slot of the other.
  assign alloc_slot = claim_admin ? SLOT_W'(IO_SLOTS) + SLOT_W'(admin_alloc_place) : io_alloc_slot;
  assign alloc_id   = claim_admin ? ID_SLOT_W'(ADMIN_ID) : io_alloc_slot[ID_SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_alloc_slot     <= '0;
      admin_alloc_place <= '0;
    end else if (claim_alloc && claim_admin) begin
      if (admin_alloc_place == ADMIN_W'(ADMIN_SLOTS - 1)) begin
        admin_alloc_place <= '0;
      end else begin
        admin_alloc_place <= admin_alloc_place + 1'b1;
      end
    end else if (claim_alloc) begin
      if (io_alloc_slot == SLOT_W'(IO_SLOTS - 1)) begin
        io_alloc_slot <= '0;
      end else begin
        io_alloc_slot <= io_alloc_slot + 1'b1;
      end
    end
  end

  // Write the slot records one by one
  // An indexed write into an array whose length is not a power of two is mapped onto the whole
  // index range, which would add 28 records that no slot uses.
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (claim_alloc && alloc_slot == SLOT_W'(s)) begin
        slot_meta[s] <= '{
            gq: qctx_fetch_claim.gq,
            fn: qctx_fetch_claim.fn,
            qid: qctx_fetch_claim.qid,
            index: qctx_fetch_claim.index,
            count: qctx_fetch_claim.count,
            epoch: claim_epoch,
            admin: claim_admin
        };
      end
    end
  end

  // Queue one read per slot
  always_comb begin
    claim_ar      = '0;
    claim_ar.id   = HID_W'(ID_FETCH_BASE) + HID_W'(alloc_id);
    claim_ar.addr = qctx_fetch_claim.addr;
    claim_ar.len  = HLEN_W'({qctx_fetch_claim.count, {HALF_W{1'b0}}}) - 1'b1;
    claim_ar.fn   = qctx_fetch_claim.fn;
  end

  assign claim_shared_read = '{addr: claim_ar.addr, len: claim_ar.len, fn: claim_ar.fn};

  // Queue the reads of the shared ID apart, one queue per class
  // Reads of the shared ID wait in queues of their own, so a read that the host port cannot
  // take yet on that ID never holds the reads of the other IDs. Those queues leave out the ID,
  // which is the same for all of their reads. The arbiter never grants past the slot credits,
  // so no queue can overflow.
  assign ar_admin_push  = claim_alloc && claim_admin;
  assign ar_shared_push = claim_alloc && !claim_admin && (alloc_id == ID_SLOT_W'(ADMIN_ID));

  mbo_fifo #(
      .WIDTH($bits(mbo_ax_t)),
      .DEPTH(LOW_DEPTH)
  ) u_ar_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_alloc && !ar_admin_push && !ar_shared_push),
      .in_ready (ar_low_in_ready),
      .in_data  (claim_ar),
      .out_valid(ar_low_valid),
      .out_ready(ar_low_pop),
      .out_data (ar_low_head),
      .count    (ar_low_count)
  );

  mbo_fifo #(
      .WIDTH($bits(shared_read_t)),
      .DEPTH(SHARED_IO_DEPTH)
  ) u_ar_shared (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_shared_push),
      .in_ready (ar_shared_in_ready),
      .in_data  (claim_shared_read),
      .out_valid(ar_shared_valid),
      .out_ready(ar_shared_pop),
      .out_data (ar_shared_head),
      .count    (ar_shared_count)
  );

  mbo_fifo #(
      .WIDTH($bits(shared_read_t)),
      .DEPTH(ADMIN_QUEUE_DEPTH)
  ) u_ar_admin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_admin_push),
      .in_ready (ar_admin_in_ready),
      .in_data  (claim_shared_read),
      .out_valid(ar_admin_valid),
      .out_ready(ar_admin_pop),
      .out_data (ar_admin_head),
      .count    (ar_admin_count)
  );

  assign ar_queue_in_ready = ar_admin_push ? ar_admin_in_ready
      : ar_shared_push ? ar_shared_in_ready : ar_low_in_ready;

  // Offer an admin read first while the host port has room on the shared ID
  // A waiting I/O read of the shared ID leaves at the latest when the first admin read that
  // passed it is answered. Reads of one ID are answered in issue order, so the other reads then
  // out on the ID are admin reads that passed it, and the answered slot is claimed again only
  // after its entries have left. No admin read can be queued at that point, so at most one admin
  // read per admin slot passes it. An offer is held until it is taken, so the choice of queue is
  // kept while the offer waits.
  assign ar_shared_room = shared_count < SHARED_OUT_W'(HID_READS);
  assign ar_admin_open  = ar_admin_valid && ar_shared_room;
  assign ar_shared_open = ar_shared_valid && ar_shared_room;
  assign ar_pick_admin  = ar_waiting ? ar_waiting_admin : ar_admin_open;
  assign ar_pick_shared = ar_waiting ? ar_waiting_shared : (ar_admin_open || ar_shared_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting        <= 1'b0;
      ar_waiting_shared <= 1'b0;
      ar_waiting_admin  <= 1'b0;
    end else begin
      ar_waiting        <= fetch_hport_ar_valid && !hport_fetch_ar_ready;
      ar_waiting_shared <= ar_pick_shared;
      ar_waiting_admin  <= ar_pick_admin;
    end
  end

  assign ar_shared_pick = ar_pick_admin ? ar_admin_head : ar_shared_head;

  always_comb begin
    fetch_hport_ar = ar_low_head;
    if (ar_pick_shared) begin
      fetch_hport_ar = '{
          id: HID_W'(ID_FETCH_BASE + ADMIN_ID),
          addr: ar_shared_pick.addr,
          len: ar_shared_pick.len,
          fn: ar_shared_pick.fn
      };
    end
  end

  assign fetch_hport_ar_valid = ar_pick_shared || ar_low_valid;
  assign ar_admin_pop         = ar_pick_admin && hport_fetch_ar_ready;
  assign ar_shared_pop        = ar_pick_shared && !ar_pick_admin && hport_fetch_ar_ready;
  assign ar_low_pop           = !ar_pick_shared && ar_low_valid && hport_fetch_ar_ready;

  // Register the R beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= hport_fetch_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hport_fetch_r_valid) begin
      r_s1 <= hport_fetch_r;
    end
  end

  // Note the class of each read out on the shared ID
  // Reads of one ID are answered in issue order, so a bit per read, queued at the grant, tells
  // which ring the next answer belongs to. A read counts from its grant until its last beat is
  // registered, which is a cycle after the host port frees its place, so the count of the queue
  // never runs below that of the host port and serves as the room check.
  assign shared_push = ar_pick_shared && hport_fetch_ar_ready;
  assign shared_pop  = r_valid_s1 && r_s1.last && (fill_id_s1 == ID_SLOT_W'(ADMIN_ID));

  mbo_fifo #(
      .WIDTH(1),
      .DEPTH(HID_READS)
  ) u_shared (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (shared_push),
      .in_ready (shared_in_ready),
      .in_data  (ar_pick_admin),
      .out_valid(shared_valid),
      .out_ready(shared_pop),
      .out_data (shared_head_admin),
      .count    (shared_count)
  );

  // Locate the beat in its slot
  // The I/O reads of an ID are issued in ring order and answered in order, so a round counter
  // per ID names the I/O slot that receives the next beat, and one more counter the admin slot.
  assign fill_id_s1    = r_s1.id[ID_SLOT_W-1:0];
  assign fill_admin_s1 = (fill_id_s1 == ID_SLOT_W'(ADMIN_ID)) && shared_head_admin;
  assign fill_slot_s1  = fill_admin_s1 ? SLOT_W'(IO_SLOTS) + SLOT_W'(rx_admin_place)
                                       : SLOT_W'({rx_round[fill_id_s1], fill_id_s1});
  assign fill_beat_s1  = rx_beat[fill_id_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        rx_round[id] <= '0;
        rx_beat[id]  <= '0;
      end
      rx_admin_place <= '0;
    end else if (r_valid_s1) begin
      if (r_s1.last && fill_admin_s1) begin
        rx_admin_place <= (rx_admin_place == ADMIN_W'(ADMIN_SLOTS - 1)) ? '0
            : rx_admin_place + 1'b1;
        rx_beat[fill_id_s1] <= '0;
      end else if (r_s1.last) begin
        rx_round[fill_id_s1] <= (rx_round[fill_id_s1] == ROUND_W'(IO_ROUNDS - 1)) ? '0
            : rx_round[fill_id_s1] + 1'b1;
        rx_beat[fill_id_s1]  <= '0;
      end else begin
        rx_beat[fill_id_s1] <= rx_beat[fill_id_s1] + 1'b1;
      end
    end
  end

  // Track slot completion, errors and drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_failed    <= '0;
      slot_arrived   <= '0;
      slot_returned  <= '0;
      slot_dropped   <= '0;
      slot_unretired <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (disable_start[slot_meta[s].fn]) begin
          slot_dropped[s] <= 1'b1;
        end
      end
      if (claim_alloc) begin
        slot_failed[alloc_slot]    <= 1'b0;
        slot_returned[alloc_slot]  <= 1'b0;
        slot_dropped[alloc_slot]   <= !claim_fn_live;
        slot_unretired[alloc_slot] <= 1'b1;
      end
      if (first_retire) begin
        slot_unretired[offer_head.slot] <= 1'b0;
      end
      if (early_retire) begin
        slot_unretired[early_slot] <= 1'b0;
      end
      if (drain_slot_done) begin
        slot_arrived[head_slot] <= 1'b0;
      end
      if (r_valid_s1 && (r_s1.resp != RESP_OKAY)) begin
        slot_failed[fill_slot_s1] <= 1'b1;
      end
      if (r_valid_s1 && r_s1.last) begin
        slot_arrived[fill_slot_s1]  <= 1'b1;
        slot_returned[fill_slot_s1] <= 1'b1;
      end
    end
  end

  // Keep the claim order of each class
  // Each class drains its own slots in claim order, so a class whose parser queue is full
  // leaves the buffer port to the other.
  for (genvar c = 0; c < CLASSES; c++) begin : g_class_list
    mbo_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(SLOTS)
    ) u_list (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (claim_alloc && (claim_admin == (c == CLASS_ADMIN))),
        .in_ready (class_list_in_ready[c]),
        .in_data  (alloc_slot),
        .out_valid(class_pending[c]),
        .out_ready(drain_slot_done && (drain_pick == (c == CLASS_ADMIN))),
        .out_data (class_head_slot[c]),
        .count    (class_list_count[c])
    );

    assign class_credit[c] = (out_count[c] + class_in_flight[c]) < OUT_COUNT_W'(OUT_DEPTH);
    assign class_drain_ready[c] = class_pending[c] && slot_arrived[class_head_slot[c]]
        && class_credit[c];
  end

  // Read the head slot of a class when no fill needs the port
  // The second half of an entry always follows its first, and the classes take turns at the
  // first halves.
  always_comb begin
    if (drain_half) begin
      drain_pick = drain_class;
    end else if (class_drain_ready[drain_turn]) begin
      drain_pick = drain_turn;
    end else begin
      drain_pick = !drain_turn;
    end
  end

  assign head_slot        = class_head_slot[drain_pick];
  assign drain_entry      = class_entry[drain_pick];
  assign head_meta        = slot_meta[head_slot];
  assign drain_read       = !r_valid_s1 && (drain_half || (|class_drain_ready));
  assign drain_last_entry = drain_entry == ENTRY_W'(head_meta.count - 1'b1);
  assign drain_slot_done  = drain_read && drain_half && drain_last_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_half  <= 1'b0;
      drain_class <= 1'b0;
      drain_turn  <= 1'b0;
      class_entry <= '0;
    end else if (drain_read) begin
      drain_half <= !drain_half;
      if (!drain_half) begin
        drain_class <= drain_pick;
        drain_turn  <= !drain_pick;
      end
      if (drain_slot_done) begin
        class_entry[drain_pick] <= '0;
      end else if (drain_half) begin
        class_entry[drain_pick] <= drain_entry + 1'b1;
      end
    end
  end

  // Count entries between their first read and the push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_in_flight <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        logic start;
        start = drain_read && !drain_half && (drain_pick == (c == CLASS_ADMIN));
        if (start != out_push[c]) begin
          class_in_flight[c] <= out_push[c] ? class_in_flight[c] - 1'b1 : class_in_flight[c] + 1'b1;
        end
      end
    end
  end

  // Fetch buffer
  assign buffer_en = r_valid_s1 || drain_read;
  assign buffer_we = r_valid_s1;
  assign buffer_addr = r_valid_s1 ? {fill_slot_s1, fill_beat_s1}
                                  : {head_slot, drain_entry, drain_half};

  // Keep the slots past the largest power of two in a RAM of their own
  // One RAM of the whole depth would take the small macro shape for every part of it.
  if (EXTRA_DEPTH != 0) begin : g_extra
    assign buffer_extra = buffer_addr[BUFFER_ADDR_W-1];

    mbo_ram_sp #(
        .DEPTH(EXTRA_DEPTH),
        .WIDTH(HDATA_W)
    ) u_extra (
        .clk  (clk),
        .en   (buffer_en && buffer_extra),
        .we   (buffer_we),
        .addr (buffer_addr[$clog2(EXTRA_DEPTH)-1:0]),
        .wdata(r_s1.data),
        .rdata(extra_rdata_s1)
    );
  end else begin : g_whole
    assign buffer_extra   = 1'b0;
    assign extra_rdata_s1 = '0;
  end

  mbo_ram_sp #(
      .DEPTH(MAIN_DEPTH),
      .WIDTH(HDATA_W)
  ) u_buffer (
      .clk  (clk),
      .en   (buffer_en && !buffer_extra),
      .we   (buffer_we),
      .addr (buffer_addr[$clog2(MAIN_DEPTH)-1:0]),
      .wdata(r_s1.data),
      .rdata(main_rdata_s1)
  );

  always_ff @(posedge clk) begin
    if (buffer_en && !buffer_we) begin
      buffer_extra_s1 <= buffer_extra;
    end
  end

  assign buffer_rdata_s1 = buffer_extra_s1 ? extra_rdata_s1 : main_rdata_s1;

  // Pair the two beats of an entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_read_s1 <= 1'b0;
    end else begin
      drain_read_s1 <= drain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      drain_info_s1 <= '{
          meta: head_meta,
          slot: head_slot,
          half: drain_half,
          first: drain_entry == '0,
          last: drain_last_entry,
          drop: slot_dropped[head_slot] || disable_start[head_meta.fn],
          failed: slot_failed[head_slot],
          admin: head_meta.admin
      };
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read_s1 && !drain_info_s1.half) begin
      drain_low_s2 <= buffer_rdata_s1;
    end
  end

  assign out_push[CLASS_IO] = drain_read_s1 && drain_info_s1.half && !drain_info_s1.admin;
  assign out_push[CLASS_ADMIN] = drain_read_s1 && drain_info_s1.half && drain_info_s1.admin;

  always_comb begin
    out_in            = '0;
    out_in.sqe.sqe    = {buffer_rdata_s1, drain_low_s2};
    out_in.sqe.gq     = drain_info_s1.meta.gq;
    out_in.sqe.fn     = drain_info_s1.meta.fn;
    out_in.sqe.qid    = drain_info_s1.meta.qid;
    out_in.sqe.epoch  = drain_info_s1.meta.epoch;
    out_in.sqe.drop   = drain_info_s1.drop || disable_start[drain_info_s1.meta.fn];
    out_in.sqe.failed = drain_info_s1.failed;
    out_in.slot       = drain_info_s1.slot;
    out_in.first      = drain_info_s1.first;
    out_in.last       = drain_info_s1.last;
    out_in.count      = drain_info_s1.meta.count;
    out_in.index      = drain_info_s1.meta.index;
  end

  // Queue entries of each class for the parser
  // The queues are kept in flops rather than FIFOs so that a disable start can mark the
  // entries already in them.
  for (genvar c = 0; c < CLASSES; c++) begin : g_out
    out_entry_t                 memory        [OUT_DEPTH];
    logic       [OUT_PTR_W-1:0] write_pointer;
    logic       [OUT_PTR_W-1:0] read_pointer;

    assign out_in_ready[c] = out_count[c] != OUT_COUNT_W'(OUT_DEPTH);
    assign out_valid[c]    = out_count[c] != '0;
    assign out_head[c]     = memory[read_pointer];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_count[c]  <= '0;
        write_pointer <= '0;
        read_pointer  <= '0;
      end else begin
        if (out_push[c] != out_pop_class[c]) begin
          out_count[c] <= out_pop_class[c] ? out_count[c] - 1'b1 : out_count[c] + 1'b1;
        end
        if (out_push[c]) begin
          write_pointer <= write_pointer + 1'b1;
        end
        if (out_pop_class[c]) begin
          read_pointer <= read_pointer + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (out_push[c] && (write_pointer == OUT_PTR_W'(i))) begin
          memory[i] <= out_in;
        end else if (disable_start[memory[i].sqe.fn]) begin
          memory[i].sqe.drop <= 1'b1;
        end
      end
    end

    // Offer the head while the parser queue of the class has room
    // The first entry of a slot also waits until its retire and record have room. The retire
    // leaves before any entry of the slot reaches the parser, so every later head read of that
    // SQ, which has lower priority in the context pipeline, sees the slot consumed. A CQE then
    // always reports a head past its own entry.
    assign class_side_room[c] = retire_in_ready && (err_in_ready || !out_head[c].sqe.failed);
    assign class_offer[c] = out_valid[c] && class_ready[c]
        && (!out_head[c].first || class_side_room[c]);
    assign out_pop_class[c] = out_pop && (offer_pick == (c == CLASS_ADMIN));
  end

  // Hand one class over a cycle, in turns
  // An entry is offered only while the parser can take it, so an offer never waits and a full
  // class never holds the other.
  assign class_ready[CLASS_IO]    = parse_fetch_io_ready;
  assign class_ready[CLASS_ADMIN] = parse_fetch_admin_ready;
  assign offer_pick = class_offer[offer_turn] ? offer_turn : !offer_turn;
  assign offer_head = out_head[offer_pick];
  assign fetch_parse_sqe_valid = |class_offer;
  assign fetch_parse_sqe = offer_head.sqe;
  assign out_pop = fetch_parse_sqe_valid && parse_fetch_sqe_ready;
  assign out_first_pop = out_pop && offer_head.first;
  assign out_last_pop = out_pop && offer_head.last;

  // Tell the arbiter that a fetched admin entry waits for room in the parser
  assign fetch_arb_admin_held = out_valid[CLASS_ADMIN] && !class_ready[CLASS_ADMIN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_turn <= 1'b0;
    end else if (out_pop) begin
      offer_turn <= !offer_pick;
    end
  end

  // Retire with the first entry
  assign first_retire = out_first_pop && slot_unretired[offer_head.slot];

  // Retire dropped slots without waiting for the parser
  // A slot of a disabling function retires as soon as its read has returned, so the deletes of
  // the disable never wait for entries of other functions held ahead of it in the buffer. Its
  // entries still pass to the parser in order, marked dropped. The first entry of a slot has
  // the port in the cycle it leaves, and the last place of the queue is kept for first entries,
  // so early retires never hold them off.
  assign early_ready = slot_unretired & slot_dropped & slot_returned;
  assign early_any = early_ready != '0;
  assign early_retire = early_any && !out_first_pop && (retire_count < ($bits(
      retire_count
  ))'(RETIRE_DEPTH - 1));

  always_comb begin
    early_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (early_ready[s]) begin
        early_slot = SLOT_W'(s);
      end
    end
  end

  assign retire_push = first_retire || early_retire;

  always_comb begin
    retire_in = '0;
    if (out_first_pop) begin
      retire_in.gq     = offer_head.sqe.gq;
      retire_in.count  = offer_head.count;
      retire_in.failed = offer_head.sqe.failed;
    end else begin
      retire_in.gq     = slot_meta[early_slot].gq;
      retire_in.count  = slot_meta[early_slot].count;
      retire_in.failed = slot_failed[early_slot];
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retire_push),
      .in_ready (retire_in_ready),
      .in_data  (retire_in),
      .out_valid(fetch_qctx_retire_valid),
      .out_ready(qctx_fetch_retire_ready),
      .out_data (fetch_qctx_retire),
      .count    (retire_count)
  );

  // Report a failed read once
  always_comb begin
    err_in      = '0;
    err_in.code = ERR_FETCH_READ;
    err_in.fn   = offer_head.sqe.fn;
    err_in.qid  = offer_head.sqe.qid;
    err_in.info = 32'(offer_head.index);
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_err_rec_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_first_pop && offer_head.sqe.failed),
      .in_ready (err_in_ready),
      .in_data  (err_in),
      .out_valid(fetch_err_valid),
      .out_ready(err_fetch_ready),
      .out_data (fetch_err_record),
      .count    (err_count)
  );

  // Return slot credits one a cycle per class
  // A slot is freed with its last entry, because the slots of a class reach the parser in the
  // ring order of the class. An empty claim and a freed slot can return credits in the same
  // cycle, so the pulses are counted and paced out.
  for (genvar c = 0; c < CLASSES; c++) begin : g_free
    assign class_zero[c]  = claim_zero && (claim_admin == (c == CLASS_ADMIN));
    assign class_freed[c] = out_last_pop && (offer_pick == (c == CLASS_ADMIN));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_pending[c] <= '0;
      end else if (class_zero[c] || class_freed[c] || fetch_arb_slot_free[c]) begin
        free_pending[c] <= free_pending[c] + FREE_PENDING_W'(class_zero[c])
            + FREE_PENDING_W'(class_freed[c]) - FREE_PENDING_W'(fetch_arb_slot_free[c]);
      end
    end

    assign fetch_arb_slot_free[c] = free_pending[c] != '0;
  end

endmodule
