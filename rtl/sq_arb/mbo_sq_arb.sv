// Submission arbiter

module mbo_sq_arb
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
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

    // Fetch slots
    input logic fetch_arb_slot_free,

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
  localparam int GROUP_SIZE = (IOQ_PER_FUNC < 64) ? IOQ_PER_FUNC : 64;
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
  localparam int AB_W = 3;
  localparam int LIMIT_W = 11;
  localparam logic [AB_W-1:0] AB_RESET = AB_W'($clog2(FETCH_MAX_ENTRIES));
  localparam logic [LIMIT_W-1:0] FN_LIMIT_RESET = LIMIT_W'(IO_TAGS);
  localparam logic [2:0] AMS_WRR = 3'd1;
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);
  localparam int NOTE_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam int ENTRY_COUNT_W = $clog2(FETCH_SLOTS * FETCH_MAX_ENTRIES + 1);
  localparam bit SRIOV = NUM_FUNCS > 1;

  // Arbitration settings of a function
  typedef struct packed {
    logic [WEIGHT_W-1:0] high_weight;
    logic [WEIGHT_W-1:0] medium_weight;
    logic [WEIGHT_W-1:0] low_weight;
    logic [AB_W-1:0]     burst;
  } arb_cfg_t;

  localparam arb_cfg_t ARB_CFG_RESET = '{
      high_weight: '0,
      medium_weight: '0,
      low_weight: '0,
      burst: AB_RESET
  };

  // Grant remembered until its claim is done
  typedef struct packed {
    logic            admin;
    logic            weighted;
    logic [FN_W-1:0] fn;
    logic [1:0]      class_id;
  } grant_note_t;

  typedef logic [NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_count_t;
  typedef logic [NUM_FUNCS-1:0][WEIGHTED-1:0][WRR_CREDIT_W-1:0] class_credit_t;

  // Check the build
  if ((1 << QUEUE_W) != IOQ_PER_FUNC) begin : g_bad_ioq_per_func
    $error("IOQ_PER_FUNC must be a power of two");
  end

  // Pools, slots and settings
  logic [NUM_QUEUES-1:0] in_flight;
  logic [CREDIT_W-1:0] fetch_credit;
  logic [TAG_W-1:0] io_promised;
  logic [TAG_W-1:0] io_promised_now;
  logic [TAG_W-1:0] io_unpromised;
  admin_count_t admin_promised;
  admin_count_t admin_promised_now;
  admin_count_t admin_unpromised;
  arb_cfg_t [NUM_FUNCS-1:0] arb_cfg;
  arb_cfg_t [NUM_FUNCS-1:0] arb_active;
  class_credit_t class_credit;
  logic [NUM_FUNCS-1:0][NOTE_COUNT_W-1:0] weighted_pending;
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
  logic [NUM_FUNCS-1:0] admin_req;
  logic [NUM_IO-1:0] io_eligible;
  logic [CLASSES-1:0][NUM_IO-1:0] class_req;
  logic [CLASSES-1:0][NUM_IO-1:0] class_ready;
  logic [NUM_FUNCS-1:0][CLASSES-1:0] class_any;
  logic [NUM_FUNCS-1:0][CLASSES-1:0] class_waiting;
  logic [NUM_FUNCS-1:0] select_valid;
  logic [NUM_FUNCS-1:0][1:0] select_class;
  logic [NUM_FUNCS-1:0] round_end;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] io_limit;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] admin_limit;
  logic [NUM_GROUPS-1:0][CLASSES-1:0] pick_valid;
  logic [NUM_GROUPS-1:0][CLASSES-1:0][GROUP_W-1:0] pick_index;

  // Register between the levels
  logic [NUM_FUNCS-1:0] admin_req_s1;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] admin_limit_s1;
  logic [NUM_GROUPS-1:0] group_valid_s1;
  logic [NUM_GROUPS-1:0] group_work_s1;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_index_s1;
  logic [NUM_FUNCS-1:0][1:0] class_s1;
  logic [NUM_FUNCS-1:0][CLAIM_W-1:0] io_limit_s1;

  // Second level
  logic [NUM_FUNCS-1:0] admin_candidate;
  logic [NUM_FUNCS-1:0] fn_candidate;
  // verilator lint_off UNUSEDSIGNAL
  // The PF build has no function rounds.
  logic [NUM_FUNCS-1:0] fn_work;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_FUNCS-1:0] fn_request;
  logic fn_valid;
  logic [FN_INDEX_W-1:0] fn_index;
  logic [NUM_FUNCS-1:0][RING_W-1:0] ring_index;

  // Grant
  logic [FN_W-1:0] win_fn;
  logic [GQ_W-1:0] win_gq;
  logic [GROUP_INDEX_W-1:0] win_group;
  logic [QUEUE_W-1:0] win_queue;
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
  logic [CLAIM_W-1:0] done_unused;
  grant_note_t grant_note;
  grant_note_t done_note;
  // verilator lint_off UNUSEDSIGNAL
  // The note FIFO flags and count are read by the bound checker only.
  logic note_ready;
  logic note_valid;
  logic [NOTE_COUNT_W-1:0] note_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_FUNCS-1:0] fn_onehot;

  function automatic logic [CLAIM_W-1:0] smaller(input logic [CLAIM_W-1:0] a,
                                                 input logic [CLAIM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [CLAIM_W-1:0] cap(input logic [TAG_W-1:0] value);
    return (value >= TAG_W'(FETCH_MAX_ENTRIES)) ? CLAIM_MAX : CLAIM_W'(value);
  endfunction

  function automatic logic [CLAIM_W-1:0] burst_entries(input logic [AB_W-1:0] burst);
    return (burst >= AB_RESET) ? CLAIM_MAX : CLAIM_W'(1 << burst);
  endfunction

  function automatic logic [WRR_CREDIT_W-1:0] class_weight(
      input logic [WEIGHT_W-1:0] high_weight, input logic [WEIGHT_W-1:0] medium_weight,
      input logic [WEIGHT_W-1:0] low_weight, input int slot);
    logic [WEIGHT_W-1:0] weight;
    unique case (slot)
      0:       weight = high_weight;
      1:       weight = medium_weight;
      default: weight = low_weight;
    endcase
    return WRR_CREDIT_W'(weight) + 1'b1;
  endfunction

  // Decode function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign fn_resetting[f] = ctrl_all_fn_state[f].resetting;
    assign fn_ok[f] = ctrl_all_fn_state[f].ready && !ctrl_all_fn_state[f].quiesce
        && !ctrl_all_fn_state[f].disabling && !ctrl_all_fn_state[f].resetting;
    assign fn_wrr[f] = regs_all_cc[f].ams == AMS_WRR;
    assign admin_promised_now[f] = admin_promised[f] - ADMIN_FREE_W'(parse_arb_entry_done_valid
        && parse_arb_entry_done.admin && parse_arb_entry_done.fn == FN_W'(f));
    assign admin_unpromised[f] = (parse_all_admin_free[f] > admin_promised_now[f])
        ? parse_all_admin_free[f] - admin_promised_now[f] : '0;
  end

  // The free counts already reflect an entry finishing this cycle, so its promise is dropped
  // here too to keep the pools exact.
  assign io_promised_now = io_promised
      - TAG_W'(parse_arb_entry_done_valid && !parse_arb_entry_done.admin);
  assign io_unpromised   = (parse_all_io_free > io_promised_now)
      ? parse_all_io_free - io_promised_now : '0;

  // Gather admin requests
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_req
    localparam int GQ = f * QUEUES_PER_FUNC;
    assign admin_req[f] = qctx_arb_sq_ready[GQ] && !in_flight[GQ] && fn_ok[f]
        && admin_unpromised[f] != '0;
  end

  // Place each I/O SQ by its function's mode and its own class
  // Round robin places every I/O SQ of the function in the urgent vector, which is served
  // without weights.
  // A queue that waits only for tags or for the outstanding limit still holds its class in the
  // round, so class_ready leaves those two out.
  always_comb begin
    class_req   = '0;
    class_ready = '0;
    for (int i = 0; i < NUM_IO; i++) begin
      int         fn;
      int         gq;
      logic       waiting;
      logic [1:0] class_id;
      fn = i >> QUEUE_W;
      gq = fn * QUEUES_PER_FUNC + (i & (IOQ_PER_FUNC - 1)) + 1;
      waiting = qctx_arb_sq_ready[gq] && !in_flight[gq] && fn_ok[fn];
      io_eligible[i] = waiting && fn_below_limit[fn] && io_unpromised != '0;
      class_id = fn_wrr[fn] ? qctx_arb_sq_prio[gq] : CLASS_URGENT;
      class_req[class_id][i] = io_eligible[i];
      class_ready[class_id][i] = waiting;
    end
  end

  // Choose the class of each function
  // Urgent is strict. The weighted classes take turns by priority while they hold credit. A
  // round ends once no class with a request has credit and no weighted claim of the function
  // is in flight, because a short claim gives credit back.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_class
    logic [    WEIGHTED-1:0] has_credit;
    logic [    WEIGHTED-1:0] holds_credit;
    logic [WRR_CREDIT_W-1:0] credit;
    logic [     CLAIM_W-1:0] limit;

    for (genvar c = 0; c < CLASSES; c++) begin : g_any
      assign class_any[f][c] = |class_req[c][f*IOQ_PER_FUNC+:IOQ_PER_FUNC];
      assign class_waiting[f][c] = |class_ready[c][f*IOQ_PER_FUNC+:IOQ_PER_FUNC];
    end

    for (genvar w = 0; w < WEIGHTED; w++) begin : g_credit
      assign has_credit[w]   = class_any[f][w+1] && class_credit[f][w] != '0;
      assign holds_credit[w] = class_waiting[f][w+1] && class_credit[f][w] != '0;
    end

    always_comb begin
      select_valid[f] = 1'b1;
      select_class[f] = CLASS_URGENT;
      credit          = '0;
      if (class_any[f][CLASS_URGENT]) begin
        select_class[f] = CLASS_URGENT;
      end else if (has_credit[0]) begin
        select_class[f] = CLASS_HIGH;
        credit          = class_credit[f][0];
      end else if (has_credit[1]) begin
        select_class[f] = CLASS_MEDIUM;
        credit          = class_credit[f][1];
      end else if (has_credit[2]) begin
        select_class[f] = CLASS_LOW;
        credit          = class_credit[f][2];
      end else begin
        select_valid[f] = 1'b0;
      end
    end

    assign round_end[f] = !(|holds_credit) && weighted_pending[f] == '0;

    // Size the claims of the function
    always_comb begin
      limit = smaller(burst_entries(arb_active[f].burst), cap(io_unpromised));
      limit = smaller(limit, fn_room[f]);
      if (select_class[f] != CLASS_URGENT) begin
        limit = smaller(limit, cap(TAG_W'(credit)));
      end
      io_limit[f] = limit;
      admin_limit[f] =
          smaller(burst_entries(arb_active[f].burst), cap(TAG_W'(admin_unpromised[f])));
    end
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
      // verilator lint_off UNUSEDSIGNAL
      // The one-hot form of the grant is not needed.
      logic [GROUP_SIZE-1:0] onehot;
      // verilator lint_on UNUSEDSIGNAL

      assign advance = advance_s1 && advance_group_s1 == GROUP_INDEX_W'(g)
          && advance_class_s1 == 2'(c);
      assign req = advance ? GROUP_SIZE'(1) << advance_index_s1 : class_req[c][FIRST+:GROUP_SIZE];

      mbo_rr_arb #(
          .N(GROUP_SIZE)
      ) u_pick (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (req),
          .advance    (advance),
          .grant      (onehot),
          .grant_index(pick_index[g][c]),
          .grant_valid(pick_valid[g][c])
      );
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

    assign work = select_valid[FN] && pick_valid[g][select_class[FN]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_s1[g] <= 1'b0;
        group_work_s1[g]  <= 1'b0;
      end else begin
        group_valid_s1[g] <= work && !(advance_s1 && advance_group_s1 == GROUP_INDEX_W'(g)
            && advance_class_s1 == select_class[FN]);
        group_work_s1[g] <= work;
      end
    end

    always_ff @(posedge clk) begin
      group_index_s1[g] <= pick_index[g][select_class[FN]];
    end
  end

  // Offer each function with a waiting admin SQ or I/O group, and pick its group ring
  assign admin_candidate = admin_req_s1 & fn_ok;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_ring
    localparam int FIRST = f * GROUPS_PER_FUNC;

    assign fn_candidate[f] = admin_candidate[f]
        || (|group_valid_s1[FIRST+:GROUPS_PER_FUNC] && fn_ok[f]);
    assign fn_work[f] = admin_candidate[f] || (|group_work_s1[FIRST+:GROUPS_PER_FUNC] && fn_ok[f]);

    if (GROUPS_PER_FUNC > 1) begin : g_multi
      logic [CLASSES-1:0][RING_W-1:0] class_ring;

      for (genvar c = 0; c < CLASSES; c++) begin : g_class
        logic [GROUPS_PER_FUNC-1:0] req;
        logic                       advance;
        // verilator lint_off UNUSEDSIGNAL
        // Only the index of the ring pick is needed.
        logic [GROUPS_PER_FUNC-1:0] onehot;
        logic                       any;
        // verilator lint_on UNUSEDSIGNAL

        assign req = (class_s1[f] == 2'(c)) ? group_valid_s1[FIRST+:GROUPS_PER_FUNC] : '0;
        assign advance = grant && !win_admin && win_fn == FN_W'(f) && win_class == 2'(c);

        mbo_rr_arb #(
            .N(GROUPS_PER_FUNC)
        ) u_ring (
            .clk        (clk),
            .rst_n      (rst_n),
            .req        (req),
            .advance    (advance),
            .grant      (onehot),
            .grant_index(class_ring[c]),
            .grant_valid(any)
        );
      end

      assign ring_index[f] = class_ring[class_s1[f]];
    end else begin : g_single
      assign ring_index[f] = '0;
    end
  end

  // Pick the function
  // A function without a candidate is left out of the request, so it costs no grant slot.
  // Admin and I/O grants both spend the function credit.
  if (SRIOV) begin : g_fn_arb
    logic [NUM_FUNCS-1:0] fn_disabling;

    for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_state
      assign fn_disabling[f] = ctrl_all_fn_state[f].disabling;
    end

    mbo_sq_arb_fn #(
        .NUM_FUNCS(NUM_FUNCS)
    ) u_fn_arb (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .grant                     (grant),
        .grant_fn                  (win_fn),
        .grant_admin               (win_admin),
        .grant_limit               (win_limit),
        .done_valid                (qctx_arb_claim_done_valid),
        .done_fn                   (done_note.fn),
        .done_admin                (done_note.admin),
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
        .fn_candidate              (fn_candidate),
        .fn_work                   (fn_work),
        .fn_request                (fn_request),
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
  end

  mbo_rr_arb #(
      .N(NUM_FUNCS)
  ) u_fn_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fn_request),
      .advance    (grant),
      .grant      (fn_onehot),
      .grant_index(fn_index),
      .grant_valid(fn_valid)
  );

  // Name the winner and its claim
  // The admin SQ of the winning function goes ahead of its I/O SQs.
  always_comb begin
    win_admin = |(fn_onehot & admin_candidate);
    win_fn = FN_W'(fn_index);
    win_class = class_s1[fn_index];
    win_group = GROUP_INDEX_W'(fn_index * GROUPS_PER_FUNC) + GROUP_INDEX_W'(ring_index[fn_index]);
    win_queue = QUEUE_W'({ring_index[fn_index], group_index_s1[win_group]});
    win_weighted = !win_admin && win_class != CLASS_URGENT;
    win_ok = fn_valid;
    if (win_admin) begin
      win_gq    = GQ_W'(fn_index * QUEUES_PER_FUNC);
      win_limit = admin_limit_s1[fn_index];
    end else begin
      win_gq    = GQ_W'(fn_index * QUEUES_PER_FUNC) + GQ_W'(win_queue) + GQ_W'(1);
      win_limit = io_limit_s1[fn_index];
    end
  end

  // Issue the grant
  // The first level looks at state from before the previous grant, so a grant is followed by
  // one idle cycle. That keeps the in-flight bits, pools and credits exact at every grant.
  assign claim_free = !arb_qctx_claim_valid || qctx_arb_claim_ready;
  assign grant      = win_ok && claim_free && !grant_block && fetch_credit != '0;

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
      advance_index_s1     <= group_index_s1[win_group];
    end
  end

  // Keep the settings and weighted credit of each function
  // New settings are taken only when a round ends, never in the middle of one.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_round
    logic granted;
    logic refunded;

    assign granted  = grant && win_weighted && win_fn == FN_W'(f);
    assign refunded = qctx_arb_claim_done_valid && done_note.weighted && done_note.fn == FN_W'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_cfg[f] <= ARB_CFG_RESET;
      end else if (fn_resetting[f]) begin
        arb_cfg[f] <= ARB_CFG_RESET;
      end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_ARB
                   && ctrl_all_cfg_wr.fn == FN_W'(f)) begin
        arb_cfg[f] <= '{
            high_weight: ctrl_all_cfg_wr.data[31:24],
            medium_weight: ctrl_all_cfg_wr.data[23:16],
            low_weight: ctrl_all_cfg_wr.data[15:8],
            burst: ctrl_all_cfg_wr.data[AB_W-1:0]
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_active[f] <= ARB_CFG_RESET;
        for (int w = 0; w < WEIGHTED; w++) begin
          class_credit[f][w] <= WRR_CREDIT_W'(1);
        end
      end else if (fn_resetting[f]) begin
        arb_active[f] <= ARB_CFG_RESET;
        for (int w = 0; w < WEIGHTED; w++) begin
          class_credit[f][w] <= WRR_CREDIT_W'(1);
        end
      end else if (round_end[f] && !granted) begin
        arb_active[f] <= arb_cfg[f];
        for (int w = 0; w < WEIGHTED; w++) begin
          class_credit[f][w] <= class_weight(arb_cfg[f].high_weight, arb_cfg[f].medium_weight,
                                             arb_cfg[f].low_weight, w);
        end
      end else if (granted || refunded) begin
        for (int w = 0; w < WEIGHTED; w++) begin
          class_credit[f][w] <= class_credit[f][w]
              - ((granted && win_class == 2'(w + 1)) ? WRR_CREDIT_W'(win_limit) : '0)
              + ((refunded && done_note.class_id == 2'(w + 1))
                 ? WRR_CREDIT_W'(done_unused) : '0);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weighted_pending[f] <= '0;
      end else if (granted != refunded) begin
        weighted_pending[f] <= granted ? weighted_pending[f] + 1'b1 : weighted_pending[f] - 1'b1;
      end
    end
  end

  // Remember each grant until its claim is done
  assign grant_note = '{
          admin: win_admin,
          weighted: win_weighted,
          fn: win_fn,
          class_id: win_class
      };

  mbo_fifo #(
      .WIDTH($bits(grant_note_t)),
      .DEPTH(FETCH_SLOTS)
  ) u_note_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (note_ready),
      .in_data  (grant_note),
      .out_valid(note_valid),
      .out_ready(qctx_arb_claim_done_valid),
      .out_data (done_note),
      .count    (note_count)
  );

  assign done_unused = qctx_arb_claim_done.limit - qctx_arb_claim_done.count;

  // Mark queues in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (grant || qctx_arb_claim_done_valid) begin
      in_flight <= (in_flight & ~(NUM_QUEUES'(qctx_arb_claim_done_valid) << qctx_arb_claim_done.gq))
          | (NUM_QUEUES'(grant) << win_gq);
    end
  end

  // Count free fetch slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_credit <= CREDIT_W'(FETCH_SLOTS);
    end else if (grant != fetch_arb_slot_free) begin
      fetch_credit <= grant ? fetch_credit - 1'b1 : fetch_credit + 1'b1;
    end
  end

  // Count promised tags per pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_promised <= '0;
    end else begin
      io_promised <= io_promised
          + ((grant && !win_admin) ? TAG_W'(win_limit) : '0)
          - ((qctx_arb_claim_done_valid && !done_note.admin) ? TAG_W'(done_unused) : '0)
          - TAG_W'(parse_arb_entry_done_valid && !parse_arb_entry_done.admin);
    end
  end

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_pool
    logic granted;
    logic finished;
    logic parsed;

    assign granted = grant && win_admin && win_fn == FN_W'(f);
    assign finished = qctx_arb_claim_done_valid && done_note.admin && done_note.fn == FN_W'(f);
    assign parsed = parse_arb_entry_done_valid && parse_arb_entry_done.admin
        && parse_arb_entry_done.fn == FN_W'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_promised[f] <= '0;
      end else begin
        admin_promised[f] <= admin_promised[f]
            + (granted ? ADMIN_FREE_W'(win_limit) : '0)
            - (finished ? ADMIN_FREE_W'(done_unused) : '0)
            - ADMIN_FREE_W'(parsed);
      end
    end
  end

endmodule
