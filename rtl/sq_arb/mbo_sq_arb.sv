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
    // Entries past NUM_FUNCS are unused, and tag frees are for the function stage.
    input logic            [MAX_FUNCS-1:0][6:0] parse_all_admin_free,
    input logic                                 cpl_arb_tag_free_valid,
    input mbo_tag_free_t                        cpl_arb_tag_free,
    // verilator lint_on UNUSEDSIGNAL

    // Controller and register state
    // verilator lint_off UNUSEDSIGNAL
    // Only AMS, the function flags and the CFG_ARB fields are read here.
    input mbo_cc_t       [MAX_FUNCS-1:0] regs_all_cc,
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic                          ctrl_all_cfg_wr_valid,
    input mbo_cfg_wr_t                   ctrl_all_cfg_wr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int NUM_IO = NUM_FUNCS * IOQ_PER_FUNC;
  localparam int IO_INDEX_W = $clog2(NUM_IO);
  localparam int FN_SHIFT = $clog2(IOQ_PER_FUNC);
  localparam int GROUP_SIZE = 64;
  localparam int GROUP_W = $clog2(GROUP_SIZE);
  localparam int NUM_GROUPS = (NUM_IO + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int ADMIN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int CLASSES = 4;
  localparam int CREDIT_W = $clog2(FETCH_SLOTS + 1);
  localparam int ADMIN_FREE_W = 7;
  localparam int WEIGHT_W = 8;
  localparam int WRR_CREDIT_W = WEIGHT_W + 1;
  localparam int ROUND_W = 2;
  localparam int AB_W = 3;
  localparam logic [AB_W-1:0] AB_RESET = AB_W'($clog2(FETCH_MAX_ENTRIES));
  localparam logic [2:0] AMS_WRR = 3'd1;
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);
  localparam int NOTE_COUNT_W = $clog2(FETCH_SLOTS + 1);

  // Arbitration settings of a function
  typedef struct packed {
    logic [WEIGHT_W-1:0] high_weight;
    logic [WEIGHT_W-1:0] medium_weight;
    logic [WEIGHT_W-1:0] low_weight;
    logic [AB_W-1:0]     burst;
  } arb_cfg_t;

  // Grant remembered until its claim is done
  typedef struct packed {
    logic               weighted;
    logic [ROUND_W-1:0] round;
  } grant_note_t;

  // Check the build
  if ((1 << FN_SHIFT) != IOQ_PER_FUNC) begin : g_bad_ioq_per_func
    $error("IOQ_PER_FUNC must be a power of two");
  end

  typedef logic [NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_count_t;
  typedef logic [CLASSES-1:0][NUM_GROUPS-1:0][GROUP_W-1:0] io_pointer_t;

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
  logic [NUM_FUNCS-1:0] fn_ok;
  logic [NUM_FUNCS-1:0] fn_wrr;

  // Requests and pointers
  logic [NUM_FUNCS-1:0] admin_req;
  logic [CLASSES-1:0][NUM_IO-1:0] class_req;
  logic [CLASSES-1:0] class_any;
  logic [ADMIN_INDEX_W-1:0] admin_pointer;
  logic [CLASSES-1:0][GROUP_INDEX_W-1:0] group_pointer;
  io_pointer_t io_pointer;
  logic [1:0] wrr_class;
  logic [WRR_CREDIT_W-1:0] wrr_credit;
  logic [WRR_CREDIT_W-1:0] wrr_reserved;
  logic [WRR_CREDIT_W-1:0] wrr_available;
  logic [ROUND_W-1:0] wrr_round;
  logic wrr_done;

  // First level
  logic select_class_valid;
  logic [1:0] select_class;
  logic select_switch;
  logic [NUM_IO-1:0] select_req;
  logic admin_pick_valid;
  logic [ADMIN_INDEX_W-1:0] admin_pick;
  logic [NUM_GROUPS-1:0] group_pick_valid;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_pick;

  // Second level
  logic admin_valid_s2;
  logic [ADMIN_INDEX_W-1:0] admin_fn_s2;
  logic io_valid_s2;
  logic [1:0] io_class_s2;
  logic io_switch_s2;
  logic [NUM_GROUPS-1:0] group_valid_s2;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_index_s2;
  logic io_win_valid;
  logic [GROUP_INDEX_W-1:0] io_win_group;
  logic [IO_INDEX_W-1:0] io_win;

  // Grant
  logic [FN_W-1:0] win_fn;
  logic [GQ_W-1:0] win_gq;
  logic win_admin;
  logic win_weighted;
  logic win_ok;
  logic [CLAIM_W-1:0] win_limit;
  logic [WRR_CREDIT_W-1:0] win_class_credit;
  logic grant;
  logic grant_block;
  logic claim_free;

  // Claim results
  logic done_admin;
  logic [FN_W-1:0] done_fn;
  logic [CLAIM_W-1:0] done_unused;
  grant_note_t grant_note;
  grant_note_t done_note;
  // verilator lint_off UNUSEDSIGNAL
  // The note FIFO flags and count are read by the bound checker only.
  logic note_ready;
  logic note_valid;
  logic [NOTE_COUNT_W-1:0] note_count;
  // verilator lint_on UNUSEDSIGNAL

  // Take the lowest request at or after the pointer, else the lowest
  function automatic logic [GROUP_W:0] pick_group(input logic [GROUP_SIZE-1:0] req,
                                                  input logic [GROUP_W-1:0] pointer);
    logic [GROUP_W:0] first;
    logic [GROUP_W:0] after;
    first = '0;
    after = '0;
    for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
      if (req[i]) begin
        first = {1'b1, GROUP_W'(i)};
        if (GROUP_W'(i) >= pointer) begin
          after = {1'b1, GROUP_W'(i)};
        end
      end
    end
    return after[GROUP_W] ? after : first;
  endfunction

  function automatic logic [ADMIN_INDEX_W:0] pick_admin(input logic [NUM_FUNCS-1:0] req,
                                                        input logic [ADMIN_INDEX_W-1:0] pointer);
    logic [ADMIN_INDEX_W:0] first;
    logic [ADMIN_INDEX_W:0] after;
    first = '0;
    after = '0;
    for (int i = NUM_FUNCS - 1; i >= 0; i--) begin
      if (req[i]) begin
        first = {1'b1, ADMIN_INDEX_W'(i)};
        if (ADMIN_INDEX_W'(i) >= pointer) begin
          after = {1'b1, ADMIN_INDEX_W'(i)};
        end
      end
    end
    return after[ADMIN_INDEX_W] ? after : first;
  endfunction

  function automatic logic [GROUP_INDEX_W:0] pick_ring(input logic [NUM_GROUPS-1:0] req,
                                                       input logic [GROUP_INDEX_W-1:0] pointer);
    logic [GROUP_INDEX_W:0] first;
    logic [GROUP_INDEX_W:0] after;
    first = '0;
    after = '0;
    for (int i = NUM_GROUPS - 1; i >= 0; i--) begin
      if (req[i]) begin
        first = {1'b1, GROUP_INDEX_W'(i)};
        if (GROUP_INDEX_W'(i) >= pointer) begin
          after = {1'b1, GROUP_INDEX_W'(i)};
        end
      end
    end
    return after[GROUP_INDEX_W] ? after : first;
  endfunction

  function automatic logic [FN_W-1:0] io_function(input logic [IO_INDEX_W-1:0] io);
    logic [IO_INDEX_W+FN_W-1:0] wide;
    wide = (IO_INDEX_W + FN_W)'(io);
    return FN_W'(wide >> FN_SHIFT);
  endfunction

  function automatic logic [GQ_W-1:0] io_queue(input logic [IO_INDEX_W-1:0] io);
    logic [FN_W-1:0] fn;
    fn = io_function(io);
    return GQ_W'(fn * QUEUES_PER_FUNC) + GQ_W'(io[FN_SHIFT-1:0]) + GQ_W'(1);
  endfunction

  function automatic logic [CLAIM_W-1:0] smaller(input logic [CLAIM_W-1:0] a,
                                                 input logic [CLAIM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [CLAIM_W-1:0] cap(input logic [TAG_W-1:0] value);
    return (value >= TAG_W'(FETCH_MAX_ENTRIES)) ? CLAIM_MAX : CLAIM_W'(value);
  endfunction

  // Decode function state and settings
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign fn_ok[f]  = ctrl_all_fn_state[f].ready && !ctrl_all_fn_state[f].quiesce
        && !ctrl_all_fn_state[f].disabling;
    assign fn_wrr[f] = regs_all_cc[f].ams == AMS_WRR;
    assign admin_promised_now[f] = admin_promised[f] - ADMIN_FREE_W'(parse_arb_entry_done_valid
        && parse_arb_entry_done.admin && parse_arb_entry_done.fn == FN_W'(f));
    assign admin_unpromised[f] = (parse_all_admin_free[f] > admin_promised_now[f])
        ? parse_all_admin_free[f] - admin_promised_now[f] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_cfg[f] <= '{high_weight: '0, medium_weight: '0, low_weight: '0, burst: AB_RESET};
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
  end

  // The free counts already reflect an entry finishing this cycle, so its promise is dropped
  // here too to keep the pools exact.
  assign io_promised_now = io_promised
      - TAG_W'(parse_arb_entry_done_valid && !parse_arb_entry_done.admin);
  assign io_unpromised   = (parse_all_io_free > io_promised_now)
      ? parse_all_io_free - io_promised_now : '0;

  // Sort the requests by class
  // Round robin places every I/O SQ of the function in the urgent vector, which is served
  // without weights.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_req
    localparam int GQ = f * QUEUES_PER_FUNC;
    assign admin_req[f] = qctx_arb_sq_ready[GQ] && !in_flight[GQ] && fn_ok[f]
        && admin_unpromised[f] != '0;
  end

  // Place each I/O SQ by its function's mode and its own class
  always_comb begin
    class_req = '0;
    for (int i = 0; i < NUM_IO; i++) begin
      int         fn;
      int         gq;
      logic       eligible;
      logic [1:0] class_id;
      fn = i >> FN_SHIFT;
      gq = fn * QUEUES_PER_FUNC + (i & (IOQ_PER_FUNC - 1)) + 1;
      eligible = qctx_arb_sq_ready[gq] && !in_flight[gq] && fn_ok[fn] && io_unpromised != '0;
      class_id = fn_wrr[fn] ? qctx_arb_sq_prio[gq] : CLASS_URGENT;
      class_req[class_id][i] = eligible;
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_any
    assign class_any[c] = |class_req[c];
  end

  // Choose the class
  // Urgent is strict. High, medium and low share by weight, counted in fetched commands. A
  // class whose credit is all promised to claims in flight waits for their results, because
  // a short claim gives credit back, and a class with no credit left hands over to the next
  // class with requests, which reloads.
  assign wrr_available = wrr_credit - wrr_reserved;

  always_comb begin
    logic [1:0] candidate;
    candidate          = wrr_class;
    select_class_valid = 1'b1;
    select_class       = CLASS_URGENT;
    select_switch      = 1'b0;
    if (class_any[CLASS_URGENT]) begin
      select_class = CLASS_URGENT;
    end else if (class_any[wrr_class] && wrr_available != '0) begin
      select_class = wrr_class;
    end else if (class_any[wrr_class] && wrr_reserved != '0) begin
      select_class_valid = 1'b0;
    end else begin
      select_class_valid = 1'b0;
      for (int step = 0; step < CLASSES - 1; step++) begin
        candidate = (candidate == CLASS_LOW) ? CLASS_HIGH : candidate + 1'b1;
        if (!select_class_valid && class_any[candidate]) begin
          select_class_valid = 1'b1;
          select_class       = candidate;
          select_switch      = 1'b1;
        end
      end
    end
  end

  assign select_req = class_req[select_class];

  // Pick inside each group
  always_comb begin
    logic [ADMIN_INDEX_W:0] admin_result;
    admin_result     = pick_admin(admin_req, admin_pointer);
    admin_pick_valid = admin_result[ADMIN_INDEX_W];
    admin_pick       = admin_result[ADMIN_INDEX_W-1:0];
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_SIZE;
    localparam int SIZE = (NUM_IO - FIRST < GROUP_SIZE) ? NUM_IO - FIRST : GROUP_SIZE;
    logic [GROUP_SIZE-1:0] req;
    logic [     GROUP_W:0] result;

    assign req                 = GROUP_SIZE'(select_req[FIRST+:SIZE]);
    assign result              = pick_group(req, io_pointer[select_class][g]);
    assign group_pick_valid[g] = result[GROUP_W] && select_class_valid;
    assign group_pick[g]       = result[GROUP_W-1:0];
  end

  // Register between the levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_valid_s2 <= 1'b0;
      io_valid_s2    <= 1'b0;
      group_valid_s2 <= '0;
    end else begin
      admin_valid_s2 <= admin_pick_valid;
      io_valid_s2    <= |group_pick_valid;
      group_valid_s2 <= group_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    admin_fn_s2    <= admin_pick;
    io_class_s2    <= select_class;
    io_switch_s2   <= select_switch;
    group_index_s2 <= group_pick;
  end

  // Pick the group
  // A ready I/O SQ is granted within NUM_IO - 1 grants to other I/O SQs (127 PF, 255 SR-IOV),
  // because each group pointer and the group ring both move past every grant.
  always_comb begin
    logic [GROUP_INDEX_W:0] result;
    result       = pick_ring(group_valid_s2, group_pointer[io_class_s2]);
    io_win_valid = io_valid_s2 && result[GROUP_INDEX_W];
    io_win_group = result[GROUP_INDEX_W-1:0];
    io_win       = IO_INDEX_W'({io_win_group, group_index_s2[io_win_group]});
  end

  // Size the winner's claim
  always_comb begin
    logic     [CLAIM_W-1:0] burst_limit;
    arb_cfg_t               cfg;
    win_admin    = admin_valid_s2;
    win_fn       = admin_valid_s2 ? FN_W'(admin_fn_s2) : io_function(io_win);
    win_gq       = admin_valid_s2 ? GQ_W'(admin_fn_s2 * QUEUES_PER_FUNC) : io_queue(io_win);
    win_weighted = !admin_valid_s2 && io_class_s2 != CLASS_URGENT;
    cfg          = arb_cfg[ADMIN_INDEX_W'(win_fn)];

    unique case (io_class_s2)
      CLASS_HIGH:   win_class_credit = WRR_CREDIT_W'(cfg.high_weight) + 1'b1;
      CLASS_MEDIUM: win_class_credit = WRR_CREDIT_W'(cfg.medium_weight) + 1'b1;
      default:      win_class_credit = WRR_CREDIT_W'(cfg.low_weight) + 1'b1;
    endcase
    if (!io_switch_s2) begin
      win_class_credit = wrr_available;
    end

    burst_limit = (cfg.burst >= AB_RESET) ? CLAIM_MAX : CLAIM_W'(1 << cfg.burst);
    if (win_admin) begin
      win_limit = smaller(burst_limit, cap(TAG_W'(admin_unpromised[ADMIN_INDEX_W'(win_fn)])));
      win_ok    = fn_ok[ADMIN_INDEX_W'(win_fn)] && admin_unpromised[ADMIN_INDEX_W'(win_fn)] != '0;
    end else begin
      win_limit = smaller(burst_limit, cap(io_unpromised));
      if (win_weighted) begin
        win_limit = smaller(win_limit, cap(TAG_W'(win_class_credit)));
      end
      win_ok = io_win_valid && fn_ok[ADMIN_INDEX_W'(win_fn)] && io_unpromised != '0
          && (!win_weighted || win_class_credit != '0);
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
    end else begin
      grant_block <= grant;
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
    end
  end

  // Advance the round-robin pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_pointer <= '0;
      group_pointer <= '0;
      io_pointer    <= '0;
    end else if (grant && win_admin) begin
      admin_pointer <= admin_fn_s2 + 1'b1;
    end else if (grant) begin
      group_pointer[io_class_s2]            <= io_win_group + 1'b1;
      io_pointer[io_class_s2][io_win_group] <= group_index_s2[io_win_group] + 1'b1;
    end
  end

  // Track the weighted credit
  // A claim done is charged only to the round that granted it.
  assign wrr_done = qctx_arb_claim_done_valid && done_note.weighted && done_note.round == wrr_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_class    <= CLASS_HIGH;
      wrr_credit   <= '0;
      wrr_reserved <= '0;
      wrr_round    <= '0;
    end else if (grant && win_weighted && io_switch_s2) begin
      wrr_class    <= io_class_s2;
      wrr_credit   <= win_class_credit;
      wrr_reserved <= WRR_CREDIT_W'(win_limit);
      wrr_round    <= wrr_round + 1'b1;
    end else begin
      wrr_credit <= wrr_credit - (wrr_done ? WRR_CREDIT_W'(qctx_arb_claim_done.count) : '0);
      wrr_reserved <= wrr_reserved
          + ((grant && win_weighted) ? WRR_CREDIT_W'(win_limit) : '0)
          - (wrr_done ? WRR_CREDIT_W'(qctx_arb_claim_done.limit) : '0);
    end
  end

  // Remember each grant until its claim is done
  // At most two grants follow a claim before its result returns, so two round bits cannot alias.
  assign grant_note = '{
          weighted: win_weighted,
          round: (win_weighted && io_switch_s2) ? wrr_round + 1'b1 : wrr_round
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

  // Find the pool of a finished claim
  always_comb begin
    done_admin = 1'b0;
    done_fn    = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (qctx_arb_claim_done.gq == GQ_W'(f * QUEUES_PER_FUNC)) begin
        done_admin = 1'b1;
        done_fn    = FN_W'(f);
      end
    end
    done_unused = qctx_arb_claim_done.limit - qctx_arb_claim_done.count;
  end

  // Count promised tags per pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_promised <= '0;
    end else begin
      io_promised <= io_promised
          + ((grant && !win_admin) ? TAG_W'(win_limit) : '0)
          - ((qctx_arb_claim_done_valid && !done_admin) ? TAG_W'(done_unused) : '0)
          - TAG_W'(parse_arb_entry_done_valid && !parse_arb_entry_done.admin);
    end
  end

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_pool
    logic granted;
    logic finished;
    logic parsed;

    assign granted = grant && win_admin && win_fn == FN_W'(f);
    assign finished = qctx_arb_claim_done_valid && done_admin && done_fn == FN_W'(f);
    assign parsed   = parse_arb_entry_done_valid && parse_arb_entry_done.admin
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
