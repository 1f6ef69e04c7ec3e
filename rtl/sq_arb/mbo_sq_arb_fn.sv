// Function arbitration of the submission arbiter

module mbo_sq_arb_fn
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS     = SRIOV_FUNCS,
    localparam int LIMIT_W       = 11,
    localparam int ENTRY_COUNT_W = $clog2(FETCH_SLOTS * FETCH_MAX_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Grant and claim results
    input logic                 grant,
    input logic [NUM_FUNCS-1:0] grant_onehot,
    input logic                 grant_admin,
    input logic [  CLAIM_W-1:0] grant_limit,
    input logic                 done_valid,
    input logic [     FN_W-1:0] done_fn,
    input logic                 done_admin,
    input logic [  CLAIM_W-1:0] done_unused,

    // Entries and tag frees
    input logic            parse_arb_entry_done_valid,
    input mbo_entry_done_t parse_arb_entry_done,
    input logic            parse_arb_free_stale,
    input logic            cpl_arb_tag_free_valid,
    input mbo_tag_free_t   cpl_arb_tag_free,

    // Function state and settings
    input logic        [NUM_FUNCS-1:0] fn_resetting,
    input logic        [NUM_FUNCS-1:0] fn_disabling,
    input logic                        ctrl_all_cfg_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the target, function and data fields are read here.
    input mbo_cfg_wr_t                 ctrl_all_cfg_wr,
    // verilator lint_on UNUSEDSIGNAL

    // Admin waits and the admin class downstream
    input  logic [NUM_FUNCS-1:0] admin_wait,
    input  logic                 admin_slots_full,
    input  logic                 fetch_admin_held,
    output logic [NUM_FUNCS-1:0] fn_io_hold,
    output logic                 admin_list_force,

    // Candidates and the function request
    input  logic [NUM_FUNCS-1:0]                    fn_candidate,
    input  logic [NUM_FUNCS-1:0]                    fn_work,
    input  logic [NUM_FUNCS-1:0]                    fn_first,
    output logic [NUM_FUNCS-1:0]                    fn_request,
    output logic                                    fn_first_go,
    output logic [NUM_FUNCS-1:0]                    fn_below_limit,
    output logic [NUM_FUNCS-1:0][      CLAIM_W-1:0] fn_room,
    output logic [NUM_FUNCS-1:0][      LIMIT_W-1:0] fn_outstanding,
    output logic [NUM_FUNCS-1:0][      LIMIT_W-1:0] fn_limit,
    output logic [NUM_FUNCS-1:0]                    fn_underflow,
    output logic [NUM_FUNCS-1:0][ENTRY_COUNT_W-1:0] fn_entries
);

  localparam int WEIGHT_W = 8;
  localparam int WRR_CREDIT_W = WEIGHT_W + 1;
  localparam int NOTE_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam logic [LIMIT_W-1:0] FN_LIMIT_RESET = LIMIT_W'(IO_TAGS);
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);
  localparam int SUM_W = $clog2(NUM_FUNCS * (1 << WEIGHT_W) + 1);
  localparam int SUM_GROUP = (NUM_FUNCS >= 4) ? 4 : NUM_FUNCS;
  localparam int SUM_GROUPS = NUM_FUNCS / SUM_GROUP;
  localparam int HELD_CYCLES = 64;
  localparam int HELD_W = $clog2(HELD_CYCLES + 1);

  // Function arbitration settings
  typedef struct packed {
    logic [LIMIT_W-1:0]  limit;
    logic [WEIGHT_W-1:0] weight;
  } fn_cfg_t;

  localparam fn_cfg_t FN_CFG_RESET = '{limit: FN_LIMIT_RESET, weight: '0};

  function automatic logic [CLAIM_W-1:0] cap(input logic [TAG_W-1:0] value);
    return (value >= TAG_W'(FETCH_MAX_ENTRIES)) ? CLAIM_MAX : CLAIM_W'(value);
  endfunction

  fn_cfg_t [NUM_FUNCS-1:0] fn_cfg;
  logic [NUM_FUNCS-1:0][WRR_CREDIT_W-1:0] fn_credit;
  logic [NUM_FUNCS-1:0][NOTE_COUNT_W-1:0] fn_pending;
  logic [NUM_FUNCS-1:0] has_credit;
  logic fn_new_round;
  logic grant_s1;
  logic grant_admin_s1;
  logic new_round_s1;
  logic [NUM_FUNCS-1:0] granted_fn_s1;
  logic [CLAIM_W-1:0] grant_limit_s1;
  logic [NUM_FUNCS-1:0] resetting_s1;
  logic tag_free_s1;
  logic tag_free_s2;
  logic [FN_W-1:0] tag_free_fn_s1;
  logic [FN_W-1:0] tag_free_fn_s2;

  // Admin wait counts
  logic [SUM_GROUPS-1:0][SUM_W-1:0] weight_part;
  logic [SUM_GROUPS-1:0][SUM_W-1:0] part_next;
  logic [SUM_W-1:0] weight_sum;
  logic [SUM_W-1:0] sum_next;
  logic [NUM_FUNCS-1:0][SUM_W-1:0] wait_limit;
  logic [NUM_FUNCS-1:0][SUM_W-1:0] wait_count;
  logic [NUM_FUNCS-1:0] wait_over;
  logic [HELD_W-1:0] held_run;
  logic admin_held;

  // Register each grant for the credit and count updates
  // The updates land a cycle after the grant, which the next grant never precedes because a
  // grant is followed by an idle cycle. The room below the limit adds the registered claim, so
  // the limit stays exact. The granted function is kept one-hot, because its encoded index is
  // built from constants and synthesis would take the register for a state machine.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1      <= 1'b0;
      granted_fn_s1 <= '0;
    end else begin
      grant_s1      <= grant;
      granted_fn_s1 <= grant ? grant_onehot : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      grant_admin_s1 <= grant_admin;
      grant_limit_s1 <= grant_limit;
      new_round_s1   <= fn_new_round;
      resetting_s1   <= fn_resetting;
    end
  end

  // Delay each I/O tag free until the parser has read its stale mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_s1 <= 1'b0;
      tag_free_s2 <= 1'b0;
    end else begin
      tag_free_s1 <= cpl_arb_tag_free_valid && cpl_arb_tag_free.tag < TAG_W'(IO_TAGS);
      tag_free_s2 <= tag_free_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_arb_tag_free_valid) begin
      tag_free_fn_s1 <= cpl_arb_tag_free.fn;
    end
    if (tag_free_s1) begin
      tag_free_fn_s2 <= tag_free_fn_s1;
    end
  end

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    logic                     free_here;
    logic                     entry_here;
    logic                     untagged_here;
    logic                     finished;
    logic                     applied;
    logic                     granted_s1;
    logic                     claimed_s1;
    logic [      LIMIT_W+1:0] seen;
    logic [      LIMIT_W-1:0] room;
    logic [      LIMIT_W+1:0] next;
    logic [ENTRY_COUNT_W-1:0] entries_next;

    // A function whose SQs all wait on their own claims still holds its credit, because
    // ending the round there would reload every function and flatten the weights.
    assign has_credit[f] = (fn_work[f] || fn_pending[f] != '0) && fn_credit[f] != '0;

    // Count claims in flight
    assign granted_s1 = granted_fn_s1[f];
    assign finished = done_valid && done_fn == FN_W'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_pending[f] <= '0;
      end else if (granted_s1 != finished) begin
        fn_pending[f] <= granted_s1 ? fn_pending[f] + 1'b1 : fn_pending[f] - 1'b1;
      end
    end

    // Load the function settings
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_cfg[f] <= FN_CFG_RESET;
      end else if (fn_resetting[f]) begin
        fn_cfg[f] <= FN_CFG_RESET;
      end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_FN_ARB
                   && ctrl_all_cfg_wr.fn == FN_W'(f)) begin
        fn_cfg[f] <= '{
            limit: ctrl_all_cfg_wr.data[16+:LIMIT_W],
            weight: ctrl_all_cfg_wr.data[WEIGHT_W-1:0]
        };
      end
    end

    // Spend and reload the grant credit
    // A function that was resetting at the grant keeps its reset credit, as it would have if
    // the update had landed in the cycle of the grant.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_credit[f] <= WRR_CREDIT_W'(1);
      end else if (fn_resetting[f]) begin
        fn_credit[f] <= WRR_CREDIT_W'(1);
      end else if (grant_s1 && !resetting_s1[f]) begin
        if (new_round_s1) begin
          fn_credit[f] <= WRR_CREDIT_W'(fn_cfg[f].weight) + 1'b1 - WRR_CREDIT_W'(granted_s1);
        end else if (granted_s1) begin
          fn_credit[f] <= fn_credit[f] - 1'b1;
        end
      end
    end

    // Count I/O entries claimed and not yet parsed
    assign claimed_s1 = granted_s1 && !grant_admin_s1;
    assign applied = finished && !done_admin;
    assign entry_here = parse_arb_entry_done_valid && !parse_arb_entry_done.admin
        && parse_arb_entry_done.fn == FN_W'(f);
    assign entries_next = fn_entries[f]
        + (claimed_s1 ? ENTRY_COUNT_W'(grant_limit_s1) : '0)
        - (applied ? ENTRY_COUNT_W'(done_unused) : '0)
        - ENTRY_COUNT_W'(entry_here);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_entries[f] <= '0;
      end else if (claimed_s1 || applied || entry_here) begin
        fn_entries[f] <= entries_next;
      end
    end

    // Count outstanding I/O commands
    // An entry leaves the count when the parser discards it without a tag, or when its tag is
    // freed. While the function is disabling the count holds only its entries still to be
    // parsed, because the parser frees the tags it still owns there itself, and those entries
    // can reach the parser after the next enable. A tag that was still out carries the stale
    // mark until it is freed, so its free is not taken off the count of the next enable.
    assign untagged_here = entry_here && !parse_arb_entry_done.took_tag;
    assign free_here = tag_free_s2 && !parse_arb_free_stale && tag_free_fn_s2 == FN_W'(f);
    assign seen = (LIMIT_W + 2)'(fn_outstanding[f])
        + (claimed_s1 ? (LIMIT_W + 2)'(grant_limit_s1) : '0);
    assign next = seen - (applied ? (LIMIT_W + 2)'(done_unused) : '0)
        - (LIMIT_W + 2)'(free_here) - (LIMIT_W + 2)'(untagged_here);

    // Flag a count that went below zero, a cycle late
    // The flag only feeds the bound checker, so it is taken from a flop to keep the count's
    // adder off any path to an output.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_underflow[f] <= 1'b0;
      end else begin
        fn_underflow[f] <= next[LIMIT_W+1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_outstanding[f] <= '0;
      end else if (fn_disabling[f] || fn_resetting[f]) begin
        fn_outstanding[f] <= LIMIT_W'(entries_next);
      end else begin
        fn_outstanding[f] <= next[LIMIT_W-1:0];
      end
    end

    // Find the room below the limit
    assign fn_limit[f] = fn_cfg[f].limit;
    assign fn_below_limit[f] = seen[LIMIT_W-1:0] < fn_limit[f];
    assign room = fn_limit[f] - seen[LIMIT_W-1:0];
    assign fn_room[f] = fn_below_limit[f] ? cap(TAG_W'(room)) : '0;
  end

  // A round ends when no function with grantable work or a claim in flight has credit. A
  // function whose group is masked for the cycle after its grant still counts as having work.
  assign fn_new_round = !(|has_credit);

  // Request the first function alone while it has credit or a round starts
  // The first function is the head of the admin wait list, a candidate with grantable work. Once
  // its credit is spent the others take their turns, and the next round serves it first.
  assign fn_first_go = |(fn_first & has_credit) || (fn_new_round && |fn_first);
  assign fn_request  = fn_first_go ? fn_first
      : fn_new_round ? fn_candidate : fn_candidate & has_credit;

  // Sum weight + 1 over the functions
  // The sum is built over two registered stages and the limits over a third, so a new weight
  // reaches the limits three cycles after it is written.
  always_comb begin
    part_next = '0;
    for (int g = 0; g < SUM_GROUPS; g++) begin
      part_next[g] = SUM_W'(SUM_GROUP);
      for (int i = 0; i < SUM_GROUP; i++) begin
        part_next[g] = part_next[g] + SUM_W'(fn_cfg[g*SUM_GROUP+i].weight);
      end
    end
    sum_next = '0;
    for (int g = 0; g < SUM_GROUPS; g++) sum_next = sum_next + weight_part[g];
  end

  // Set each limit below the bound S - (weight + 1) + NUM_FUNCS - 1
  // It leaves room for one admin grant to each other function, which can be listed ahead of the
  // waiting SQ, for the grant that passes while the count is late, and for one spare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_part <= '0;
      weight_sum  <= '0;
      wait_limit  <= '0;
    end else begin
      weight_part <= part_next;
      weight_sum  <= sum_next;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        wait_limit[f] <= (weight_sum - SUM_W'(fn_cfg[f].weight) > SUM_W'(3))
            ? weight_sum - SUM_W'(fn_cfg[f].weight) - SUM_W'(3) : '0;
      end
    end
  end

  // Find the admin class held downstream
  // A held class counts only after a run of cycles, because the parser fills its admin queue
  // for a few cycles in normal operation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_run   <= '0;
      admin_held <= 1'b0;
    end else begin
      if (!fetch_admin_held) begin
        held_run <= '0;
      end else if (held_run != HELD_W'(HELD_CYCLES)) begin
        held_run <= held_run + 1'b1;
      end
      admin_held <= admin_slots_full && held_run == HELD_W'(HELD_CYCLES);
    end
  end

  // Count the grants to other functions during each admin wait
  // The count sees each grant two cycles late, so the hold leaves one more grant through.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count[f] <= '0;
      end else if (!admin_wait[f]) begin
        wait_count[f] <= '0;
      end else if (grant_s1 && !granted_fn_s1[f] && wait_count[f] != '1) begin
        wait_count[f] <= wait_count[f] + 1'b1;
      end
    end

    assign wait_over[f] = admin_wait[f] && wait_count[f] >= wait_limit[f] && !admin_held;
  end

  // Hold the other functions' I/O while a count is over its limit
  // The admin SQs are sent through the wait list from the same cycle, as the turn register there
  // takes the flag a cycle ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_io_hold <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        fn_io_hold[f] <= |(wait_over & ~(NUM_FUNCS'(1) << f));
      end
    end
  end

  assign admin_list_force = |wait_over;

endmodule
