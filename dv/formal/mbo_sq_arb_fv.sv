// Arbiter proof harness

module mbo_sq_arb_fv
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS       = 1,
    parameter  int IOQ_PER_FUNC    = 4,
    parameter  int GROUP_SIZE      = (IOQ_PER_FUNC < 64) ? IOQ_PER_FUNC : 64,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int FN_INDEX_W      = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1,
    localparam int QUEUE_W         = $clog2(IOQ_PER_FUNC)
) (
    input logic clk,
    input logic rst_n,

    // Queues under watch and fixed queue settings, taken while in reset
    input logic [FN_INDEX_W-1:0]      watch_fn_in,
    input logic [   QUEUE_W-1:0]      target_in,
    input logic [   QUEUE_W-1:0]      rival_in,
    input logic [NUM_QUEUES-1:0][1:0] prio_in,
    input logic [ NUM_FUNCS-1:0][2:0] ams_in,

    // Queue and function choices
    input logic          [NUM_QUEUES-1:0] sq_ready,
    input mbo_fn_state_t [ NUM_FUNCS-1:0] fn_state,
    input logic                           cfg_wr_valid,
    input mbo_cfg_wr_t                    cfg_wr,

    // Claim path choices
    input logic               claim_ready,
    input logic               done_try,
    input logic [CLAIM_W-1:0] done_count,
    input logic [        1:0] slot_free_try,
    input logic               admin_held_try,

    // Tag pool choices
    input logic                                 entry_done_valid,
    input mbo_entry_done_t                      entry_done,
    input logic            [    TAG_W-1:0]      io_free,
    input logic            [MAX_FUNCS-1:0][6:0] admin_free,
    input logic                                 tag_free_valid,
    input mbo_tag_free_t                        tag_free,
    input logic                                 free_stale
);

  localparam int SLOT_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam int CLAIM_PTR_W = $clog2(FETCH_SLOTS);
  localparam logic [2:0] AMS_WRR = 3'd1;

  // Arbiter ports
  logic                                    claim_valid;
  mbo_claim_req_t                          claim;
  logic                                    done_valid;
  mbo_claim_done_t                         done;
  logic            [           1:0]      slot_free;
  logic            [  NUM_QUEUES-1:0][1:0] prio;
  mbo_cc_t         [   MAX_FUNCS-1:0]      cc;
  mbo_fn_state_t   [   MAX_FUNCS-1:0]      fn_state_all;

  // Claim model
  // Sized to the pointer range, because the slot count need not be a power of two
  mbo_claim_req_t                          claim_queue            [2**CLAIM_PTR_W];
  logic            [ CLAIM_PTR_W-1:0]      claim_head;
  logic            [ CLAIM_PTR_W-1:0]      claim_tail;
  logic            [SLOT_COUNT_W-1:0]      claim_count;
  logic            [           1:0][SLOT_COUNT_W-1:0] slots_used;
  logic                                    claim_push;
  logic                                    claim_admin;

  // Watch state
  logic                                    reset_seen = 1'b0;
  logic                                    released = 1'b0;
  logic            [  FN_INDEX_W-1:0]      watch_fn;
  logic            [     QUEUE_W-1:0]      target;
  logic            [     QUEUE_W-1:0]      rival;
  logic            [   NUM_FUNCS-1:0][2:0] ams;
  logic            [        GQ_W-1:0]      target_gq;
  logic            [        GQ_W-1:0]      rival_gq;
  logic                                    watch_wrr;
  logic                                    target_ok;
  logic                                    target_busy;
  logic                                    target_eligible;
  logic                                    target_eligible_before;
  logic                                    target_waiting;
  logic                                    target_granted;
  logic                                    rival_granted;
  logic            [             1:0]      rival_grants;

  // Start in reset and stay out of it once released
  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
    released   <= released || rst_n;
  end

  always_ff @(posedge clk) begin
    assume (reset_seen || !rst_n);
    assume (!released || rst_n);
  end

  // Hold the watch choice and queue settings from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_fn <= watch_fn_in;
      target   <= target_in;
      rival    <= rival_in;
      prio     <= prio_in;
      ams      <= ams_in;
    end
  end

  assign target_gq = GQ_W'(watch_fn * QUEUES_PER_FUNC) + GQ_W'(target) + GQ_W'(1);
  assign rival_gq  = GQ_W'(watch_fn * QUEUES_PER_FUNC) + GQ_W'(rival) + GQ_W'(1);
  assign watch_wrr = ams[watch_fn] == AMS_WRR;

  // Watch two I/O SQs of one function that share a class
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (32'(watch_fn) < NUM_FUNCS);
      assume (target != rival);
      assume (!watch_wrr || prio[target_gq] == prio[rival_gq]);
    end
  end

  // Drive controller state of the build
  always_comb begin
    cc           = '0;
    fn_state_all = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      cc[f].ams       = ams[f];
      fn_state_all[f] = fn_state[f];
    end
  end

  // Apply claims in order, each with at most its limit
  assign claim_push = claim_valid && claim_ready;
  assign done_valid = done_try && claim_count != '0;

  always_comb begin
    done       = '0;
    done.gq    = claim_queue[claim_head].gq;
    done.limit = claim_queue[claim_head].limit;
    done.count = done_count;
  end

  always_ff @(posedge clk) begin
    if (rst_n && done_valid) begin
      assume (done_count <= done.limit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_head  <= '0;
      claim_tail  <= '0;
      claim_count <= '0;
    end else begin
      if (claim_push) begin
        claim_tail <= claim_tail + 1'b1;
      end
      if (done_valid) begin
        claim_head <= claim_head + 1'b1;
      end
      claim_count <= claim_count + SLOT_COUNT_W'(claim_push) - SLOT_COUNT_W'(done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (claim_push) begin
      claim_queue[claim_tail] <= claim;
    end
  end

  // Free fetch slots of each class only after its claims
  assign claim_admin = 32'(claim.gq) % QUEUES_PER_FUNC == 0;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      slot_free[c] = slot_free_try[c] && slots_used[c] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        slots_used[c] <= slots_used[c] + SLOT_COUNT_W'(claim_push && (claim_admin == (c == 1)))
            - SLOT_COUNT_W'(slot_free[c]);
      end
    end
  end

  mbo_sq_arb #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .GROUP_SIZE  (GROUP_SIZE)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .qctx_arb_sq_ready         (sq_ready),
      .qctx_arb_sq_prio          (prio),
      .arb_qctx_claim_valid      (claim_valid),
      .qctx_arb_claim_ready      (claim_ready),
      .arb_qctx_claim            (claim),
      .qctx_arb_claim_done_valid (done_valid),
      .qctx_arb_claim_done       (done),
      .fetch_arb_slot_free       (slot_free),
      .fetch_arb_admin_held      (admin_held_try),
      .parse_arb_entry_done_valid(entry_done_valid),
      .parse_arb_entry_done      (entry_done),
      .parse_all_io_free         (io_free),
      .parse_all_admin_free      (admin_free),
      .cpl_arb_tag_free_valid    (tag_free_valid),
      .cpl_arb_tag_free          (tag_free),
      .parse_arb_free_stale      (free_stale),
      .regs_all_cc               (cc),
      .ctrl_all_fn_state         (fn_state_all),
      .ctrl_all_cfg_wr_valid     (cfg_wr_valid),
      .ctrl_all_cfg_wr           (cfg_wr)
  );

  // Track the target from its own claims
  // A grant in the first cycle of eligibility was picked from the cycle before, so the wait
  // starts one cycle after the target becomes eligible.
  assign target_granted = u_dut.grant && u_dut.win_gq == target_gq;
  assign rival_granted = u_dut.grant && u_dut.win_gq == rival_gq;
  assign target_ok = fn_state[watch_fn].ready && !fn_state[watch_fn].quiesce
      && !fn_state[watch_fn].disabling && !fn_state[watch_fn].resetting;
  assign target_eligible = sq_ready[target_gq] && !target_busy && target_ok;
  assign target_waiting = target_eligible && target_eligible_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_busy            <= 1'b0;
      target_eligible_before <= 1'b0;
      rival_grants           <= '0;
    end else begin
      if (target_granted) begin
        target_busy <= 1'b1;
      end else if (done_valid && done.gq == target_gq) begin
        target_busy <= 1'b0;
      end
      target_eligible_before <= target_eligible;
      if (!target_eligible || target_granted) begin
        rival_grants <= '0;
      end else if (target_waiting && rival_granted && rival_grants != '1) begin
        rival_grants <= rival_grants + 1'b1;
      end
    end
  end

  // Check the rival is granted at most once while the target waits
  // The target is also never granted again before its claim is applied.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(target_waiting && rival_granted && rival_grants != '0));
      assert (!(target_granted && target_busy));
    end
  end

  // Check that no function is granted in a cycle in which it is stopped
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_stopped
    logic ok;

    assign ok = fn_state[f].ready && !fn_state[f].quiesce && !fn_state[f].disabling
        && !fn_state[f].resetting;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (!(u_dut.grant && u_dut.win_fn == FN_W'(f) && !ok));
      end
    end
  end

  // Reach an overtake and the grant that ends the wait
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (target_waiting && rival_granted);
      cover (target_granted && rival_grants != '0);
    end
  end

  // Check the admin wait list of the SR-IOV build
  // While the watched function's admin SQ is listed, an admin grant goes only to the head of the
  // list, and no other function's admin SQ is granted twice.
  if (NUM_FUNCS > 1) begin : g_admin_list
    logic                 listed;
    logic                 admin_granted;
    logic                 watch_admin_granted;
    logic [NUM_FUNCS-1:0] passed;

    assign listed = u_dut.admin_listed[watch_fn];
    assign admin_granted = u_dut.grant && u_dut.win_admin;
    assign watch_admin_granted = admin_granted && u_dut.win_fn == FN_W'(watch_fn);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed <= '0;
      end else if (!listed) begin
        passed <= '0;
      end else if (admin_granted) begin
        passed[u_dut.win_fn[FN_INDEX_W-1:0]] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (!(admin_granted && u_dut.admin_waiting
                  && !u_dut.admin_head[u_dut.win_fn[FN_INDEX_W-1:0]]));
        assert (!(listed && admin_granted && !watch_admin_granted
                  && passed[u_dut.win_fn[FN_INDEX_W-1:0]]));
        cover (listed && admin_granted && !watch_admin_granted);
        cover (listed && watch_admin_granted && passed != '0);
      end
    end
  end

  // Reach a hand-over of the group ring while the target waits, and the grant after it
  if (GROUP_SIZE < IOQ_PER_FUNC) begin : g_ring
    localparam int NUM_GROUPS = NUM_FUNCS * IOQ_PER_FUNC / GROUP_SIZE;
    localparam int GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

    logic [GROUP_INDEX_W-1:0] last_group;
    logic                     io_granted;
    logic                     handover;
    logic                     handed_over;

    assign io_granted = u_dut.grant && !u_dut.win_admin && u_dut.win_fn == FN_W'(watch_fn);
    assign handover   = io_granted && u_dut.win_group != last_group;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_group  <= '0;
        handed_over <= 1'b0;
      end else begin
        if (io_granted) begin
          last_group <= u_dut.win_group;
        end
        if (!target_eligible || target_granted) begin
          handed_over <= 1'b0;
        end else if (target_waiting && handover) begin
          handed_over <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        cover (target_waiting && handover);
        cover (target_granted && handed_over);
      end
    end
  end

endmodule
