// Completion engine CQ pick

module mbo_cpl_cq_pick
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int CQ_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // List state
    input logic [NUM_QUEUES-1:0] list_pick_nonempty,
    input logic [NUM_QUEUES-1:0] list_pick_dropping,
    input logic                  list_pick_pop_done_valid,
    input logic [      CQ_W-1:0] list_pick_pop_done_cq,

    // Post results and head commits
    input logic            post_pick_credit,
    input logic            post_pick_full_valid,
    input logic [CQ_W-1:0] post_pick_full_cq,
    input logic            qctx_cpl_cq_head_valid,
    input logic [GQ_W-1:0] qctx_cpl_cq_head_gq,
    input logic            qctx_cpl_cq_deleted_valid,
    input logic [GQ_W-1:0] qctx_cpl_cq_deleted_gq,

    // Registered pick
    output logic                 pick_post_valid_s1,
    output logic [     CQ_W-1:0] pick_post_cq_s1,
    output logic [MAX_FUNCS-1:0] pick_all_fn_list_active
);

  localparam int GROUP_CQS = 32;
  localparam int MEMBER_W = $clog2(GROUP_CQS);
  localparam int GROUPS = (NUM_QUEUES + GROUP_CQS - 1) / GROUP_CQS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [NUM_QUEUES-1:0] list_nonempty;
  logic [NUM_QUEUES-1:0] cq_dropping;
  logic [NUM_QUEUES-1:0] cq_busy;
  logic [NUM_QUEUES-1:0] cq_blocked;
  logic [NUM_QUEUES-1:0] cq_kick;
  logic [NUM_QUEUES-1:0] cq_disabling;
  logic [NUM_QUEUES-1:0] eligible;
  logic [ GROUP_CQS-1:0] group_eligible    [GROUPS];
  logic [ GROUP_CQS-1:0] group_member_grant[GROUPS];
  logic [  MEMBER_W-1:0] group_member_index[GROUPS];
  logic [    GROUPS-1:0] group_any;
  logic [    GROUPS-1:0] group_grant;
  logic [   GROUP_W-1:0] group_index;
  logic                  group_found;
  logic                  group_load;
  logic                  group_valid_q;
  logic [   GROUP_W-1:0] group_q;
  logic [    GROUPS-1:0] group_select_q;
  logic [ GROUP_CQS-1:0] member_eligible;
  logic [ GROUP_CQS-1:0] member_grant;
  logic [  MEMBER_W-1:0] member_index;
  logic [NUM_QUEUES-1:0] pick_select;
  logic                  pick_any;
  logic [      CQ_W-1:0] pick_cq;
  logic                  pick;
  logic                  post_credit;
  logic [ NUM_FUNCS-1:0] fn_moving;
  logic [ NUM_FUNCS-1:0] fn_kicked;

  assign list_nonempty = list_pick_nonempty;
  assign cq_dropping   = list_pick_dropping;
  assign post_credit   = post_pick_credit;

  // Decode the function of every CQ
  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_cq_state
    assign cq_disabling[c] = ctrl_all_fn_state[c/QUEUES_PER_FUNC].disabling;
  end

  // A blocked CQ is retried after a head commit, except while its function is disabling,
  // and a deleted CQ drains its list without posting.
  assign eligible = list_nonempty & ~cq_busy &
      (~cq_blocked | (cq_kick & ~cq_disabling) | cq_dropping);
  assign pick = pick_any && post_credit;

  // Cut the CQs into groups of 32
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar m = 0; m < GROUP_CQS; m++) begin : g_member
      if (g * GROUP_CQS + m < NUM_QUEUES) begin : g_used
        assign group_eligible[g][m] = eligible[g*GROUP_CQS+m];
      end else begin : g_pad
        assign group_eligible[g][m] = 1'b0;
      end
    end

    assign group_any[g] = |group_eligible[g];
  end

  // Choose a group, then hold it until it picks or runs dry
  // The group choice is registered to keep the pick to a group mux and one 32-way round robin.
  mbo_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_any),
      .advance    (group_load),
      .grant      (group_grant),
      .grant_index(group_index),
      .grant_valid(group_found)
  );

  assign group_load = !group_valid_q || !pick_any || pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q  <= 1'b0;
      group_q        <= '0;
      group_select_q <= '0;
    end else if (group_load) begin
      group_valid_q  <= group_found;
      group_q        <= group_index;
      group_select_q <= group_found ? group_grant : '0;
    end
  end

  // Pick round robin inside the held group
  // Each group keeps its own pointer, because a shared one can skip a CQ for ever when picks
  // alternate between groups.
  for (genvar g = 0; g < GROUPS; g++) begin : g_member_arb
    /* verilator lint_off PINCONNECTEMPTY */  // the group's own request says it has work
    mbo_rr_arb #(
        .N(GROUP_CQS)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (group_eligible[g]),
        .advance    (pick && group_select_q[g]),
        .grant      (group_member_grant[g]),
        .grant_index(group_member_index[g]),
        .grant_valid()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign member_eligible = group_valid_q ? group_eligible[group_q] : '0;
  assign member_grant    = group_valid_q ? group_member_grant[group_q] : '0;
  assign member_index    = group_member_index[group_q];
  assign pick_any = |member_eligible;
  assign pick_cq = CQ_W'({group_q, member_index});

  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_pick_select
    assign pick_select[c] = pick && group_select_q[c/GROUP_CQS] && member_grant[c%GROUP_CQS];
  end

  // Track which CQs have a post in flight or wait for a head commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_busy    <= '0;
      cq_blocked <= '0;
      cq_kick    <= '0;
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        if (pick_select[c]) begin
          cq_busy[c]    <= 1'b1;
          cq_blocked[c] <= 1'b0;
        end else if (post_pick_full_valid && post_pick_full_cq == CQ_W'(c)) begin
          cq_busy[c]    <= 1'b0;
          cq_blocked[c] <= 1'b1;
        end else if (list_pick_pop_done_valid && list_pick_pop_done_cq == CQ_W'(c)) begin
          cq_busy[c] <= 1'b0;
        end
        if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c)) begin
          cq_kick[c] <= 1'b0;
        end else if (qctx_cpl_cq_head_valid && qctx_cpl_cq_head_gq == GQ_W'(c) &&
                     !cq_disabling[c]) begin
          cq_kick[c] <= 1'b1;
        end else if (pick_select[c]) begin
          cq_kick[c] <= 1'b0;
        end
      end
    end
  end

  // Report CQs that still move completions of each function
  // The disabling bit gates the kicked lists after the OR over the function's CQs, because the
  // bit is shared by all of them and arrives late through its fan-out.
  always_comb begin
    fn_moving = '0;
    fn_kicked = '0;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (cq_busy[c] || (list_nonempty[c] && (!cq_blocked[c] || cq_dropping[c]))) begin
        fn_moving[c/QUEUES_PER_FUNC] = 1'b1;
      end
      if (list_nonempty[c] && cq_kick[c]) begin
        fn_kicked[c/QUEUES_PER_FUNC] = 1'b1;
      end
    end

    pick_all_fn_list_active = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      pick_all_fn_list_active[f] = fn_moving[f] || (fn_kicked[f] && !ctrl_all_fn_state[f].disabling);
    end
  end

  // Register the pick for the list head read
  // The flops sit here rather than in the CQ engine so that no path runs from a pick input
  // straight to a pick output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_post_valid_s1 <= 1'b0;
      pick_post_cq_s1    <= '0;
    end else begin
      pick_post_valid_s1 <= pick;
      if (pick) begin
        pick_post_cq_s1 <= pick_cq;
      end
    end
  end

endmodule
