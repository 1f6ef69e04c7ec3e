// Submission arbiter

module mbo_sq_arb
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    // SQs of one function in a first-level group, a power of two
    parameter int GROUP_SIZE = (IOQ_PER_FUNC < 64) ? IOQ_PER_FUNC : 64,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Queue context store
    input  logic            [NUM_QUEUES-1:0]      qctx_arb_sq_ready,
    input  logic            [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio,
    output logic                                  arb_qctx_claim_valid,
    input  logic                                  qctx_arb_claim_ready,
    output mbo_claim_req_t                        arb_qctx_claim,
    input  logic                                  qctx_arb_claim_done_valid,
    input  mbo_claim_done_t                       qctx_arb_claim_done,

    // Fetch slot credits, I/O in bit 0 and admin in bit 1
    input logic [1:0] fetch_arb_slot_free,
    // verilator lint_off UNUSEDSIGNAL
    // The PF build has no admin wait hold.
    input logic       fetch_arb_admin_held,
    // verilator lint_on UNUSEDSIGNAL

    // Tag pools
    input logic                                 parse_arb_entry_done_valid,
    input mbo_entry_done_t                      parse_arb_entry_done,
    input logic            [    TAG_W-1:0]      parse_all_io_free,
    // verilator lint_off UNUSEDSIGNAL
    // Entries past NUM_FUNCS are unused, and the PF build has no outstanding limit.
    input logic            [MAX_FUNCS-1:0][6:0] parse_all_admin_free,
    input logic                                 parse_arb_free_stale,
    input logic                                 cpl_arb_tag_free_valid,
    input mbo_tag_free_t                        cpl_arb_tag_free,
    // verilator lint_on UNUSEDSIGNAL

    // Controller and register state
    // verilator lint_off UNUSEDSIGNAL
    // Only AMS, the function flags and the CFG_ARB and CFG_FN_ARB fields are read here.
    input mbo_cc_t       [MAX_FUNCS-1:0] regs_all_cc,
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic                          ctrl_all_cfg_wr_valid,
    input mbo_cfg_wr_t                   ctrl_all_cfg_wr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int NUM_IO = NUM_FUNCS * IOQ_PER_FUNC;
  localparam int QUEUE_W = $clog2(IOQ_PER_FUNC);
  localparam int GROUP_W = $clog2(GROUP_SIZE);
  localparam int GROUPS_PER_FUNC = IOQ_PER_FUNC / GROUP_SIZE;
  localparam int RING_W = (GROUPS_PER_FUNC > 1) ? $clog2(GROUPS_PER_FUNC) : 1;
  localparam int NUM_GROUPS = NUM_FUNCS * GROUPS_PER_FUNC;
  localparam int GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int CLASSES = 4;
  localparam int WEIGHTED = 3;
  localparam int CREDIT_W = $clog2(FETCH_SLOTS + 1);
  localparam int ADMIN_FREE_W = 7;
  localparam int WEIGHT_W = 8;
  localparam int WRR_CREDIT_W = WEIGHT_W + 1;
  localparam int LIMIT_W = 11;
  localparam logic [LIMIT_W-1:0] FN_LIMIT_RESET = LIMIT_W'(IO_TAGS);
  localparam logic [2:0] AMS_WRR = 3'd1;
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);
  localparam int NOTE_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam int ENTRY_COUNT_W = $clog2(FETCH_SLOTS * FETCH_MAX_ENTRIES + 1);
  localparam bit SRIOV = NUM_FUNCS > 1;

  typedef logic [NUM_FUNCS-1:0][WEIGHTED-1:0][WRR_CREDIT_W-1:0] class_credit_t;

  // Check the build
  if ((1 << QUEUE_W) != IOQ_PER_FUNC) begin : g_bad_ioq_per_func
    $error("IOQ_PER_FUNC must be a power of two");
  end

  if ((1 << GROUP_W) != GROUP_SIZE || GROUP_SIZE > IOQ_PER_FUNC) begin : g_bad_group_size
    $error("GROUP_SIZE must be a power of two no larger than IOQ_PER_FUNC");
  end

  // Pools, slots and settings
  logic [NUM_QUEUES-1:0] in_flight;
  logic [CREDIT_W-1:0] io_slot_credit;
  logic [CREDIT_W-1:0] admin_slot_credit;
  logic io_slot_ok;
  logic admin_slot_ok;
  logic [TAG_W-1:0] io_unpromised;
  logic [NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_unpromised;
  // verilator lint_off UNUSEDSIGNAL
  // The pool counts and class credits are read by the bound checker only.
  logic [TAG_W-1:0] io_promised_now;
  logic [NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_promised_now;
  class_credit_t class_credit;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_FUNCS-1:0] fn_ok;
  logic [NUM_FUNCS-1:0] fn_wrr;
  logic [NUM_FUNCS-1:0] fn_resetting;
  logic [NUM_FUNCS-1:0] fn_below_limit;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] fn_room;
  // verilator lint_off UNUSEDSIGNAL
  // The PF build reads these in the bound checker only.
  logic [NUM_FUNCS-1:0][LIMIT_W-1:0] fn_outstanding;
  logic [NUM_FUNCS-1:0][LIMIT_W-1:0] fn_limit;
  logic [NUM_FUNCS-1:0] fn_underflow;
  logic [NUM_FUNCS-1:0][ENTRY_COUNT_W-1:0] fn_entries;
  // verilator lint_on UNUSEDSIGNAL

  // First level
  logic [NUM_FUNCS-1:0] admin_want;
  logic [NUM_FUNCS-1:0] admin_req;
  logic [CLASSES-1:0][NUM_IO-1:0] class_req;
  logic [NUM_FUNCS-1:0][CLASSES-1:0] class_any;
  logic [NUM_FUNCS-1:0] io_room;
  logic [NUM_FUNCS-1:0] select_valid;
  logic [NUM_FUNCS-1:0][1:0] select_class;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] io_limit;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] admin_limit;
  logic [NUM_GROUPS-1:0][CLASSES-1:0] pick_valid;
  logic [NUM_GROUPS-1:0][CLASSES-1:0][GROUP_W-1:0] pick_index;
  // verilator lint_off UNUSEDSIGNAL
  // Only the group ring reads these, and a build with one group per function has none.
  logic [NUM_GROUPS-1:0][CLASSES-1:0] pick_above;
  logic [NUM_GROUPS-1:0][CLASSES-1:0][GROUP_W-1:0] pick_first;
  // verilator lint_on UNUSEDSIGNAL

  // Register between the levels
  logic [NUM_FUNCS-1:0] admin_req_s1;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] admin_limit_s1;
  logic [NUM_GROUPS-1:0] group_valid_s1;
  logic [NUM_GROUPS-1:0] group_work_s1;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_index_s1;
  // verilator lint_off UNUSEDSIGNAL
  // Only the group ring reads these.
  logic [NUM_GROUPS-1:0] group_above_s1;
  logic [NUM_GROUPS-1:0] group_resting_s1;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_first_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_FUNCS-1:0][1:0] class_s1;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] io_limit_s1;

  // Admin wait list, a head and the SQs queued behind it
  // verilator lint_off UNUSEDSIGNAL
  // The PF build has no list, and the bound checker reads its state.
  logic [NUM_FUNCS-1:0] admin_head;
  logic [NUM_FUNCS-1:0] admin_listed;
  logic admin_waiting;
  logic [NUM_FUNCS-1:0] fn_first;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_FUNCS-1:0] admin_turn;
  logic [NUM_FUNCS-1:0] fn_io_hold;
  // verilator lint_off UNUSEDSIGNAL
  // The PF build has no admin wait hold.
  logic [NUM_FUNCS-1:0] admin_wait;
  logic admin_list_force;
  // verilator lint_on UNUSEDSIGNAL

  // Second level
  logic [NUM_FUNCS-1:0] admin_candidate;
  logic [NUM_FUNCS-1:0] fn_candidate;
  logic [NUM_FUNCS-1:0] fn_work;
  logic [NUM_FUNCS-1:0] fn_stopping;
  logic [NUM_FUNCS-1:0] fn_request;
  logic fn_first_go;
  logic fn_valid;
  logic [FN_INDEX_W-1:0] fn_index;
  logic [NUM_FUNCS-1:0][RING_W-1:0] ring_index;
  logic [NUM_FUNCS-1:0][GROUP_W-1:0] ring_queue;
  logic [NUM_FUNCS-1:0] ring_block;

  // Grant
  logic [FN_W-1:0] win_fn;
  logic [GQ_W-1:0] win_gq;
  logic [GROUP_INDEX_W-1:0] win_group;
  logic [1:0] win_class;
  logic win_admin;
  logic win_weighted;
  logic win_ok;
  logic [CLAIM_W-1:0] win_limit;
  logic grant;
  logic grant_block;
  logic claim_free;

  // Pointer advance one cycle after the grant
  logic advance_s1;
  logic [GROUP_INDEX_W-1:0] advance_group_s1;
  logic [1:0] advance_class_s1;
  logic [GROUP_W-1:0] advance_index_s1;

  // Claim results
  // verilator lint_off UNUSEDSIGNAL
  // Only the function arbiter of the SR-IOV build reads the admin flag of a done claim.
  logic done_admin;
  // verilator lint_on UNUSEDSIGNAL
  logic done_weighted;
  logic [FN_W-1:0] done_fn;
  logic [1:0] done_class;
  logic [CLAIM_W-1:0] done_unused;
  // verilator lint_off UNUSEDSIGNAL
  // The note FIFO flags and count are read by the bound checker only.
  logic note_ready;
  logic note_valid;
  logic [NOTE_COUNT_W-1:0] note_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_FUNCS-1:0] fn_onehot;
  logic [NUM_FUNCS-1:0] offer_admin_fn;
  logic [NUM_FUNCS-1:0] grant_io_fn;
  logic [NUM_FUNCS-1:0] offer_io_fn;
  logic [NUM_FUNCS-1:0][GQ_W-1:0] offer_gq;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] offer_limit;
  logic [NUM_FUNCS-1:0][QUEUES_PER_FUNC-1:0] offer_queues;
  logic [NUM_QUEUES-1:0] grant_queues;

  // Decode function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign fn_resetting[f] = ctrl_all_fn_state[f].resetting;
    assign fn_ok[f] = ctrl_all_fn_state[f].ready && !ctrl_all_fn_state[f].quiesce
        && !ctrl_all_fn_state[f].disabling && !ctrl_all_fn_state[f].resetting;
    assign fn_wrr[f] = regs_all_cc[f].ams == AMS_WRR;
  end

  // Gather admin requests
  // An admin SQ without a slot credit is left out at the first level, so that its function
  // offers its I/O SQs instead of waiting on a held admin class. While the wait list holds an
  // SQ, only its head is offered.
  assign io_slot_ok    = io_slot_credit != '0;
  assign admin_slot_ok = admin_slot_credit != '0;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_req
    localparam int GQ = f * QUEUES_PER_FUNC;
    assign admin_want[f] = qctx_arb_sq_ready[GQ] && !in_flight[GQ] && fn_ok[f]
        && admin_unpromised[f] != '0;
    assign admin_req[f] = admin_want[f] && admin_slot_ok && admin_turn[f];
  end

  // Place each I/O SQ by its function's mode and its own class
  // Round robin places every I/O SQ of the function in the urgent vector, which is served
  // without weights.
  // The tag pool and the outstanding limit hold back every I/O SQ of a function alike, so they
  // are applied to the function's picks and not to each SQ. That keeps the pool count, which
  // arrives late, out of the class choice and the picks, and a queue that waits only for tags
  // or for the limit still holds its class in the round.
  always_comb begin
    class_req = '0;
    for (int i = 0; i < NUM_IO; i++) begin
      int         fn;
      int         gq;
      logic [1:0] class_id;
      fn = i >> QUEUE_W;
      gq = fn * QUEUES_PER_FUNC + (i & (IOQ_PER_FUNC - 1)) + 1;
      class_id = fn_wrr[fn] ? qctx_arb_sq_prio[gq] : CLASS_URGENT;
      class_req[class_id][i] = qctx_arb_sq_ready[gq] && !in_flight[gq] && fn_ok[fn];
    end
  end

  assign io_room = fn_below_limit & {NUM_FUNCS{io_unpromised != '0}};

  // Choose the class and size the claims of each function
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_class
    logic cfg_write;
    logic granted;
    logic refunded;

    for (genvar c = 0; c < CLASSES; c++) begin : g_any
      assign class_any[f][c] = |class_req[c][f*IOQ_PER_FUNC+:IOQ_PER_FUNC];
    end

    assign cfg_write = ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_ARB
        && ctrl_all_cfg_wr.fn == FN_W'(f);
    assign granted = grant_io_fn[f] && class_s1[f] != CLASS_URGENT;
    assign refunded = qctx_arb_claim_done_valid && done_weighted && done_fn == FN_W'(f);

    mbo_sq_arb_class u_class (
        .clk             (clk),
        .rst_n           (rst_n),
        .fn_resetting    (fn_resetting[f]),
        .cfg_write       (cfg_write),
        .cfg_data        (ctrl_all_cfg_wr.data),
        .class_any       (class_any[f]),
        .io_unpromised   (io_unpromised),
        .admin_unpromised(admin_unpromised[f]),
        .fn_room         (fn_room[f]),
        .granted         (granted),
        .grant_class     (class_s1[f]),
        .grant_limit     (io_limit_s1[f]),
        .refunded        (refunded),
        .refund_class    (done_class),
        .refund_entries  (done_unused),
        .select_valid    (select_valid[f]),
        .select_class    (select_class[f]),
        .io_limit        (io_limit[f]),
        .admin_limit     (admin_limit[f]),
        .class_credit    (class_credit[f])
    );
  end

  // Pick inside each group, one arbiter per class
  // The arbiter that granted is advanced a cycle after the grant with only the winner
  // requesting, so its pointer moves past the queue that was granted, not past a newer pick.
  // Its pick in that cycle is not valid, so the group sits out the next grant in that class
  // only, because masking the whole group would starve it in the class served next.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_SIZE;

    for (genvar c = 0; c < CLASSES; c++) begin : g_pick
      logic                  advance;
      logic [GROUP_SIZE-1:0] req;

      assign advance = advance_s1 && advance_group_s1 == GROUP_INDEX_W'(g)
          && advance_class_s1 == 2'(c);
      assign req = advance ? GROUP_SIZE'(1) << advance_index_s1 : class_req[c][FIRST+:GROUP_SIZE];

      // The ring starts a group it hands over to from its lowest SQ, so the lowest request is
      // given apart
      /* verilator lint_off PINCONNECTEMPTY */
      mbo_rr_arb_core #(
          .N(GROUP_SIZE)
      ) u_pick (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (req),
          .advance    (advance),
          .grant      (),
          .grant_index(pick_index[g][c]),
          .grant_valid(pick_valid[g][c]),
          .grant_above(pick_above[g][c]),
          .first_index(pick_first[g][c])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Register the first level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_req_s1 <= '0;
    end else begin
      admin_req_s1 <= admin_req;
    end
  end

  always_ff @(posedge clk) begin
    admin_limit_s1 <= admin_limit;
    class_s1       <= select_class;
    io_limit_s1    <= io_limit;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_s1
    localparam int FN = g / GROUPS_PER_FUNC;

    logic work;
    logic resting;

    assign work = select_valid[FN] && pick_valid[g][select_class[FN]] && io_room[FN];
    assign resting = advance_s1 && advance_group_s1 == GROUP_INDEX_W'(g)
        && advance_class_s1 == select_class[FN];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_s1[g]   <= 1'b0;
        group_work_s1[g]    <= 1'b0;
        group_above_s1[g]   <= 1'b0;
        group_resting_s1[g] <= 1'b0;
      end else begin
        group_valid_s1[g]   <= work && !resting;
        group_work_s1[g]    <= work;
        group_above_s1[g]   <= work && !resting && pick_above[g][select_class[FN]];
        group_resting_s1[g] <= resting;
      end
    end

    always_ff @(posedge clk) begin
      group_index_s1[g] <= pick_index[g][select_class[FN]];
      group_first_s1[g] <= pick_first[g][select_class[FN]];
    end
  end

  // Offer each function with a waiting admin SQ or I/O group, and pick its group ring
  // The second level sees the function state only through the first level, so a function that
  // stops is still offered in the first cycle of the stop. That cycle is kept free of grants
  // below, which keeps the state input out of the function pick.
  assign admin_candidate = admin_req_s1 & admin_turn;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_ring
    localparam int FIRST = f * GROUPS_PER_FUNC;

    assign fn_candidate[f] = admin_candidate[f]
        || (|group_valid_s1[FIRST+:GROUPS_PER_FUNC] && !ring_block[f] && io_slot_ok
            && !fn_io_hold[f]);
    assign fn_work[f] = admin_candidate[f] || |group_work_s1[FIRST+:GROUPS_PER_FUNC];
    assign fn_stopping[f] = fn_work[f] && !fn_ok[f];

    // The ring stays in a class on the group of the class's last grant while that group has an
    // SQ at or past its pointer, and then hands over to the next group with a request, starting
    // at that group's lowest SQ. A class is so served in the order of one round robin over all
    // SQs of the function. While the group of the last grant sits out, the class waits rather
    // than hand over, because the group's next SQ is not known in that cycle.
    if (GROUPS_PER_FUNC > 1) begin : g_multi
      logic [        CLASSES-1:0][RING_W-1:0] ring_current;
      logic [         RING_W-1:0]             current;
      logic [         RING_W-1:0]             next;
      logic [GROUPS_PER_FUNC-1:0]             valid;

      assign current = ring_current[class_s1[f]];
      assign valid   = group_valid_s1[FIRST+:GROUPS_PER_FUNC];

      // Find the next group with a request, the current one last
      always_comb begin
        next = current;
        for (int step = GROUPS_PER_FUNC - 1; step > 0; step--) begin
          if (valid[RING_W'(current+RING_W'(step))]) begin
            next = RING_W'(current + RING_W'(step));
          end
        end
      end

      assign ring_block[f] = group_resting_s1[FIRST+current];
      assign ring_index[f] = group_above_s1[FIRST+current] ? current : next;
      assign ring_queue[f] = (ring_index[f] == current) ? group_index_s1[FIRST+ring_index[f]]
          : group_first_s1[FIRST+ring_index[f]];

      // Move the ring to the group of each I/O grant
      for (genvar c = 0; c < CLASSES; c++) begin : g_class
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ring_current[c] <= '0;
          end else if (grant && !win_admin && win_fn == FN_W'(f) && win_class == 2'(c)) begin
            ring_current[c] <= ring_index[f];
          end
        end
      end
    end else begin : g_single
      assign ring_block[f] = 1'b0;
      assign ring_index[f] = '0;
      assign ring_queue[f] = group_index_s1[f];
    end
  end

  // Keep the admin wait list
  // The admin SQs of every function share the admin slots. An SQ that can take no slot, or that
  // finds others already waiting, joins the list, one a cycle in round-robin order, and the list
  // hands the slots out in the order of joining. The head is offered alone and goes ahead of the
  // function round robin while its function has credit in the round.
  // The list takes the admin requests through registers, which keeps it off the paths of the
  // late pool count.
  if (SRIOV) begin : g_admin_wait
    logic [ NUM_FUNCS-1:0] stalled;
    logic [ NUM_FUNCS-1:0] stalled_s1;
    logic [ NUM_FUNCS-1:0] want_s1;
    logic [ NUM_FUNCS-1:0] join_onehot;
    logic [FN_INDEX_W-1:0] join_index;
    logic                  join_valid;
    logic                  served;
    logic                  dropped;
    logic                  leave;
    logic                  take;
    logic                  queued;
    logic [FN_INDEX_W-1:0] queued_index;
    logic                  push;
    logic                  pop;
    logic [ NUM_FUNCS-1:0] head_next;

    // While an admin wait is over its count, every waiting admin SQ goes through the list, so the
    // admin grants during the hold are those of the SQs listed ahead.
    assign stalled = admin_want & ~admin_listed
        & {NUM_FUNCS{!admin_slot_ok || admin_waiting || admin_list_force}};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_s1 <= '0;
        want_s1    <= '0;
      end else begin
        stalled_s1 <= stalled;
        want_s1    <= admin_want;
      end
    end

    // Take one new SQ a cycle
    mbo_rr_arb #(
        .N(NUM_FUNCS)
    ) u_join (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (stalled_s1 & ~admin_listed),
        .advance    (1'b1),
        .grant      (join_onehot),
        .grant_index(join_index),
        .grant_valid(join_valid)
    );

    // Retire the head at its grant, or when its SQ stops waiting
    assign served  = grant && win_admin && admin_waiting;
    assign dropped = admin_waiting && !(|(want_s1 & admin_head));
    assign leave   = served || dropped;

    // Queue the SQs behind the head
    // A function is listed at most once, so the queue never holds more than the others.
    assign take = leave || !admin_waiting;
    assign pop  = take && queued;
    assign push = join_valid && !(take && !queued);

    /* verilator lint_off PINCONNECTEMPTY */
    mbo_fifo #(
        .WIDTH(FN_INDEX_W),
        .DEPTH(NUM_FUNCS)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (),
        .in_data  (join_index),
        .out_valid(queued),
        .out_ready(pop),
        .out_data (queued_index),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Move the head
    always_comb begin
      head_next = admin_head;
      if (pop) begin
        head_next = NUM_FUNCS'(1) << queued_index;
      end else if (take) begin
        head_next = join_valid ? join_onehot : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_head    <= '0;
        admin_listed  <= '0;
        admin_waiting <= 1'b0;
        admin_turn    <= '1;
      end else begin
        admin_head    <= head_next;
        admin_listed  <= (admin_listed & ~(leave ? admin_head : '0))
            | (join_valid ? join_onehot : '0);
        admin_waiting <= |head_next;
        admin_turn    <= (|head_next) ? head_next : {NUM_FUNCS{!admin_list_force}};
      end
    end

    assign admin_wait = want_s1;
    assign fn_first   = admin_waiting ? admin_candidate : '0;
  end else begin : g_admin_all
    assign admin_head    = '0;
    assign admin_listed  = '0;
    assign admin_waiting = 1'b0;
    assign admin_turn    = '1;
    assign admin_wait    = '0;
    assign fn_first      = '0;
  end

  // Pick the function
  // A function without a candidate is left out of the request, so it costs no grant slot.
  // Admin and I/O grants both spend the function credit. A grant to the head of the admin wait
  // list leaves the round-robin pointer where it is.
  if (SRIOV) begin : g_fn_arb
    logic [NUM_FUNCS-1:0] fn_disabling;
    logic [NUM_FUNCS-1:0] fn_grantable;

    for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_state
      assign fn_disabling[f] = ctrl_all_fn_state[f].disabling;
    end

    // Hold the round only with work that can be granted now
    // I/O work counts only while an I/O slot is free. Otherwise a function whose reads fill the
    // I/O slots keeps the round open and shuts out the admin SQs of functions whose credit is
    // spent. No I/O is offered while the slots are taken, so only an admin grant can end a
    // round there, and I/O traffic keeps its function weights.
    for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_grantable
      assign fn_grantable[f] = admin_candidate[f]
          || (|group_work_s1[f*GROUPS_PER_FUNC+:GROUPS_PER_FUNC] && io_slot_ok && !fn_io_hold[f]);
    end

    mbo_sq_arb_fn #(
        .NUM_FUNCS(NUM_FUNCS)
    ) u_fn_arb (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .grant                     (grant),
        .grant_onehot              (fn_onehot),
        .grant_admin               (win_admin),
        .grant_limit               (win_limit),
        .done_valid                (qctx_arb_claim_done_valid),
        .done_fn                   (done_fn),
        .done_admin                (done_admin),
        .done_unused               (done_unused),
        .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
        .parse_arb_entry_done      (parse_arb_entry_done),
        .parse_arb_free_stale      (parse_arb_free_stale),
        .cpl_arb_tag_free_valid    (cpl_arb_tag_free_valid),
        .cpl_arb_tag_free          (cpl_arb_tag_free),
        .fn_resetting              (fn_resetting),
        .fn_disabling              (fn_disabling),
        .ctrl_all_cfg_wr_valid     (ctrl_all_cfg_wr_valid),
        .ctrl_all_cfg_wr           (ctrl_all_cfg_wr),
        .admin_wait                (admin_wait),
        .admin_slots_full          (!admin_slot_ok),
        .fetch_admin_held          (fetch_arb_admin_held),
        .fn_io_hold                (fn_io_hold),
        .admin_list_force          (admin_list_force),
        .fn_candidate              (fn_candidate),
        .fn_work                   (fn_grantable),
        .fn_first                  (fn_first),
        .fn_request                (fn_request),
        .fn_first_go               (fn_first_go),
        .fn_below_limit            (fn_below_limit),
        .fn_room                   (fn_room),
        .fn_outstanding            (fn_outstanding),
        .fn_limit                  (fn_limit),
        .fn_underflow              (fn_underflow),
        .fn_entries                (fn_entries)
    );
  end else begin : g_fn_single
    assign fn_below_limit = '1;
    assign fn_room        = CLAIM_MAX;
    assign fn_outstanding = '0;
    assign fn_limit       = FN_LIMIT_RESET;
    assign fn_underflow   = '0;
    assign fn_entries     = '0;
    assign fn_request     = fn_candidate;
    assign fn_first_go    = 1'b0;
    assign fn_io_hold     = '0;
    assign admin_list_force = 1'b0;
  end

  mbo_rr_arb #(
      .N(NUM_FUNCS)
  ) u_fn_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fn_request),
      .advance    (grant && !fn_first_go),
      .grant      (fn_onehot),
      .grant_index(fn_index),
      .grant_valid(fn_valid)
  );

  // Offer one SQ and claim size per function
  // The admin SQ of a function goes ahead of its I/O SQs. The offers come from registers, so the
  // function pick only selects among them.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_offer
    logic [QUEUE_W-1:0] queue;

    assign queue = QUEUE_W'({ring_index[f], ring_queue[f]});
    assign offer_gq[f] = admin_candidate[f] ? GQ_W'(f * QUEUES_PER_FUNC)
        : GQ_W'(f * QUEUES_PER_FUNC) + GQ_W'(queue) + GQ_W'(1);
    assign offer_limit[f] = admin_candidate[f] ? admin_limit_s1[f] : io_limit_s1[f];
    assign offer_queues[f] = admin_candidate[f] ? QUEUES_PER_FUNC'(1)
        : QUEUES_PER_FUNC'(2) << queue;
    assign offer_admin_fn[f] = fn_onehot[f] && admin_candidate[f];
    assign offer_io_fn[f] = fn_onehot[f] && !admin_candidate[f];
    assign grant_io_fn[f] = grant && offer_io_fn[f];
    assign grant_queues[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC] =
        (grant && fn_onehot[f]) ? offer_queues[f] : '0;
  end

  // Name the winner and its claim
  always_comb begin
    win_admin = |(fn_onehot & admin_candidate);
    win_fn = FN_W'(fn_index);
    win_class = class_s1[fn_index];
    win_group = GROUP_INDEX_W'(fn_index * GROUPS_PER_FUNC) + GROUP_INDEX_W'(ring_index[fn_index]);
    win_weighted = !win_admin && win_class != CLASS_URGENT;
    win_ok = fn_valid;
    win_gq = '0;
    win_limit = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      win_gq    = win_gq | (fn_onehot[f] ? offer_gq[f] : '0);
      win_limit = win_limit | (fn_onehot[f] ? offer_limit[f] : '0);
    end
  end

  // Issue the grant
  // The first level looks at state from before the previous grant, so a grant is followed by
  // one idle cycle. That keeps the in-flight bits, pools and credits exact at every grant. No
  // grant is issued while a function with work stops, because the winner may be that function.
  assign claim_free = !arb_qctx_claim_valid || qctx_arb_claim_ready;
  assign grant      = win_ok && claim_free && !grant_block && !(|fn_stopping);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_block          <= 1'b0;
      arb_qctx_claim_valid <= 1'b0;
      advance_s1           <= 1'b0;
    end else begin
      grant_block <= grant;
      advance_s1  <= grant && !win_admin;
      if (grant) begin
        arb_qctx_claim_valid <= 1'b1;
      end else if (qctx_arb_claim_ready) begin
        arb_qctx_claim_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      arb_qctx_claim.gq    <= win_gq;
      arb_qctx_claim.limit <= win_limit;
      advance_group_s1     <= win_group;
      advance_class_s1     <= win_class;
      advance_index_s1     <= ring_queue[fn_index];
    end
  end

  // Account for claims, slots and tag pools
  mbo_sq_arb_claim #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_claim (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .grant                     (grant),
      .grant_queues              (grant_queues),
      .offer_admin_fn            (offer_admin_fn),
      .offer_io_fn               (offer_io_fn),
      .admin_limit               (admin_limit_s1),
      .io_limit                  (io_limit_s1),
      .grant_admin               (win_admin),
      .grant_weighted            (win_weighted),
      .grant_fn                  (win_fn),
      .grant_class               (win_class),
      .qctx_arb_claim_done_valid (qctx_arb_claim_done_valid),
      .qctx_arb_claim_done       (qctx_arb_claim_done),
      .fetch_arb_slot_free       (fetch_arb_slot_free),
      .done_admin                (done_admin),
      .done_weighted             (done_weighted),
      .done_fn                   (done_fn),
      .done_class                (done_class),
      .done_unused               (done_unused),
      .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
      .parse_arb_entry_done      (parse_arb_entry_done),
      .parse_all_io_free         (parse_all_io_free),
      .parse_all_admin_free      (parse_all_admin_free),
      .in_flight                 (in_flight),
      .io_slot_credit            (io_slot_credit),
      .admin_slot_credit         (admin_slot_credit),
      .io_promised_now           (io_promised_now),
      .io_unpromised             (io_unpromised),
      .admin_promised_now        (admin_promised_now),
      .admin_unpromised          (admin_unpromised),
      .note_ready                (note_ready),
      .note_valid                (note_valid),
      .note_count                (note_count)
  );

endmodule
