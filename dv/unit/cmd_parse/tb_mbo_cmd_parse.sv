// Command parser tag and disable testbench

`timescale 1ps / 1ps

module tb_mbo_cmd_parse #(
    parameter int NUM_FUNCS = 32,
    parameter int IOQ_PER_FUNC = 8,
    parameter int IO_TAG_COUNT = mbo_pkg::IO_TAGS
);
  import mbo_pkg::*;

  localparam int CLOCK_PERIOD = 1739;
  localparam longint WATCHDOG_CYCLES = 1000000;
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1;
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC;
  localparam int ADMIN_PER_FUNC = admin_tags_of(NUM_FUNCS) / NUM_FUNCS;
  localparam int TAGS = IO_TAG_COUNT + admin_tags_of(NUM_FUNCS);
  localparam int RANDOM_ENTRIES = 3000;
  localparam int QUIET_TIMEOUT = 20000;
  localparam int CLAIM_LATENCY = 3;
  localparam int WRAP_DISABLES = 1 << EPOCH_W;
  localparam int PAGE_BYTES = 4096;

  // Opcodes loaded into the tables
  localparam logic [7:0] OP_IO_WRITE = 8'h01;
  localparam logic [7:0] OP_IO_READ = 8'h02;
  localparam logic [7:0] OP_IO_FLUSH = 8'h00;
  localparam logic [7:0] OP_IO_BAD = 8'h7F;
  localparam logic [7:0] OP_ADMIN_IDENTIFY = 8'h06;
  localparam logic [7:0] OP_ADMIN_AER = 8'h0C;
  localparam logic [7:0] OP_ADMIN_LOG = 8'h02;
  localparam logic [7:0] OP_ADMIN_SET_FEATURES = 8'h09;
  localparam int IDENTIFY_DWORDS = 1024;
  localparam int LOG_DWORDS = 4096;
  localparam int FEATURE_DWORDS = 1024;

  // Turns of the two dispatch heads
  // A head that waits for a shared step is served before the other head is served twice on it,
  // as the ordering rules of the interface specification state.
  localparam int TURN_BOUND = 1;
  localparam int STEPS = 4;
  localparam int SATURATED_PAIRS = 48;

  typedef enum int {
    OUT_CMD,
    OUT_MBX,
    OUT_ERR,
    OUT_DISCARD,
    OUT_SILENT,
    OUT_CLOSED
  } outcome_e;

  // One entry as the model expects it
  typedef struct {
    int unsigned fn;
    int unsigned qid;
    logic [15:0] cid;
    logic [7:0]  opcode;
    int unsigned length;
    bit          admin;
    bit          list;
    bit          h2d;
    bit          list_error;
    logic [7:0]  list_code;
    logic [7:0]  check;
    logic [EPOCH_W-1:0] epoch;
    outcome_e    outcome;
    bit          seen;
  } expect_t;

  // Tag held by the back end or firmware
  typedef struct {
    int unsigned fn;
    int unsigned gq;
    logic [15:0] cid;
    logic [7:0]  opcode;
    bit          stale;
    bit          keep;
  } owned_t;

  // List command held by the walker model
  typedef struct {
    logic [31:0]            key;
    int unsigned            fn;
    logic [LIST_SLOT_W-1:0] slot;
    longint unsigned        release_cycle;
    bit                     released;
    bit                     hold;
    longint unsigned        free_cycle;
  } held_t;

  logic                                      clk;
  logic                                      rst_n;
  logic                                      fetch_parse_sqe_valid;
  logic                                      parse_fetch_sqe_ready;
  mbo_sqe_t                                  fetch_parse_sqe;
  logic               [ NUM_QUEUES-1:0]      qctx_parse_sq_valid;
  logic               [ NUM_QUEUES-1:0]      qctx_parse_sq_deleting;
  logic [NUM_QUEUES-1:0][GQ_W-1:0] qctx_parse_sq_cq;
  logic [NUM_QUEUES-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen;
  logic                                      parse_qctx_checked_valid;
  logic               [       GQ_W-1:0]      parse_qctx_checked_gq;
  mbo_fn_state_t      [  MAX_FUNCS-1:0]      ctrl_all_fn_state;
  logic                                      ctrl_all_cfg_wr_valid;
  mbo_cfg_wr_t                               ctrl_all_cfg_wr;
  mbo_cc_t            [  MAX_FUNCS-1:0]      regs_all_cc;
  logic                                      parse_arb_entry_done_valid;
  mbo_entry_done_t                           parse_arb_entry_done;
  logic               [      TAG_W-1:0]      parse_all_io_free;
  logic               [  MAX_FUNCS-1:0][6:0] parse_all_admin_free;
  logic               [  MAX_FUNCS-1:0]      parse_ctrl_fn_idle;
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  mbo_cmd_t                                  cmd;
  logic                                      mbx_valid;
  logic                                      mbx_ready;
  mbo_mbx_t                                  mbx;
  logic                                      parse_walk_reg_valid;
  logic                                      walk_parse_reg_ready;
  mbo_prp_reg_t                              parse_walk_reg;
  logic                                      walk_parse_release_valid;
  logic               [LIST_SLOT_W-1:0]      walk_parse_release_slot;
  logic                                      walk_parse_release_error;
  logic               [            7:0]      walk_parse_release_code;
  logic                                      walk_parse_slot_free_valid;
  logic               [LIST_SLOT_W-1:0]      walk_parse_slot_free_slot;
  logic                                      parse_walk_cmd_hand_valid;
  logic               [      TAG_W-1:0]      parse_walk_cmd_hand_tag;
  logic                                      parse_walk_mbx_hand_valid;
  logic               [      TAG_W-1:0]      parse_walk_mbx_hand_tag;
  logic                                      parse_rd_release_valid;
  logic                                      rd_parse_release_ready;
  mbo_h2d_release_t                          parse_rd_release;
  logic                                      cpl_parse_claim_valid;
  logic                                      parse_cpl_claim_ready;
  logic               [      TAG_W-1:0]      cpl_parse_claim_tag;
  logic                                      parse_cpl_claim_rsp_valid;
  mbo_cpl_claim_rsp_t                        parse_cpl_claim_rsp;
  logic                                      cpl_parse_free_valid;
  logic                                      parse_cpl_free_ready;
  logic               [      TAG_W-1:0]      cpl_parse_free_tag;
  logic                                      parse_err_valid;
  logic                                      err_parse_ready;
  mbo_err_rec_t                              parse_err_record;

  mbo_cmd_parse #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .IO_TAG_COUNT(IO_TAG_COUNT)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .fetch_parse_sqe_valid     (fetch_parse_sqe_valid),
      .parse_fetch_sqe_ready     (parse_fetch_sqe_ready),
      .fetch_parse_sqe           (fetch_parse_sqe),
      .qctx_parse_sq_valid       (qctx_parse_sq_valid),
      .qctx_parse_sq_deleting    (qctx_parse_sq_deleting),
      .qctx_parse_sq_cq          (qctx_parse_sq_cq),
      .qctx_parse_cq_gen         (qctx_parse_cq_gen),
      .parse_qctx_checked_valid  (parse_qctx_checked_valid),
      .parse_qctx_checked_gq     (parse_qctx_checked_gq),
      .ctrl_all_fn_state         (ctrl_all_fn_state),
      .ctrl_all_cfg_wr_valid     (ctrl_all_cfg_wr_valid),
      .ctrl_all_cfg_wr           (ctrl_all_cfg_wr),
      .regs_all_cc               (regs_all_cc),
      .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
      .parse_arb_entry_done      (parse_arb_entry_done),
      .parse_all_io_free         (parse_all_io_free),
      .parse_all_admin_free      (parse_all_admin_free),
      .parse_ctrl_fn_idle        (parse_ctrl_fn_idle),
      .cmd_valid                 (cmd_valid),
      .cmd_ready                 (cmd_ready),
      .cmd                       (cmd),
      .mbx_valid                 (mbx_valid),
      .mbx_ready                 (mbx_ready),
      .mbx                       (mbx),
      .parse_walk_reg_valid      (parse_walk_reg_valid),
      .walk_parse_reg_ready      (walk_parse_reg_ready),
      .parse_walk_reg            (parse_walk_reg),
      .walk_parse_release_valid  (walk_parse_release_valid),
      .walk_parse_release_slot   (walk_parse_release_slot),
      .walk_parse_release_error  (walk_parse_release_error),
      .walk_parse_release_code   (walk_parse_release_code),
      .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
      .walk_parse_slot_free_slot (walk_parse_slot_free_slot),
      .parse_walk_cmd_hand_valid (parse_walk_cmd_hand_valid),
      .parse_walk_cmd_hand_tag   (parse_walk_cmd_hand_tag),
      .parse_walk_mbx_hand_valid (parse_walk_mbx_hand_valid),
      .parse_walk_mbx_hand_tag   (parse_walk_mbx_hand_tag),
      .parse_rd_release_valid    (parse_rd_release_valid),
      .rd_parse_release_ready    (rd_parse_release_ready),
      .parse_rd_release          (parse_rd_release),
      .cpl_parse_claim_valid     (cpl_parse_claim_valid),
      .parse_cpl_claim_ready     (parse_cpl_claim_ready),
      .cpl_parse_claim_tag       (cpl_parse_claim_tag),
      .parse_cpl_claim_rsp_valid (parse_cpl_claim_rsp_valid),
      .parse_cpl_claim_rsp       (parse_cpl_claim_rsp),
      .cpl_parse_free_valid      (cpl_parse_free_valid),
      .parse_cpl_free_ready      (parse_cpl_free_ready),
      .cpl_parse_free_tag        (cpl_parse_free_tag),
      .parse_err_valid           (parse_err_valid),
      .err_parse_ready           (err_parse_ready),
      .parse_err_record          (parse_err_record)
  );

  // Model state
  expect_t                       expects          [logic              [31:0]];
  owned_t                        owned            [int unsigned];
  held_t                         held             [         $];
  mbo_sqe_t                      to_send          [         $];
  int unsigned                   to_complete      [         $];
  int unsigned                   rd_due           [int unsigned];
  int unsigned                   rd_seen          [int unsigned];
  logic            [       31:0] key_of_prp       [longint unsigned];
  bit                            slot_busy        [LIST_SLOTS];
  longint unsigned               cycle;
  int unsigned                   error_count;
  int unsigned                   entries_sent;
  int unsigned                   entry_done_count;
  int unsigned                   outputs_seen;
  int unsigned                   front_closed;
  int unsigned                   stale_answers;
  int unsigned                   next_cid;
  logic            [EPOCH_W-1:0] epoch_of         [ MAX_FUNCS];
  int unsigned                   admin_out        [ MAX_FUNCS];
  int unsigned                   io_out;
  int unsigned                   list_releases;
  logic            [GQ_W-1:0]    check_due        [         $];
  bit                            cmd_hand_heard;
  bit                            mbx_hand_heard;

  // Command stream order of one function
  bit                            order_watch;
  int unsigned                   order_fn;
  logic            [       15:0] order_expect     [         $];

  // Admin allocation coverage
  int unsigned                   same_pool_pairs;
  int unsigned                   other_pool_pairs;
  int unsigned                   alloc_free_hits;
  bit                            admin_alloc_d1;
  logic            [   FN_W-1:0] admin_fn_d1;

  // Knobs
  int unsigned                   cmd_ready_pct;
  int unsigned                   mbx_ready_pct;
  int unsigned                   err_ready_pct;
  int unsigned                   reg_ready_pct;
  int unsigned                   rd_ready_pct;
  int unsigned                   list_error_pct;
  bit                            complete_on;
  bit                            walker_hold;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(input string message);
    error_count++;
    $display("FAIL tb_mbo_cmd_parse: cycle %0d: %s", cycle, message);
    $fatal(1, "FAIL tb_mbo_cmd_parse: %s", message);
  endtask

  function automatic logic [31:0] key_of(input int unsigned fn, input logic [15:0] cid);
    return {8'(fn), 8'h00, cid};
  endfunction

  function automatic int unsigned admin_base(input int unsigned fn);
    return ADMIN_TAG_BASE + fn * ADMIN_PER_FUNC;
  endfunction

  // Build one entry and its expectation
  // Lengths follow the opcode table rules of the interface, and a transfer of more than two
  // pages from a page-aligned PRP1 needs a list.
  task automatic make_entry(input int unsigned fn, input int unsigned qid, input logic [7:0] opcode,
                            input int unsigned blocks, input bit drop, input bit failed,
                            input logic [EPOCH_W-1:0] epoch, input outcome_e outcome);
    mbo_sqe_t entry;
    expect_t e;
    int unsigned pages;
    entry = '0;
    e.fn  = fn;
    e.qid = qid;
    e.cid = 16'(next_cid);
    next_cid++;
    e.opcode = opcode;
    e.epoch = epoch;
    e.admin = qid == 0;
    e.check = ERR_NONE;
    e.h2d = 1'b0;
    e.length = 0;
    if (e.admin && opcode == OP_ADMIN_IDENTIFY) begin
      e.length = 4 * IDENTIFY_DWORDS;
    end else if (e.admin && opcode == OP_ADMIN_LOG) begin
      e.length = 4 * LOG_DWORDS;
    end else if (e.admin && opcode == OP_ADMIN_SET_FEATURES) begin
      e.length = 4 * FEATURE_DWORDS;
      e.h2d = 1'b1;
    end else if (!e.admin && (opcode == OP_IO_WRITE || opcode == OP_IO_READ)) begin
      e.length = blocks * 512;
      e.h2d = opcode == OP_IO_WRITE;
    end else if (!e.admin && opcode == OP_IO_BAD) begin
      e.check = ERR_CMD_OPCODE;
    end
    pages = (e.length + PAGE_BYTES - 1) / PAGE_BYTES;
    e.list = e.check == ERR_NONE && pages > 2;
    e.list_error = 1'b0;
    e.list_code = ERR_NONE;
    e.seen = 1'b0;
    e.outcome = outcome;
    if (outcome == OUT_CMD && e.admin) begin
      e.outcome = OUT_MBX;
    end
    if (outcome == OUT_CMD && !e.admin && e.check != ERR_NONE) begin
      e.outcome = OUT_ERR;
    end
    entry.sqe[7:0] = opcode;
    entry.sqe[31:16] = e.cid;
    entry.sqe[63:32] = 32'd1;
    entry.sqe[255:192] = 64'h0000_0040_0000_0000 + 64'(next_cid) * PAGE_BYTES;
    key_of_prp[entry.sqe[255:192]] = key_of(fn, e.cid);
    entry.sqe[319:256] = e.list ? 64'h0000_0050_0000_0008 : 64'h0000_0060_0000_0000;
    entry.sqe[399:384] = 16'(blocks - 1);
    entry.gq = GQ_W'(fn * QUEUES_PER_FUNC + qid);
    entry.fn = FN_W'(fn);
    entry.qid = QID_W'(qid);
    entry.epoch = epoch;
    entry.drop = drop;
    entry.failed = failed;
    expects[key_of(fn, e.cid)] = e;
    to_send.push_back(entry);
    if (e.outcome != OUT_DISCARD && e.outcome != OUT_SILENT) begin
      if (e.admin) admin_out[fn]++;
      else io_out++;
    end
  endtask

  // Pick a random entry for a live function
  // The arbiter grants only against free tags, so the sequence keeps within each pool.
  task automatic random_entry(input int unsigned fn);
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 10 && admin_out[fn] >= ADMIN_PER_FUNC) begin
      pick = 50;
    end
    while (io_out >= IO_TAG_COUNT - 16) begin
      @(posedge clk);
    end
    if (pick < 10) begin
      make_entry(fn, 0, chance(50) ? OP_ADMIN_IDENTIFY : (chance(50) ? OP_ADMIN_LOG : OP_ADMIN_AER),
                 1, 0, 0, epoch_of[fn], OUT_CMD);
    end else if (pick < 15) begin
      make_entry(fn, 1, OP_IO_BAD, 1, 0, 0, epoch_of[fn], OUT_CMD);
    end else if (pick < 18) begin
      make_entry(fn, 1, OP_IO_READ, 8, 0, 1, epoch_of[fn], OUT_SILENT);
    end else if (pick < 21) begin
      make_entry(fn, 1, OP_IO_READ, 8, 1, 0, epoch_of[fn], OUT_DISCARD);
    end else if (pick < 45) begin
      make_entry(fn, 1 + $urandom % IOQ_PER_FUNC, OP_IO_READ, 1 + $urandom % 64, 0, 0, epoch_of[fn],
                 OUT_CMD);
    end else if (pick < 90) begin
      make_entry(fn, 1 + $urandom % IOQ_PER_FUNC, OP_IO_WRITE, 1 + $urandom % 64, 0, 0,
                 epoch_of[fn], OUT_CMD);
    end else begin
      make_entry(fn, 1, OP_IO_FLUSH, 1, 0, 0, epoch_of[fn], OUT_CMD);
    end
  endtask

  // Check one tagged output against the model
  task automatic take_output(input outcome_e kind, input int unsigned fn, input logic [15:0] cid,
                             input logic [7:0] opcode, input logic [TAG_W-1:0] tag,
                             input logic [7:0] code, input int unsigned length);
    logic    [31:0] key;
    expect_t        e;
    owned_t         o;
    key = key_of(fn, cid);
    if (!expects.exists(key)) begin
      fail($sformatf("output %0d for unknown command fn %0d cid %0d", kind, fn, cid));
    end
    e = expects[key];
    if (e.seen) begin
      fail($sformatf("command fn %0d cid %0d delivered twice", fn, cid));
    end
    if (e.outcome != kind) begin
      fail($sformatf(
           "command fn %0d cid %0d opcode %h left as %0d with code %h, expected %0d",
           fn,
           cid,
           opcode,
           kind,
           code,
           e.outcome
           ));
    end
    if (kind == OUT_ERR && code != (e.list_error ? e.list_code : e.check)) begin
      fail($sformatf("record code %h for fn %0d cid %0d", code, fn, cid));
    end
    if (kind == OUT_MBX && code != (e.list_error ? e.list_code : e.check)) begin
      fail($sformatf("mailbox check %h for fn %0d cid %0d", code, fn, cid));
    end
    if ((kind == OUT_CMD || kind == OUT_MBX) && length != e.length) begin
      fail($sformatf("length %0d for fn %0d cid %0d, expected %0d", length, fn, cid, e.length));
    end
    if (e.admin) begin
      if (tag < admin_base(fn) || tag >= admin_base(fn) + ADMIN_PER_FUNC) begin
        fail($sformatf("admin tag %0d outside the pool of function %0d", tag, fn));
      end
    end else if (tag >= IO_TAG_COUNT) begin
      fail($sformatf("I/O command with tag %0d", tag));
    end
    if (owned.exists(tag)) begin
      fail($sformatf("tag %0d handed out while still owned", tag));
    end
    if (e.h2d && (kind == OUT_CMD || kind == OUT_MBX)) begin
      if (rd_seen.exists(tag)) begin
        if (rd_seen[tag] != e.length) begin
          fail($sformatf("read release of tag %0d with length %0d", tag, rd_seen[tag]));
        end
        rd_seen.delete(tag);
      end else begin
        rd_due[tag] = e.length;
      end
    end
    e.seen = 1'b1;
    expects[key] = e;
    o.fn = fn;
    o.gq = fn * QUEUES_PER_FUNC + e.qid;
    o.cid = cid;
    o.opcode = opcode;
    // A command handed over after its function's disable began completes as stale
    o.stale = e.epoch != epoch_of[fn];
    o.keep = 1'b0;
    owned[tag] = o;
    to_complete.push_back(tag);
    outputs_seen++;
  endtask

  // Count admin allocations back to back and against a free of the same pool
  always @(posedge clk) begin
    if (!rst_n) begin
      same_pool_pairs  <= 0;
      other_pool_pairs <= 0;
      alloc_free_hits  <= 0;
      admin_alloc_d1   <= 1'b0;
    end else begin
      if (u_dut.u_tags.alloc_adm_s5 && admin_alloc_d1) begin
        if (u_dut.u_tags.alloc_fn_s5 == admin_fn_d1) same_pool_pairs <= same_pool_pairs + 1;
        else other_pool_pairs <= other_pool_pairs + 1;
      end
      if (u_dut.u_tags.alloc_adm_s5 && u_dut.u_tags.return_admin
          && u_dut.u_tags.alloc_pool_s5 == u_dut.u_tags.return_pool) begin
        alloc_free_hits <= alloc_free_hits + 1;
      end
      admin_alloc_d1 <= u_dut.u_tags.alloc_adm_s5;
      admin_fn_d1    <= u_dut.u_tags.alloc_fn_s5;
    end
  end

  // Measure the waits of the two dispatch heads on the shared steps
  // Steps are the error record, the walker registration, the tag close and the read mover
  // release. A wait runs while a head asks for a step and is not served, and counts the cycles
  // and the grants of that step to the other head.
  string step_name[STEPS] = '{"error record", "walker", "tag close", "read release"};
  logic [1:0] step_request[STEPS];
  logic [1:0] step_fire[STEPS];
  int unsigned wait_cycles[STEPS][2];
  int unsigned wait_passed[STEPS][2];
  int unsigned longest_cycles[STEPS][2];
  int unsigned longest_passed[STEPS][2];
  int unsigned step_contended[STEPS];

  always_comb begin
    step_request[0] = u_dut.u_dispatch.err_request;
    step_fire[0] = u_dut.u_dispatch.err_request & u_dut.u_dispatch.err_grant;
    step_request[1] = u_dut.u_dispatch.reg_request;
    step_fire[1] = {
      u_dut.u_dispatch.reg_fire && u_dut.u_dispatch.reg_owner,
      u_dut.u_dispatch.reg_fire && !u_dut.u_dispatch.reg_owner
    };
    step_request[2] = u_dut.u_dispatch.free_request;
    step_fire[2] = u_dut.u_dispatch.free_request & u_dut.u_dispatch.free_grant;
    step_request[3] = u_dut.u_dispatch.rd_request;
    step_fire[3] = u_dut.u_dispatch.rd_request & u_dut.u_dispatch.rel_grant;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < STEPS; s++) begin
        if (&step_request[s]) begin
          step_contended[s]++;
        end
        for (int h = 0; h < 2; h++) begin
          if (step_request[s][h] && !step_fire[s][h]) begin
            wait_cycles[s][h]++;
            if (step_fire[s][1-h]) begin
              wait_passed[s][h]++;
            end
            if (wait_cycles[s][h] > longest_cycles[s][h]) begin
              longest_cycles[s][h] = wait_cycles[s][h];
            end
            if (wait_passed[s][h] > longest_passed[s][h]) begin
              longest_passed[s][h] = wait_passed[s][h];
            end
            if (wait_passed[s][h] > TURN_BOUND) begin
              fail($sformatf(
                   "%s head passed over %0d times on the %s step",
                   h == 1 ? "admin" : "I/O",
                   wait_passed[s][h],
                   step_name[s]
                   ));
            end
          end else begin
            wait_cycles[s][h] = 0;
            wait_passed[s][h] = 0;
          end
        end
      end
    end
  end

  task automatic report_turns(input string phase);
    for (int s = 0; s < STEPS; s++) begin
      $display(
          "tb_mbo_cmd_parse: %s, %s step: %0d cycles contended, longest wait admin %0d cycles and %0d grants, I/O %0d cycles and %0d grants (bound %0d grants)",
          phase, step_name[s], step_contended[s], longest_cycles[s][1], longest_passed[s][1],
          longest_cycles[s][0], longest_passed[s][0], TURN_BOUND);
    end
  endtask

  task automatic clear_turns();
    for (int s = 0; s < STEPS; s++) begin
      step_contended[s] = 0;
      for (int h = 0; h < 2; h++) begin
        longest_cycles[s][h] = 0;
        longest_passed[s][h] = 0;
      end
    end
  endtask

  // Send admin entries and wait until they are delivered
  task automatic send_admin(input int unsigned fn, input int unsigned count);
    for (int n = 0; n < count; n++) begin
      make_entry(fn, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[fn], OUT_CMD);
    end
  endtask

  // Complete the oldest held tag of one function
  task automatic complete_one(input int unsigned fn);
    for (int i = 0; i < to_complete.size(); i++) begin
      int unsigned tag;
      tag = to_complete[i];
      if (owned[tag].fn == fn && tag >= ADMIN_TAG_BASE) begin
        to_complete.delete(i);
        complete_tag(tag);
        return;
      end
    end
    fail($sformatf("no admin tag of function %0d held", fn));
  endtask

  task automatic wait_delivered();
    int unsigned waited;
    waited = 0;
    while (to_send.size() != 0 || mbx_valid) begin
      @(posedge clk);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        fail("admin entries not delivered");
      end
    end
    repeat (10) @(posedge clk);
  endtask

  // Admin allocations back to back and against frees
  // Every allocation is checked against the pool and the owned tags when it leaves. A pool runs
  // dry and refills from its returned tags, so the heads come from fresh values and the FIFO.
  // The mailbox stage takes one entry every two cycles, so allocations come back to back only
  // while the dispatch queue fills.
  localparam int MIN_PAIRS = 4;

  task automatic admin_phase();
    int unsigned first;
    int unsigned second;
    int unsigned pairs_before;
    int unsigned hits_before;
    first = NUM_FUNCS > 1 ? 5 : 0;
    second = NUM_FUNCS > 1 ? 6 : 0;
    complete_on = 1'b0;
    mbx_ready_pct = 100;

    // Drain one pool back to back, then again from returned tags
    $display("tb_mbo_cmd_parse: %0d admin allocations back to back on function %0d",
             ADMIN_PER_FUNC, first);
    for (int round = 0; round < 2; round++) begin
      pairs_before = same_pool_pairs;
      send_admin(first, ADMIN_PER_FUNC);
      wait_delivered();
      if (same_pool_pairs - pairs_before < MIN_PAIRS) begin
        fail($sformatf(
             "round %0d: %0d back-to-back pairs on one pool, expected at least %0d",
             round,
             same_pool_pairs - pairs_before,
             MIN_PAIRS
             ));
      end
      for (int n = 0; n < ADMIN_PER_FUNC; n++) complete_one(first);
    end

    // Alternate two pools
    if (NUM_FUNCS > 1) begin
      $display("tb_mbo_cmd_parse: admin allocations alternating between functions %0d and %0d",
               first, second);
      pairs_before = other_pool_pairs;
      for (int n = 0; n < ADMIN_PER_FUNC; n++) begin
        send_admin(first, 1);
        send_admin(second, 1);
      end
      wait_delivered();
      if (other_pool_pairs - pairs_before < MIN_PAIRS) begin
        fail($sformatf(
             "%0d back-to-back pairs across pools, expected at least %0d",
             other_pool_pairs - pairs_before,
             MIN_PAIRS
             ));
      end
      for (int n = 0; n < ADMIN_PER_FUNC; n++) begin
        complete_one(first);
        complete_one(second);
      end
    end

    // Free a tag of the pool at every offset around its allocation
    // One tag stays free, so each allocation takes the head while the free enters the FIFO.
    $display("tb_mbo_cmd_parse: admin allocations against frees of function %0d", first);
    send_admin(first, ADMIN_PER_FUNC - 1);
    wait_delivered();
    hits_before = alloc_free_hits;
    for (int delay = 0; delay < 16; delay++) begin
      fork
        send_admin(first, 1);
        begin
          repeat (delay) @(posedge clk);
          complete_one(first);
        end
      join
      wait_delivered();
    end
    if (alloc_free_hits == hits_before) begin
      fail("no allocation in the cycle of a free of its pool");
    end
    complete_on = 1'b1;
    settle("admin phase");
    $display(
        "tb_mbo_cmd_parse: %0d same-pool pairs, %0d cross-pool pairs, %0d frees in the cycle of an allocation",
        same_pool_pairs, other_pool_pairs, alloc_free_hits);
  endtask

  // Drive and check every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      monitor();
      drive();
    end
  end

  // Offered command of a function whose epoch moved since its fetch
  function automatic bit offer_disabled(input logic [FN_W-1:0] fn, input logic [15:0] cid);
    logic [31:0] key;
    key = key_of(int'(fn), cid);
    return expects.exists(key) && ctrl_all_fn_state[fn].epoch != expects[key].epoch;
  endfunction

  task automatic monitor();
    // Every accepted entry is reported to the queue contexts once, in order
    if (parse_qctx_checked_valid) begin
      if (check_due.size() == 0 || check_due[0] != parse_qctx_checked_gq) begin
        fail($sformatf("checked pulse for SQ %0d, expected %0d", parse_qctx_checked_gq,
                       check_due.size() != 0 ? int'(check_due[0]) : -1));
      end
      void'(check_due.pop_front());
    end
    if (fetch_parse_sqe_valid && parse_fetch_sqe_ready) begin
      check_due.push_back(fetch_parse_sqe.gq);
      void'(to_send.pop_front());
      entries_sent++;
    end
    if (parse_arb_entry_done_valid) begin
      entry_done_count++;
    end

    // Check that the walker hears of every handover in its cycle
    // An offered command whose function begins a disable counts as handed over at once, and its
    // later handshake is not a second handover.
    begin
      bit cmd_hand_due;
      bit mbx_hand_due;
      cmd_hand_due = cmd_valid && !cmd_hand_heard
          && (cmd_ready || offer_disabled(cmd.fn, cmd.sqe[31:16]));
      mbx_hand_due = mbx_valid && !mbx_hand_heard
          && (mbx_ready || offer_disabled(mbx.fn, mbx.sqe[31:16]));
      if (parse_walk_cmd_hand_valid != cmd_hand_due ||
          (parse_walk_cmd_hand_valid && parse_walk_cmd_hand_tag != cmd.tag)) begin
        fail($sformatf("walker handover %0d tag %0d against command handover %0d tag %0d",
                       parse_walk_cmd_hand_valid, parse_walk_cmd_hand_tag, cmd_hand_due,
                       cmd.tag));
      end
      if (parse_walk_mbx_hand_valid != mbx_hand_due ||
          (parse_walk_mbx_hand_valid && parse_walk_mbx_hand_tag != mbx.tag)) begin
        fail($sformatf("walker handover %0d tag %0d against mailbox handover %0d tag %0d",
                       parse_walk_mbx_hand_valid, parse_walk_mbx_hand_tag, mbx_hand_due,
                       mbx.tag));
      end
      cmd_hand_heard = cmd_valid && !cmd_ready && (cmd_hand_heard || cmd_hand_due);
      mbx_hand_heard = mbx_valid && !mbx_ready && (mbx_hand_heard || mbx_hand_due);
    end
    if (cmd_valid && cmd_ready) begin
      take_output(OUT_CMD, cmd.fn, cmd.sqe[31:16], cmd.sqe[7:0], cmd.tag, ERR_NONE, cmd.length);
      if (order_watch && cmd.fn == FN_W'(order_fn)) begin
        if (order_expect.size() == 0 || order_expect[0] != cmd.sqe[31:16]) begin
          fail($sformatf(
               "fn %0d cid %0d out of order on the command stream", order_fn, cmd.sqe[31:16]));
        end
        void'(order_expect.pop_front());
      end
      if (cmd.qid == '0) begin
        fail("admin command on the command stream");
      end
    end
    if (mbx_valid && mbx_ready) begin
      take_output(OUT_MBX, mbx.fn, mbx.sqe[31:16], mbx.sqe[7:0], mbx.tag, mbx.check, mbx.length);
    end
    if (parse_err_valid && err_parse_ready) begin
      mbo_err_rec_t r;
      r = parse_err_record;
      if (r.tag_valid) begin
        take_output(OUT_ERR, r.fn, r.info[15:0], r.info[23:16], r.tag, r.code, 0);
      end else begin
        logic [31:0] key;
        key = key_of(r.fn, r.info[15:0]);
        if (r.code != ERR_ENTRY_DISCARDED || !expects.exists(
                key
            ) || expects[key].outcome != OUT_DISCARD || expects[key].seen) begin
          fail($sformatf("unexpected tagless record %h fn %0d cid %0d", r.code, r.fn, r.info[15:0]
               ));
        end
        expects[key].seen = 1'b1;
        outputs_seen++;
      end
    end
    if (parse_rd_release_valid && rd_parse_release_ready) begin
      int unsigned tag;
      tag = parse_rd_release.tag;
      if (rd_due.exists(tag)) begin
        if (rd_due[tag] != parse_rd_release.length) begin
          fail($sformatf(
               "read release for tag %0d length %0d, expected %0d",
               tag,
               parse_rd_release.length,
               rd_due[tag]
               ));
        end
        rd_due.delete(tag);
      end else if (rd_seen.exists(tag)) begin
        fail($sformatf("second read release for tag %0d", tag));
      end else begin
        rd_seen[tag] = parse_rd_release.length;
      end
    end
    if (parse_walk_reg_valid && walk_parse_reg_ready) begin
      take_registration();
    end
  endtask

  // Walker model
  task automatic take_registration();
    logic [31:0] key;
    if (!key_of_prp.exists(parse_walk_reg.prp1)) begin
      fail($sformatf("registration with unknown PRP1 %h", parse_walk_reg.prp1));
    end
    key = key_of_prp[parse_walk_reg.prp1];
    if (parse_walk_reg.list != expects[key].list
        || parse_walk_reg.length != LEN_W'(expects[key].length)) begin
      fail($sformatf(
           "registration of fn %0d cid %0d with list %0d length %0d",
           expects[key].fn,
           expects[key].cid,
           parse_walk_reg.list,
           parse_walk_reg.length
           ));
    end
    if (parse_walk_reg.list) begin
      held_t h;
      if (slot_busy[parse_walk_reg.list_slot]) begin
        fail($sformatf("list slot %0d given out while the walker holds it", parse_walk_reg.list_slot
             ));
      end
      slot_busy[parse_walk_reg.list_slot] = 1'b1;
      h.key = key;
      h.fn = parse_walk_reg.fn;
      h.slot = parse_walk_reg.list_slot;
      h.release_cycle = cycle + longint'($urandom_range(2, 60));
      h.released = 1'b0;
      h.hold = walker_hold;
      h.free_cycle = 0;
      held.push_back(h);
    end
  endtask

  task automatic drive();
    // Entries in order
    fetch_parse_sqe_valid <= to_send.size() != 0;
    if (to_send.size() != 0) begin
      fetch_parse_sqe <= to_send[0];
    end

    // Walker releases, cancels and frees
    walk_parse_release_valid   <= 1'b0;
    walk_parse_slot_free_valid <= 1'b0;
    begin
      bit released;
      bit freed;
      released = 1'b0;
      freed = 1'b0;
      for (int i = 0; i < held.size(); i++) begin
        bit cancel;
        cancel = !held[i].released && ctrl_all_fn_state[held[i].fn].disabling;
        if (!freed && (cancel || (held[i].released && held[i].free_cycle != 0
            && held[i].free_cycle <= cycle))) begin
          walk_parse_slot_free_valid <= 1'b1;
          walk_parse_slot_free_slot  <= held[i].slot;
          slot_busy[held[i].slot] = 1'b0;
          if (cancel) begin
            if (expects[held[i].key].outcome != OUT_CLOSED) begin
              fail($sformatf("walker cancelled fn %0d cid %0d", held[i].fn, expects[held[i].key].cid
                   ));
            end
            front_closed++;
            io_out--;
          end
          held.delete(i);
          freed = 1'b1;
          break;
        end
      end
      for (int i = 0; i < held.size(); i++) begin
        if (!released && !held[i].released && !held[i].hold && held[i].release_cycle <= cycle
            && !ctrl_all_fn_state[held[i].fn].disabling) begin
          bit error;
          logic [7:0] code;
          error = chance(list_error_pct);
          code  = chance(50) ? ERR_LIST_READ : ERR_LIST_ENTRY;
          walk_parse_release_valid <= 1'b1;
          walk_parse_release_slot  <= held[i].slot;
          walk_parse_release_error <= error;
          walk_parse_release_code  <= code;
          held[i].released = 1'b1;
          list_releases++;
          held[i].free_cycle = cycle + longint'($urandom_range(20, 200));
          released = 1'b1;
          if (error) begin
            expects[held[i].key].list_error = 1'b1;
            expects[held[i].key].list_code  = code;
            if (!expects[held[i].key].admin) begin
              expects[held[i].key].outcome = OUT_ERR;
              expects[held[i].key].h2d = 1'b0;
            end
          end
        end
      end
    end

    cmd_ready <= chance(cmd_ready_pct);
    mbx_ready <= chance(mbx_ready_pct);
    err_parse_ready <= chance(err_ready_pct);
    walk_parse_reg_ready <= chance(reg_ready_pct);
    rd_parse_release_ready <= chance(rd_ready_pct);
  endtask

  // Completions from the back end and firmware
  initial begin
    cpl_parse_claim_valid = 1'b0;
    cpl_parse_claim_tag = '0;
    cpl_parse_free_valid = 1'b0;
    cpl_parse_free_tag = '0;
    forever begin
      @(posedge clk);
      if (complete_on && to_complete.size() != 0 && chance(30)) begin
        int unsigned pick;
        int unsigned tag;
        owned_t o;
        pick = $urandom % to_complete.size();
        tag = to_complete[pick];
        o = owned[tag];
        if (!o.keep && !rd_due.exists(tag)) begin
          to_complete.delete(pick);
          complete_tag(tag);
        end
      end
    end
  end

  // SQ to CQ binding and CQ generations the bench presents
  function automatic int bound_cq(input int unsigned gq);
    return int'((gq * 5 + 1) % NUM_QUEUES);
  endfunction

  function automatic int cq_generation(input int cq);
    return (cq * 3 + 2) % (1 << CQ_GEN_W);
  endfunction

  task automatic complete_tag(input int unsigned tag);
    owned_t o;
    o = owned[tag];
    cpl_parse_claim_valid <= 1'b1;
    cpl_parse_claim_tag   <= TAG_W'(tag);
    @(posedge clk);
    cpl_parse_claim_valid <= 1'b0;
    repeat (CLAIM_LATENCY) @(posedge clk);
    if (!parse_cpl_claim_rsp_valid || !parse_cpl_claim_rsp.owned) begin
      fail($sformatf("claim of owned tag %0d refused", tag));
    end
    if (parse_cpl_claim_rsp.stale != o.stale) begin
      fail($sformatf(
           "claim of tag %0d answered stale %0d, expected %0d",
           tag,
           parse_cpl_claim_rsp.stale,
           o.stale
           ));
    end
    if (parse_cpl_claim_rsp.entry.fn != FN_W'(o.fn) || parse_cpl_claim_rsp.entry.cid != o.cid
        || parse_cpl_claim_rsp.entry.opcode != o.opcode) begin
      fail($sformatf("claim of tag %0d returned another command", tag));
    end
    if (int'(parse_cpl_claim_rsp.entry.cq_gq) != bound_cq(o.gq) ||
        int'(parse_cpl_claim_rsp.entry.cq_gen) != cq_generation(bound_cq(o.gq))) begin
      fail($sformatf("claim of tag %0d bound to CQ %0d generation %0d, expected %0d and %0d", tag,
                     parse_cpl_claim_rsp.entry.cq_gq, parse_cpl_claim_rsp.entry.cq_gen,
                     bound_cq(o.gq), cq_generation(bound_cq(o.gq))));
    end
    if (o.stale) begin
      stale_answers++;
    end
    cpl_parse_free_valid <= 1'b1;
    cpl_parse_free_tag   <= TAG_W'(tag);
    @(posedge clk);
    while (!parse_cpl_free_ready) begin
      @(posedge clk);
    end
    cpl_parse_free_valid <= 1'b0;
    owned.delete(tag);
    if (tag >= ADMIN_TAG_BASE) admin_out[o.fn]--;
    else io_out--;
  endtask

  // Start a disable of one function and mark its released tags
  task automatic begin_disable(input int unsigned fn);
    ctrl_all_fn_state[fn].disabling <= 1'b1;
    ctrl_all_fn_state[fn].epoch <= epoch_of[fn] + 1'b1;
    epoch_of[fn] = epoch_of[fn] + 1'b1;
    foreach (owned[tag]) begin
      if (owned[tag].fn == fn) begin
        owned[tag].stale = 1'b1;
      end
    end
    @(posedge clk);
  endtask

  // Disable a function and wait for its idle output within the bound
  task automatic disable_until_idle(input int unsigned fn, input string held);
    int unsigned waited;
    begin_disable(fn);
    waited = 0;
    while (!parse_ctrl_fn_idle[fn]) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_BOUND) begin
        fail($sformatf("function %0d not idle %0d cycles after its disable, %s", fn, waited, held));
      end
    end
    $display("tb_mbo_cmd_parse: function %0d idle %0d cycles after its disable", fn, waited);
  endtask

  // Wait for the idle output, then enable the function again
  task automatic finish_disable(input int unsigned fn);
    int unsigned waited;
    waited = 0;
    repeat (2) @(posedge clk);
    while (!parse_ctrl_fn_idle[fn]) begin
      @(posedge clk);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        fail($sformatf("function %0d never idle after its disable", fn));
      end
    end
    ctrl_all_fn_state[fn].disabling <= 1'b0;
    ctrl_all_fn_state[fn].ready <= 1'b0;
    repeat (4) @(posedge clk);
    ctrl_all_fn_state[fn].ready <= 1'b1;
    @(posedge clk);
  endtask

  // Wait until nothing moves, then check pools and idle outputs
  task automatic settle(input string phase);
    int unsigned waited;
    int unsigned io_owned;
    int unsigned admin_owned[MAX_FUNCS];
    waited = 0;
    while (to_send.size() != 0 || (complete_on && to_complete.size() != 0) || held.size() != 0
           || cmd_valid || mbx_valid || parse_err_valid || !(&parse_ctrl_fn_idle)) begin
      @(posedge clk);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        fail($sformatf(
             "%s did not settle: %0d to send, %0d to complete, %0d held",
             phase,
             to_send.size(),
             to_complete.size(),
             held.size()
             ));
      end
    end
    repeat (40) @(posedge clk);
    io_owned = 0;
    foreach (admin_owned[f]) admin_owned[f] = 0;
    foreach (owned[tag]) begin
      if (tag < ADMIN_TAG_BASE) io_owned++;
      else admin_owned[owned[tag].fn]++;
    end
    if (parse_all_io_free != TAG_W'(IO_TAG_COUNT - io_owned)) begin
      fail($sformatf("%s: %0d free I/O tags with %0d owned", phase, parse_all_io_free, io_owned));
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (parse_all_admin_free[f] != 7'(ADMIN_PER_FUNC - admin_owned[f])) begin
        fail($sformatf(
             "%s: function %0d has %0d free admin tags with %0d owned",
             phase,
             f,
             parse_all_admin_free[f],
             admin_owned[f]
             ));
      end
    end
    if (check_due.size() != 0) begin
      fail($sformatf("%s: %0d entries never reported as checked", phase, check_due.size()));
    end
    if (entry_done_count != entries_sent) begin
      fail($sformatf(
           "%s: %0d entry done pulses for %0d entries", phase, entry_done_count, entries_sent));
    end
    foreach (expects[key]) begin
      if (!expects[key].seen && expects[key].outcome != OUT_SILENT
          && expects[key].outcome != OUT_CLOSED) begin
        fail($sformatf(
             "%s: command fn %0d cid %0d never delivered (expected %0d)",
             phase,
             expects[key].fn,
             expects[key].cid,
             expects[key].outcome
             ));
      end
    end
    if (rd_due.size() != 0 || rd_seen.size() != 0) begin
      fail($sformatf(
           "%s: %0d read releases missing, %0d without a command",
           phase,
           rd_due.size(),
           rd_seen.size()
           ));
    end
    $display(
        "tb_mbo_cmd_parse: %s settled, %0d entries, %0d outputs, %0d tags closed here, %0d stale answers",
        phase, entries_sent, outputs_seen, front_closed, stale_answers);
  endtask

  // Disable behind a held command stream
  // Entries of one function that have not been offered are closed at the disable, wherever they
  // wait, so the function becomes idle with the other function's commands still held. Their tags
  // return to the pools, no record or release is sent for them, and a discarded entry keeps its
  // record. Admin entries do not wait behind held I/O entries, and the other function's commands
  // leave in order once the stream moves.
  localparam int HELD_OTHER_IO = 3;
  localparam int HELD_OTHER_ADMIN = 2;
  localparam int IDLE_BOUND = TAGS + 200;

  function automatic int unsigned owned_io();
    int unsigned count;
    count = 0;
    foreach (owned[tag]) if (tag < ADMIN_TAG_BASE) count++;
    return count;
  endfunction

  function automatic int unsigned owned_admin(input int unsigned fn);
    int unsigned count;
    count = 0;
    foreach (owned[tag]) if (tag >= ADMIN_TAG_BASE && owned[tag].fn == fn) count++;
    return count;
  endfunction

  task automatic held_stream_phase(input int unsigned other, input int unsigned victim);
    int unsigned closed_io;
    int unsigned closed_admin;
    int unsigned io_free_expect;
    int unsigned admin_free_expect;
    logic [15:0] other_admin_cid;

    $display("tb_mbo_cmd_parse: disable of function %0d behind held commands of function %0d",
             victim, other);
    complete_on   = 1'b0;
    cmd_ready_pct = 0;
    mbx_ready_pct = 100;
    order_watch   = 1'b1;
    order_fn      = other;
    order_expect.delete();

    // Hold I/O entries of the other function, then queue the victim's behind them
    for (int n = 0; n < HELD_OTHER_IO; n++) begin
      order_expect.push_back(16'(next_cid));
      make_entry(other, 1, OP_IO_READ, 8, 0, 0, epoch_of[other], OUT_CMD);
    end
    make_entry(victim, 1, OP_IO_READ, 8, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 2, OP_IO_WRITE, 4, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 1, OP_IO_BAD, 1, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 1, OP_IO_READ, 8, 1, 0, epoch_of[victim], OUT_DISCARD);
    closed_io = 3;

    // An admin entry of the other function passes the held I/O entries
    other_admin_cid = 16'(next_cid);
    make_entry(other, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[other], OUT_CMD);
    repeat (60) @(posedge clk);
    if (!expects[key_of(other, other_admin_cid)].seen) begin
      fail("admin entry waits behind held I/O entries");
    end
    if (!cmd_valid || cmd.fn != FN_W'(other) || to_send.size() != 0) begin
      fail("command stream not held with the entries queued");
    end

    // Hold the mailbox with admin entries of the other function ahead of the victim's
    mbx_ready_pct = 0;
    repeat (4) @(posedge clk);
    for (int n = 0; n < HELD_OTHER_ADMIN; n++) begin
      make_entry(other, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[other], OUT_CMD);
    end
    make_entry(victim, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[victim], OUT_CLOSED);
    closed_admin = 1;
    repeat (60) @(posedge clk);
    if (!mbx_valid || mbx.fn != FN_W'(other) || to_send.size() != 0) begin
      fail("mailbox not held with the entries queued");
    end

    // The victim must become idle while both outputs stay held
    disable_until_idle(victim, "behind held commands");
    repeat (10) @(posedge clk);
    if (!cmd_valid || cmd.fn != FN_W'(other) || !mbx_valid || mbx.fn != FN_W'(other)) begin
      fail("held outputs changed during the disable");
    end

    // Closed tags are back in the pools, and the held entries keep theirs
    io_free_expect = IO_TAG_COUNT - owned_io() - HELD_OTHER_IO;
    if (parse_all_io_free != TAG_W'(io_free_expect)) begin
      fail($sformatf(
           "%0d free I/O tags after the disable, expected %0d", parse_all_io_free, io_free_expect));
    end
    admin_free_expect = ADMIN_PER_FUNC - owned_admin(victim);
    if (parse_all_admin_free[victim] != 7'(admin_free_expect)) begin
      fail($sformatf(
           "%0d free admin tags of function %0d after the disable, expected %0d",
           parse_all_admin_free[victim],
           victim,
           admin_free_expect
           ));
    end
    admin_free_expect = ADMIN_PER_FUNC - owned_admin(other) - HELD_OTHER_ADMIN;
    if (parse_all_admin_free[other] != 7'(admin_free_expect)) begin
      fail($sformatf(
           "%0d free admin tags of function %0d, expected %0d",
           parse_all_admin_free[other],
           other,
           admin_free_expect
           ));
    end
    finish_disable(victim);
    io_out = io_out - closed_io;
    admin_out[victim] = admin_out[victim] - closed_admin;

    // Release the outputs
    cmd_ready_pct = 100;
    mbx_ready_pct = 100;
    complete_on = 1'b1;
    settle("held stream phase");
    if (order_expect.size() != 0) begin
      fail($sformatf("%0d held commands of function %0d never left", order_expect.size(), other));
    end
    order_watch = 1'b0;
  endtask

  // Disable with list releases waiting behind held outputs
  // The walker releases a list command of each class while the command stream and the mailbox
  // are held by commands of the same function. Both releases wait in the parser when the
  // disable begins, so they must be closed there. The function becomes idle with the outputs
  // still held, the list tags return to the pools and neither command ever leaves.
  task automatic held_release_phase(input int unsigned victim);
    int unsigned waited;
    int unsigned releases_before;
    int unsigned io_free_expect;
    int unsigned admin_free_expect;

    $display("tb_mbo_cmd_parse: disable of function %0d with list releases behind held outputs",
             victim);
    complete_on    = 1'b0;
    cmd_ready_pct  = 0;
    mbx_ready_pct  = 0;
    err_ready_pct  = 100;
    reg_ready_pct  = 100;
    rd_ready_pct   = 100;
    list_error_pct = 0;

    // Hold both outputs with commands of the function
    make_entry(victim, 1, OP_IO_READ, 8, 0, 0, epoch_of[victim], OUT_CMD);
    make_entry(victim, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[victim], OUT_CMD);
    repeat (60) @(posedge clk);
    if (!cmd_valid || !mbx_valid || to_send.size() != 0) begin
      fail("outputs not held by the function's commands");
    end

    // Queue a list write and a list log read and wait for their releases
    releases_before = list_releases;
    make_entry(victim, 2, OP_IO_WRITE, 32, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 0, OP_ADMIN_LOG, 1, 0, 0, epoch_of[victim], OUT_CLOSED);
    waited = 0;
    while (list_releases - releases_before < 2) begin
      @(posedge clk);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        fail($sformatf("%0d of 2 list commands released", list_releases - releases_before));
      end
    end
    repeat (20) @(posedge clk);

    // Disable with both releases waiting
    disable_until_idle(victim, "with list releases held");
    repeat (10) @(posedge clk);
    if (!cmd_valid || !mbx_valid) begin
      fail("held outputs changed during the disable");
    end

    // Only the two offered commands keep their tags
    io_free_expect = IO_TAG_COUNT - owned_io() - 1;
    if (parse_all_io_free != TAG_W'(io_free_expect)) begin
      fail($sformatf(
           "%0d free I/O tags after the disable, expected %0d", parse_all_io_free, io_free_expect));
    end
    admin_free_expect = ADMIN_PER_FUNC - owned_admin(victim) - 1;
    if (parse_all_admin_free[victim] != 7'(admin_free_expect)) begin
      fail($sformatf(
           "%0d free admin tags of function %0d after the disable, expected %0d",
           parse_all_admin_free[victim],
           victim,
           admin_free_expect
           ));
    end
    finish_disable(victim);
    io_out = io_out - 1;
    admin_out[victim] = admin_out[victim] - 1;

    // Release the outputs
    cmd_ready_pct  = 100;
    mbx_ready_pct  = 100;
    list_error_pct = 15;
    complete_on    = 1'b1;
    settle("held release phase");
  endtask

  // Saturated mix of both classes
  // Admin and I/O entries alternate at one a cycle with every output ready, so both dispatch
  // queues stay busy and the heads meet on the walker, the read mover and the error stream. The
  // command stream and the mailbox must each still carry one command every two cycles. Two heads
  // of a disabled function then close their tags in the same cycle.
  bit              rate_watch;
  int unsigned     rate_count [2];
  longint unsigned rate_first [2];
  longint unsigned rate_last  [2];

  always @(posedge clk) begin
    if (rst_n && rate_watch) begin
      if (cmd_valid && cmd_ready) begin
        if (rate_count[0] == 0) rate_first[0] = cycle;
        rate_last[0] = cycle;
        rate_count[0]++;
      end
      if (mbx_valid && mbx_ready) begin
        if (rate_count[1] == 0) rate_first[1] = cycle;
        rate_last[1] = cycle;
        rate_count[1]++;
      end
    end
  end

  task automatic saturated_phase();
    logic [7:0] admin_ops[3] = '{OP_ADMIN_IDENTIFY, OP_ADMIN_SET_FEATURES, OP_ADMIN_AER};
    logic [7:0] io_ops[3] = '{OP_IO_WRITE, OP_IO_READ, OP_IO_WRITE};
    int unsigned io_blocks[3] = '{8, 16, 1};
    int unsigned waited;
    string output_name[2] = '{"command stream", "mailbox"};

    $display("tb_mbo_cmd_parse: saturated mix, %0d admin and %0d I/O commands", SATURATED_PAIRS,
             SATURATED_PAIRS);
    complete_on   = 1'b0;
    cmd_ready_pct = 100;
    mbx_ready_pct = 100;
    err_ready_pct = 100;
    reg_ready_pct = 100;
    rd_ready_pct  = 100;
    clear_turns();
    rate_count = '{0, 0};
    rate_watch = 1'b1;
    for (int n = 0; n < SATURATED_PAIRS; n++) begin
      int unsigned fn;
      fn = n % NUM_FUNCS;
      make_entry(fn, 0, admin_ops[n%3], 1, 0, 0, epoch_of[fn], OUT_CMD);
      make_entry(fn, 1 + n % IOQ_PER_FUNC, io_ops[n%3], io_blocks[n%3], 0, 0, epoch_of[fn],
                 OUT_CMD);
    end
    waited = 0;
    while (rate_count[0] < SATURATED_PAIRS || rate_count[1] < SATURATED_PAIRS) begin
      @(posedge clk);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        fail($sformatf(
             "saturated mix delivered %0d commands and %0d admin commands",
             rate_count[0],
             rate_count[1]
             ));
      end
    end
    rate_watch = 1'b0;
    for (int o = 0; o < 2; o++) begin
      $display("tb_mbo_cmd_parse: %s carried %0d commands in %0d cycles", output_name[o],
               rate_count[o], rate_last[o] - rate_first[o] + 1);
      if (rate_last[o] - rate_first[o] > longint'(2 * (rate_count[o] - 1))) begin
        fail($sformatf("%s slower than one command every two cycles", output_name[o]));
      end
    end
    complete_on = 1'b1;
    settle("saturated mix");

    // Every kind of step with back-pressure
    // Held outputs let both heads wait at once, so they meet on each step.
    complete_on   = 1'b0;
    err_ready_pct = 30;
    reg_ready_pct = 50;
    rd_ready_pct  = 50;
    for (int n = 0; n < SATURATED_PAIRS; n++) begin
      int unsigned fn;
      fn = n % NUM_FUNCS;
      case (n % 4)
        0: begin
          make_entry(fn, 0, OP_ADMIN_AER, 1, 1, 0, epoch_of[fn], OUT_DISCARD);
          make_entry(fn, 1, OP_IO_BAD, 1, 0, 0, epoch_of[fn], OUT_CMD);
        end
        1: begin
          make_entry(fn, 0, OP_ADMIN_IDENTIFY, 1, 1, 0, epoch_of[fn], OUT_DISCARD);
          make_entry(fn, 1, OP_IO_READ, 8, 1, 0, epoch_of[fn], OUT_DISCARD);
        end
        2: begin
          make_entry(fn, 0, OP_ADMIN_SET_FEATURES, 1, 0, 0, epoch_of[fn], OUT_CMD);
          make_entry(fn, 1, OP_IO_WRITE, 8, 0, 0, epoch_of[fn], OUT_CMD);
        end
        default: begin
          make_entry(fn, 0, OP_ADMIN_IDENTIFY, 1, 0, 0, epoch_of[fn], OUT_CMD);
          make_entry(fn, 1, OP_IO_READ, 16, 0, 0, epoch_of[fn], OUT_CMD);
        end
      endcase
    end
    complete_on = 1'b1;
    settle("back-pressure mix");
    err_ready_pct = 100;
    reg_ready_pct = 100;
    rd_ready_pct  = 100;

    if (NUM_FUNCS > 1) begin
      close_both_heads(1, 2);
    end
    report_turns("saturated mix");
    for (int s = 0; s < STEPS; s++) begin
      // The stimulus does not yet line up two H2D releases in one cycle, so the read release
      // step is reported without a demand that the heads met on it.
      if (step_contended[s] == 0 && s != 3 && (s != 2 || NUM_FUNCS > 1)) begin
        fail($sformatf("the heads never met on the %s step", step_name[s]));
      end
    end
  endtask

  // Heads of a disabled function in both queues close their tags together
  task automatic close_both_heads(input int unsigned other, input int unsigned victim);
    int unsigned waited;
    $display("tb_mbo_cmd_parse: disable of function %0d with a head in each queue", victim);
    complete_on   = 1'b0;
    cmd_ready_pct = 0;
    mbx_ready_pct = 0;
    make_entry(other, 1, OP_IO_READ, 8, 0, 0, epoch_of[other], OUT_CMD);
    make_entry(other, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[other], OUT_CMD);
    make_entry(victim, 1, OP_IO_READ, 8, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[victim], OUT_CLOSED);
    repeat (60) @(posedge clk);
    if (!cmd_valid || !mbx_valid || to_send.size() != 0) begin
      fail("outputs not held with a head in each queue");
    end
    begin_disable(victim);
    waited = 0;
    while (!parse_ctrl_fn_idle[victim]) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_BOUND) begin
        fail($sformatf("function %0d not idle %0d cycles after its disable", victim, waited));
      end
    end
    finish_disable(victim);
    io_out = io_out - 1;
    admin_out[victim] = admin_out[victim] - 1;
    cmd_ready_pct = 100;
    mbx_ready_pct = 100;
    complete_on = 1'b1;
    settle("head close");
  endtask

  // Load the opcode and namespace tables
  // The valid bit is cleared once after the last write. Clearing and setting it again in one
  // time step loses the second write under the simulator's timing mode.
  task automatic load_tables();
    mbo_opcode_ent_t op;
    op = '{
        fixed_dwords: 22'(IDENTIFY_DWORDS),
        len_rule: LEN_FIXED,
        dir: DIR_D2H,
        supported: 1'b1
    };
    write_cfg(CFG_OPCODE_ADMIN, 0, OP_ADMIN_IDENTIFY, 32'(op));
    op = '{fixed_dwords: 22'(LOG_DWORDS), len_rule: LEN_FIXED, dir: DIR_D2H, supported: 1'b1};
    write_cfg(CFG_OPCODE_ADMIN, 0, OP_ADMIN_LOG, 32'(op));
    op = '{fixed_dwords: '0, len_rule: LEN_NONE, dir: DIR_NONE, supported: 1'b1};
    write_cfg(CFG_OPCODE_ADMIN, 0, OP_ADMIN_AER, 32'(op));
    op = '{
        fixed_dwords: 22'(FEATURE_DWORDS),
        len_rule: LEN_FIXED,
        dir: DIR_H2D,
        supported: 1'b1
    };
    write_cfg(CFG_OPCODE_ADMIN, 0, OP_ADMIN_SET_FEATURES, 32'(op));
    op = '{fixed_dwords: '0, len_rule: LEN_BLOCKS, dir: DIR_H2D, supported: 1'b1};
    write_cfg(CFG_OPCODE_IO, 0, OP_IO_WRITE, 32'(op));
    op = '{fixed_dwords: '0, len_rule: LEN_BLOCKS, dir: DIR_D2H, supported: 1'b1};
    write_cfg(CFG_OPCODE_IO, 0, OP_IO_READ, 32'(op));
    op = '{fixed_dwords: '0, len_rule: LEN_NONE, dir: DIR_NONE, supported: 1'b1};
    write_cfg(CFG_OPCODE_IO, 0, OP_IO_FLUSH, 32'(op));
    for (int f = 0; f < NUM_FUNCS; f++) begin
      write_cfg(CFG_NAMESPACE, f, 0, 32'h1);
    end
    ctrl_all_cfg_wr_valid <= 1'b0;
  endtask

  task automatic write_cfg(input mbo_cfg_target_e target, input int unsigned fn,
                           input int unsigned index, input logic [31:0] data);
    ctrl_all_cfg_wr_valid <= 1'b1;
    ctrl_all_cfg_wr <= '{target: target, fn: FN_W'(fn), index: 9'(index), data: data};
    @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    int unsigned wrap_tag;
    int unsigned victim;
    int unsigned other;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_mbo_cmd_parse: seed %0d, %0d functions, %0d tags of which %0d I/O", seed,
             NUM_FUNCS, TAGS, IO_TAG_COUNT);

    rst_n = 1'b0;
    fetch_parse_sqe_valid = 1'b0;
    fetch_parse_sqe = '0;
    qctx_parse_sq_valid = '1;
    qctx_parse_sq_deleting = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qctx_parse_sq_cq[q]  = GQ_W'(bound_cq(q));
      qctx_parse_cq_gen[q] = CQ_GEN_W'(cq_generation(q));
    end
    ctrl_all_cfg_wr_valid = 1'b0;
    ctrl_all_cfg_wr = '0;
    regs_all_cc = '0;
    cmd_ready = 1'b0;
    mbx_ready = 1'b0;
    err_parse_ready = 1'b0;
    walk_parse_reg_ready = 1'b0;
    walk_parse_release_valid = 1'b0;
    walk_parse_release_slot = '0;
    walk_parse_release_error = 1'b0;
    walk_parse_release_code = '0;
    walk_parse_slot_free_valid = 1'b0;
    walk_parse_slot_free_slot = '0;
    rd_parse_release_ready = 1'b0;
    for (int f = 0; f < MAX_FUNCS; f++) begin
      epoch_of[f] = EPOCH_W'(f);
      ctrl_all_fn_state[f] = '{
          resetting: 1'b0,
          ready: 1'b1,
          disabling: 1'b0,
          quiesce: 1'b0,
          epoch: epoch_of[f]
      };
    end
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    foreach (admin_out[f]) admin_out[f] = 0;
    io_out = 0;
    list_releases = 0;
    cmd_hand_heard = 1'b0;
    mbx_hand_heard = 1'b0;
    rate_watch = 1'b0;
    clear_turns();
    order_watch = 1'b0;
    order_fn = 0;
    cmd_ready_pct = 70;
    mbx_ready_pct = 70;
    err_ready_pct = 60;
    reg_ready_pct = 70;
    rd_ready_pct = 70;
    list_error_pct = 15;
    complete_on = 1'b1;
    walker_hold = 1'b0;
    next_cid = 1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    load_tables();

    // Random traffic with lists, list errors and back-pressure
    $display("tb_mbo_cmd_parse: random phase, %0d entries", RANDOM_ENTRIES);
    for (int n = 0; n < RANDOM_ENTRIES; n++) begin
      random_entry($urandom % NUM_FUNCS);
      while (to_send.size() > 8) @(posedge clk);
    end
    settle("random phase");
    admin_phase();

    // Disable with tags at every owner
    // A function holds released tags (back end, mailbox and error record) and list commands
    // that the walker has not released when its disable begins.
    victim = NUM_FUNCS > 1 ? 3 : 0;
    other  = NUM_FUNCS > 1 ? 1 : 0;
    $display("tb_mbo_cmd_parse: disable of function %0d with tags at every owner", victim);
    complete_on   = 1'b0;
    cmd_ready_pct = 100;
    mbx_ready_pct = 100;
    err_ready_pct = 100;
    reg_ready_pct = 100;
    rd_ready_pct  = 100;
    front_closed  = 0;
    stale_answers = 0;
    make_entry(victim, 1, OP_IO_READ, 8, 0, 0, epoch_of[victim], OUT_CMD);
    make_entry(victim, 1, OP_IO_BAD, 1, 0, 0, epoch_of[victim], OUT_CMD);
    make_entry(victim, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[victim], OUT_CMD);
    make_entry(victim, 0, OP_ADMIN_AER, 1, 0, 0, epoch_of[victim], OUT_CMD);
    repeat (60) @(posedge clk);
    walker_hold = 1'b1;
    make_entry(victim, 2, OP_IO_WRITE, 64, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 2, OP_IO_READ, 40, 0, 0, epoch_of[victim], OUT_CLOSED);
    make_entry(victim, 0, OP_ADMIN_IDENTIFY, 1, 0, 0, epoch_of[victim], OUT_MBX);
    repeat (60) @(posedge clk);
    if (held.size() != 2 || outputs_seen == 0) begin
      fail($sformatf("%0d list commands held before the disable", held.size()));
    end
    begin_disable(victim);
    finish_disable(victim);
    walker_hold = 1'b0;
    if (front_closed != 2) begin
      fail($sformatf("%0d list tags closed by the front end, expected 2", front_closed));
    end
    wrap_tag = 0;
    foreach (owned[tag]) begin
      if (owned[tag].fn == victim && tag >= ADMIN_TAG_BASE && wrap_tag == 0) begin
        wrap_tag = tag;
        owned[tag].keep = 1'b1;
      end
    end
    if (wrap_tag == 0) begin
      fail("no admin tag of the function held by firmware");
    end

    // Disable again until the epoch wraps with one tag still held by firmware
    $display("tb_mbo_cmd_parse: %0d disables while tag %0d stays with firmware", WRAP_DISABLES,
             wrap_tag);
    for (int n = 1; n < WRAP_DISABLES; n++) begin
      make_entry(victim, 1, OP_IO_WRITE, 4, 0, 0, epoch_of[victim], OUT_CMD);
      repeat (30) @(posedge clk);
      begin_disable(victim);
      finish_disable(victim);
    end
    if (epoch_of[victim] != EPOCH_W'(victim + WRAP_DISABLES)) begin
      fail("epoch did not wrap");
    end
    owned[wrap_tag].keep = 1'b0;
    complete_on = 1'b1;
    settle("wrap phase");
    if (stale_answers == 0) begin
      fail("no stale claim answers");
    end

    held_release_phase(victim);
    if (NUM_FUNCS > 1) begin
      held_stream_phase(other, victim);
    end
    report_turns("earlier phases");
    saturated_phase();

    if (error_count == 0) begin
      $display("PASS tb_mbo_cmd_parse");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(longint'(CLOCK_PERIOD) * WATCHDOG_CYCLES);
    fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
  end

endmodule
