// Command parser and dispatcher

module mbo_cmd_parse
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter int IO_TAG_COUNT = IO_TAGS,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Fetched entries
    input  logic     fetch_parse_sqe_valid,
    output logic     parse_fetch_sqe_ready,
    output logic     parse_fetch_io_ready,
    output logic     parse_fetch_admin_ready,
    input  mbo_sqe_t fetch_parse_sqe,

    // Queue, function and register state
    input logic          [NUM_QUEUES-1:0]               qctx_parse_sq_valid,
    input logic          [NUM_QUEUES-1:0]               qctx_parse_sq_deleting,
    input logic          [NUM_QUEUES-1:0][    GQ_W-1:0] qctx_parse_sq_cq,
    input logic          [NUM_QUEUES-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen,
    input mbo_fn_state_t [ MAX_FUNCS-1:0]               ctrl_all_fn_state,
    input logic                                         ctrl_all_cfg_wr_valid,
    input mbo_cfg_wr_t                                  ctrl_all_cfg_wr,
    input mbo_cc_t       [ MAX_FUNCS-1:0]               regs_all_cc,

    // Entries past the queue check
    output logic            parse_qctx_checked_valid,
    output logic [GQ_W-1:0] parse_qctx_checked_gq,

    // Tag pool state
    output logic                                 parse_arb_entry_done_valid,
    output mbo_entry_done_t                      parse_arb_entry_done,
    output logic                                 parse_arb_free_stale,
    output logic            [    TAG_W-1:0]      parse_all_io_free,
    output logic            [MAX_FUNCS-1:0][6:0] parse_all_admin_free,
    output logic            [MAX_FUNCS-1:0]      parse_ctrl_fn_idle,

    // Command stream
    output logic     cmd_valid,
    input  logic     cmd_ready,
    output mbo_cmd_t cmd,

    // Admin mailbox
    output logic     mbx_valid,
    input  logic     mbx_ready,
    output mbo_mbx_t mbx,

    // PRP walker
    output logic                           parse_walk_reg_valid,
    input  logic                           walk_parse_reg_ready,
    output mbo_prp_reg_t                   parse_walk_reg,
    input  logic                           walk_parse_release_valid,
    input  logic         [LIST_SLOT_W-1:0] walk_parse_release_slot,
    input  logic                           walk_parse_release_error,
    input  logic         [            7:0] walk_parse_release_code,
    input  logic                           walk_parse_slot_free_valid,
    input  logic         [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,
    output logic                           parse_walk_cmd_hand_valid,
    output logic         [      TAG_W-1:0] parse_walk_cmd_hand_tag,
    output logic                           parse_walk_mbx_hand_valid,
    output logic         [      TAG_W-1:0] parse_walk_mbx_hand_tag,

    // Read mover
    output logic             parse_rd_release_valid,
    input  logic             rd_parse_release_ready,
    output mbo_h2d_release_t parse_rd_release,

    // Completion engine
    input  logic                           cpl_parse_claim_valid,
    output logic                           parse_cpl_claim_ready,
    input  logic               [TAG_W-1:0] cpl_parse_claim_tag,
    output logic                           parse_cpl_claim_rsp_valid,
    output mbo_cpl_claim_rsp_t             parse_cpl_claim_rsp,
    input  logic                           cpl_parse_free_valid,
    output logic                           parse_cpl_free_ready,
    input  logic               [TAG_W-1:0] cpl_parse_free_tag,

    // Error records
    output logic         parse_err_valid,
    input  logic         err_parse_ready,
    output mbo_err_rec_t parse_err_record
);

  localparam int IO_DEPTH = 6;
  localparam int ADMIN_DEPTH = 6;
  localparam int IO_CREDIT_W = $clog2(IO_DEPTH + 1);
  localparam int ADMIN_CREDIT_W = $clog2(ADMIN_DEPTH + 1);
  localparam int PIPE_COUNT_W = $clog2(IO_DEPTH + ADMIN_DEPTH + 1);
  localparam int LEAVE_SOURCES = 2 * DISP_QUEUES;
  localparam int OPCODE_TABLE_DEPTH = 2 << OPCODE_W;
  localparam int OPCODE_ADDR_W = OPCODE_W + 1;
  localparam int OPCODE_ENT_W = $bits(mbo_opcode_ent_t);
  localparam int NS_ENT_W = $bits(mbo_ns_ent_t);
  localparam int FN_SEL_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int NS_SEL_W = $clog2(NS_PER_FUNC);
  localparam int GQ_SEL_W = $clog2(NUM_QUEUES);
  localparam int NSID_FIELD_W = 32;
  localparam int CDW_W = 32;
  localparam int PAGE_SHIFT_MIN = 12;
  localparam int LBA_SHIFT_MIN = 9;
  localparam int MAX_XFER_SHIFT = $clog2(MAX_XFER_BYTES);
  localparam int BLOCK_COUNT_SHIFT = MAX_XFER_SHIFT - LBA_SHIFT_MIN;
  localparam int DWORD_SHIFT = 2;
  localparam int DWORD_COUNT_W = MAX_XFER_SHIFT - DWORD_SHIFT;
  localparam int MAX_XFER_DWORDS = MAX_XFER_BYTES >> DWORD_SHIFT;
  localparam int PAGE_OFFSET_W = PAGE_SHIFT_MIN + MPS_MAX;
  localparam int END_W = LEN_W + 1;
  localparam int LBADS_W = 2;
  localparam int PRP1_ALIGN_W = 2;
  localparam int PRP2_LIST_ALIGN_W = 3;

  typedef struct packed {
    mbo_sqe_t                 entry;
    logic                     admin;
    logic                     op_valid;
    mbo_opcode_ent_t          op;
    logic                     ns_ok;
    logic [LBADS_W-1:0]       lbads;
    logic                     field_bad;
    logic [MPS_W-1:0]         mps;
    logic                     supported;
    logic                     ns_bad;
    logic                     over;
    logic [LEN_W-1:0]         length;
    logic [PAGE_OFFSET_W-1:0] prp1_offset;
    logic                     prp1_low_bad;
    logic                     prp2_page_bad;
    logic                     prp2_low_bad;
    logic [END_W-1:0]         end_offset;
    logic                     discard;
    logic [7:0]               code;
    logic                     has_data;
    logic                     list;
  } parse_stage_t;

  // Tables
  logic            [OPCODE_TABLE_DEPTH-1:0]                   opcode_valid;
  mbo_ns_ent_t     [         NUM_FUNCS-1:0][ NS_PER_FUNC-1:0] ns_table;
  logic                                                       opcode_write;
  logic                                                       cfg_fn_in_build;
  logic            [     OPCODE_ADDR_W-1:0]                   opcode_waddr;
  logic            [     OPCODE_ADDR_W-1:0]                   opcode_raddr;
  mbo_opcode_ent_t                                            opcode_rdata_s1;

  // Pipeline
  logic                                                       accept;
  logic                                                       accept_admin;
  logic            [       IO_CREDIT_W-1:0]                   io_credit_used;
  logic            [    ADMIN_CREDIT_W-1:0]                   admin_credit_used;
  logic                                                       failed_s5;
  logic                                                       valid_s1;
  logic                                                       valid_s2;
  logic                                                       valid_s3;
  logic                                                       valid_s4;
  logic                                                       valid_s5;
  parse_stage_t                                               stage_s0;
  parse_stage_t                                               stage_s1;
  parse_stage_t                                               stage_s2;
  parse_stage_t                                               stage_s3;
  parse_stage_t                                               stage_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every stage carries the whole record, and the fields no later step reads are trimmed
  // by synthesis.
  parse_stage_t                                               stage_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  parse_stage_t                                               next_s1;
  parse_stage_t                                               next_s2;
  parse_stage_t                                               next_s3;
  parse_stage_t                                               next_s4;

  // Allocation and dispatch
  logic                                                       take_s5;
  logic            [         NUM_FUNCS-1:0]                   fn_hit_s5;
  mbo_cmd_ent_t                                               table_entry_s5;
  logic            [             TAG_W-1:0]                   tag_s5;
  parse_disp_t                                                disp_s5;
  logic            [       DISP_QUEUES-1:0]                   disp_return;
  logic            [       DISP_QUEUES-1:0]                   disp_leave;
  logic            [       DISP_QUEUES-1:0][        FN_W-1:0] disp_leave_fn;
  logic            [       DISP_QUEUES-1:0]                   disp_drain;
  logic            [       DISP_QUEUES-1:0][        FN_W-1:0] disp_drain_fn;
  logic            [     LEAVE_SOURCES-1:0]                   leave_valid_d1;
  logic            [     LEAVE_SOURCES-1:0][        FN_W-1:0] leave_fn_d1;
  logic            [      BACK_SOURCES-1:0]                   back_valid;
  logic            [      BACK_SOURCES-1:0][       TAG_W-1:0] back_tag;
  logic            [      BACK_SOURCES-1:0][        FN_W-1:0] back_fn;
  logic                                                       front_free_valid;
  mbo_tag_free_t                                              front_free;

  // Function state
  logic            [         MAX_FUNCS-1:0][     EPOCH_W-1:0] fn_epoch;
  logic            [         NUM_FUNCS-1:0]                   fn_disabling;
  logic            [         NUM_FUNCS-1:0][PIPE_COUNT_W-1:0] pipe_count;
  logic            [         NUM_FUNCS-1:0]                   pipe_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  // The PF build ignores the function number.
  function automatic logic [FN_SEL_W-1:0] fn_select(input logic [FN_W-1:0] fn);
    return (NUM_FUNCS > 1) ? FN_SEL_W'(fn) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Load the tables from the configuration broadcast
  if (NUM_FUNCS < MAX_FUNCS) begin : g_cfg_fn_check
    assign cfg_fn_in_build = ctrl_all_cfg_wr.fn < FN_W'(NUM_FUNCS);
  end else begin : g_cfg_fn_all
    assign cfg_fn_in_build = 1'b1;
  end

  assign opcode_write = ctrl_all_cfg_wr_valid
      && ((ctrl_all_cfg_wr.target == CFG_OPCODE_ADMIN) || (ctrl_all_cfg_wr.target == CFG_OPCODE_IO));
  assign opcode_waddr = {
    ctrl_all_cfg_wr.target == CFG_OPCODE_ADMIN, ctrl_all_cfg_wr.index[OPCODE_W-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_valid <= '0;
      ns_table     <= '0;
    end else if (ctrl_all_cfg_wr_valid) begin
      if (opcode_write) begin
        opcode_valid[opcode_waddr] <= 1'b1;
      end
      if ((ctrl_all_cfg_wr.target == CFG_NAMESPACE) && cfg_fn_in_build) begin
        ns_table[fn_select(ctrl_all_cfg_wr.fn)][ctrl_all_cfg_wr.index[NS_SEL_W-1:0]] <=
            ctrl_all_cfg_wr.data[NS_ENT_W-1:0];
      end
    end
  end

  // Opcode entries live in RAM, their valid bits in flops.
  mbo_ram_1r1w #(
      .DEPTH(OPCODE_TABLE_DEPTH),
      .WIDTH(OPCODE_ENT_W)
  ) u_opcode_table (
      .clk  (clk),
      .re   (accept),
      .raddr(opcode_raddr),
      .rdata(opcode_rdata_s1),
      .we   (opcode_write),
      .waddr(opcode_waddr),
      .wdata(ctrl_all_cfg_wr.data[OPCODE_ENT_W-1:0])
  );

  // Accept an entry with room reserved in the queue of its class
  // The room of each class is also given to the fetcher, which offers an entry only to a class
  // with room, so a full class never holds entries of the other behind it.
  assign accept_admin = fetch_parse_sqe.qid == '0;
  assign parse_fetch_io_ready = io_credit_used < IO_CREDIT_W'(IO_DEPTH);
  assign parse_fetch_admin_ready = admin_credit_used < ADMIN_CREDIT_W'(ADMIN_DEPTH);
  assign parse_fetch_sqe_ready = accept_admin ? parse_fetch_admin_ready : parse_fetch_io_ready;
  assign accept = fetch_parse_sqe_valid && parse_fetch_sqe_ready;
  assign failed_s5 = valid_s5 && stage_s5.entry.failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_credit_used    <= '0;
      admin_credit_used <= '0;
    end else begin
      io_credit_used <= io_credit_used + IO_CREDIT_W'(accept && !accept_admin)
          - IO_CREDIT_W'(disp_return[DISP_IO]) - IO_CREDIT_W'(failed_s5 && !stage_s5.admin);
      admin_credit_used <= admin_credit_used + ADMIN_CREDIT_W'(accept && accept_admin)
          - ADMIN_CREDIT_W'(disp_return[DISP_ADMIN])
          - ADMIN_CREDIT_W'(failed_s5 && stage_s5.admin);
    end
  end

  // Register the dispatch leaves
  // A tagged head retires or a stale entry is drained. The count falls a cycle later, which can
  // only delay an idle indication. A discarded entry leaves the count at S5, because it owns no
  // tag and its record may follow the disable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_valid_d1 <= '0;
      leave_fn_d1    <= '0;
    end else begin
      leave_valid_d1 <= {disp_drain, disp_leave};
      leave_fn_d1    <= {disp_drain_fn, disp_leave_fn};
    end
  end

  // Count entries of each function in the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        logic [PIPE_COUNT_W-1:0] leaving;
        logic                    enter;
        enter   = accept && (fn_select(fetch_parse_sqe.fn) == FN_SEL_W'(f));
        leaving = PIPE_COUNT_W'((failed_s5 || (valid_s5 && stage_s5.discard)) && fn_hit_s5[f]);
        for (int s = 0; s < LEAVE_SOURCES; s++) begin
          leaving = leaving +
              PIPE_COUNT_W'(leave_valid_d1[s] && (fn_select(leave_fn_d1[s]) == FN_SEL_W'(f)));
        end
        pipe_count[f] <= pipe_count[f] + PIPE_COUNT_W'(enter) - leaving;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      pipe_idle[f]    = pipe_count[f] == '0;
      fn_disabling[f] = ctrl_all_fn_state[f].disabling;
    end
    // Take the epochs of the build's functions only
    // The control block drives the other functions with zeros, so the epoch checks on the walker
    // registration path fold to one function in the PF build.
    fn_epoch = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_epoch[f] = ctrl_all_fn_state[f].epoch;
    end
  end

  // S0 look up the opcode
  assign opcode_raddr = {fetch_parse_sqe.qid == '0, fetch_parse_sqe.sqe[SQE_OPCODE_LSB+:OPCODE_W]};

  always_comb begin
    stage_s0          = '0;
    stage_s0.entry    = fetch_parse_sqe;
    stage_s0.admin    = fetch_parse_sqe.qid == '0;
    stage_s0.op_valid = opcode_valid[opcode_raddr];
  end

  // S1 take the table entries and field checks
  always_comb begin
    logic        [NSID_FIELD_W-1:0] nsid;
    logic        [    NS_SEL_W-1:0] ns_index;
    mbo_ns_ent_t                    ns_entry;
    logic        [       MPS_W-1:0] mps;

    nsid = stage_s1.entry.sqe[SQE_NSID_LSB+:NSID_FIELD_W];
    ns_index = NS_SEL_W'(nsid - 1'b1);
    ns_entry = ns_table[fn_select(stage_s1.entry.fn)][ns_index];
    mps = regs_all_cc[stage_s1.entry.fn].mps;

    next_s1 = stage_s1;
    next_s1.op = stage_s1.op_valid ? opcode_rdata_s1 : '0;
    next_s1.ns_ok = (nsid != '0) && (nsid <= NSID_FIELD_W'(NS_PER_FUNC)) && ns_entry.valid;
    next_s1.lbads = ns_entry.lbads;
    next_s1.field_bad = (stage_s1.entry.sqe[SQE_FUSE_LSB+:SQE_FUSE_W] != '0)
        || (stage_s1.entry.sqe[SQE_PSDT_LSB+:SQE_PSDT_W] != '0);
    next_s1.mps = (mps > MPS_W'(MPS_MAX)) ? MPS_W'(MPS_MAX) : mps;
  end

  // S2 length and PRP offsets
  always_comb begin
    logic [    SQE_NLB_W-1:0] nlb;
    logic [        CDW_W-1:0] cdw10;
    logic [PAGE_OFFSET_W-1:0] prp1;
    logic [PAGE_OFFSET_W-1:0] prp2;
    logic [PAGE_OFFSET_W-1:0] page_mask;
    logic                     has_rule;
    logic [        LEN_W-1:0] rule_length;
    logic                     rule_over;

    nlb       = stage_s2.entry.sqe[SQE_CDW12_LSB+:SQE_NLB_W];
    cdw10     = stage_s2.entry.sqe[SQE_CDW10_LSB+:CDW_W];
    prp1      = stage_s2.entry.sqe[SQE_PRP1_LSB+:PAGE_OFFSET_W];
    prp2      = stage_s2.entry.sqe[SQE_PRP2_LSB+:PAGE_OFFSET_W];
    page_mask = PAGE_OFFSET_W'((32'd1 << (PAGE_SHIFT_MIN + 32'(stage_s2.mps))) - 32'd1);
    has_rule  = (stage_s2.op.dir != DIR_NONE) && (stage_s2.op.len_rule != LEN_NONE);

    // Pick the length rule
    case (stage_s2.op.len_rule)
      LEN_BLOCKS: begin
        rule_length = LEN_W'((32'(nlb) + 32'd1) << (LBA_SHIFT_MIN + 32'(stage_s2.lbads)));
        rule_over   = (nlb >> (BLOCK_COUNT_SHIFT - 32'(stage_s2.lbads))) != '0;
      end
      LEN_FIXED: begin
        rule_length = LEN_W'(stage_s2.op.fixed_dwords << DWORD_SHIFT);
        rule_over   = stage_s2.op.fixed_dwords > $bits(stage_s2.op.fixed_dwords)'(MAX_XFER_DWORDS);
      end
      LEN_DWORDS: begin
        rule_length = LEN_W'((LEN_W'(cdw10[DWORD_COUNT_W-1:0]) + 1'b1) << DWORD_SHIFT);
        rule_over   = cdw10[CDW_W-1:DWORD_COUNT_W] != '0;
      end
      default: begin
        rule_length = '0;
        rule_over   = 1'b0;
      end
    endcase

    next_s2               = stage_s2;
    next_s2.supported     = stage_s2.op.supported && (stage_s2.op.dir != DIR_BIDI);
    next_s2.ns_bad        = (stage_s2.op.len_rule == LEN_BLOCKS) && !stage_s2.ns_ok;
    next_s2.length        = has_rule ? rule_length : '0;
    next_s2.over          = has_rule && rule_over;
    next_s2.prp1_offset   = prp1 & page_mask;
    next_s2.prp1_low_bad  = prp1[PRP1_ALIGN_W-1:0] != '0;
    next_s2.prp2_page_bad = (prp2 & page_mask) != '0;
    next_s2.prp2_low_bad  = prp2[PRP2_LIST_ALIGN_W-1:0] != '0;
  end

  // S3 end of the transfer within its pages
  always_comb begin
    next_s3            = stage_s3;
    next_s3.end_offset = END_W'(stage_s3.prp1_offset) + END_W'(stage_s3.length);
    next_s3.has_data   = stage_s3.length != '0;
  end

  // S4 page count, first failing check and queue state
  always_comb begin
    logic [   END_W-1:0] page;
    logic                two_page;
    logic                list;
    logic [         7:0] code;
    logic                fn_live;
    logic [GQ_SEL_W-1:0] gq;

    page = END_W'(1) << (PAGE_SHIFT_MIN + 32'(stage_s4.mps));
    two_page = stage_s4.has_data && (stage_s4.end_offset > page)
        && (stage_s4.end_offset <= (page << 1));
    list = stage_s4.has_data && (stage_s4.end_offset > (page << 1));
    fn_live = ctrl_all_fn_state[stage_s4.entry.fn].ready
        && !ctrl_all_fn_state[stage_s4.entry.fn].disabling
        && (ctrl_all_fn_state[stage_s4.entry.fn].epoch == stage_s4.entry.epoch);
    gq = GQ_SEL_W'(stage_s4.entry.gq);

    if (!stage_s4.supported) begin
      code = ERR_CMD_OPCODE;
    end else if (stage_s4.field_bad) begin
      code = ERR_CMD_FIELD;
    end else if (stage_s4.ns_bad) begin
      code = ERR_CMD_NAMESPACE;
    end else if (stage_s4.over) begin
      code = ERR_CMD_LENGTH;
    end else if (stage_s4.has_data && stage_s4.prp1_low_bad) begin
      code = ERR_CMD_PRP_OFFSET;
    end else if (two_page && stage_s4.prp2_page_bad) begin
      code = ERR_CMD_PRP_OFFSET;
    end else if (list && stage_s4.prp2_low_bad) begin
      code = ERR_CMD_PRP_OFFSET;
    end else begin
      code = ERR_NONE;
    end

    next_s4         = stage_s4;
    next_s4.list    = list;
    next_s4.discard = stage_s4.entry.drop || !qctx_parse_sq_valid[gq] || !fn_live;
    next_s4.code    = (!stage_s4.admin && qctx_parse_sq_deleting[gq]) ? ERR_CMD_SQ_DELETING : code;
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= accept;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_s1 <= stage_s0;
    end
    if (valid_s1) begin
      stage_s2 <= next_s1;
    end
    if (valid_s2) begin
      stage_s3 <= next_s2;
    end
    if (valid_s3) begin
      stage_s4 <= next_s3;
    end
    if (valid_s4) begin
      stage_s5 <= next_s4;
    end
  end

  // Bind the command to its SQ's CQ and that CQ's generation
  // The two lookups take a stage each, S3 for the CQ of the SQ and S4 for its generation.
  logic [    GQ_W-1:0] bind_cq_s4;
  logic [    GQ_W-1:0] bind_cq_s5;
  logic [CQ_GEN_W-1:0] bind_gen_s5;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      bind_cq_s4 <= qctx_parse_sq_cq[GQ_SEL_W'(stage_s3.entry.gq)];
    end
    if (valid_s4) begin
      bind_cq_s5  <= bind_cq_s4;
      bind_gen_s5 <= qctx_parse_cq_gen[GQ_SEL_W'(bind_cq_s4)];
    end
  end

  // Decode the S5 function
  // The per-function counters take a registered one-hot, which keeps the function number of S5
  // off a fanout of 64 compares.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_hit_s5 <= '0;
    end else if (valid_s4) begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        fn_hit_s5[f] <= fn_select(stage_s4.entry.fn) == FN_SEL_W'(f);
      end
    end
  end

  // Tell the queue contexts which SQ each checked entry came from
  // Every entry reaches S5 in the cycle after its check, so a waiting delete counts it there.
  assign parse_qctx_checked_valid = valid_s5;
  assign parse_qctx_checked_gq    = stage_s5.entry.gq;

  // S5 allocate a tag
  // A failed entry leaves here without a record, because the fetcher reported its read.
  assign take_s5 = !stage_s5.entry.failed && !stage_s5.discard;

  always_comb begin
    table_entry_s5        = '0;
    table_entry_s5.fn     = stage_s5.entry.fn;
    table_entry_s5.epoch  = stage_s5.entry.epoch;
    table_entry_s5.gq     = stage_s5.entry.gq;
    table_entry_s5.qid    = stage_s5.entry.qid;
    table_entry_s5.cid    = stage_s5.entry.sqe[SQE_CID_LSB+:SQE_CID_W];
    table_entry_s5.cq_gq  = bind_cq_s5;
    table_entry_s5.cq_gen = bind_gen_s5;
    table_entry_s5.opcode = stage_s5.entry.sqe[SQE_OPCODE_LSB+:OPCODE_W];
    table_entry_s5.dir    = stage_s5.op.dir;
    table_entry_s5.length = stage_s5.length;
  end

  mbo_cmd_parse_tags #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IO_TAG_COUNT(IO_TAG_COUNT)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .fn_disabling    (fn_disabling),
      .pipe_idle       (pipe_idle),
      .alloc_valid_s4  (valid_s4),
      .alloc_admin_s4  (stage_s4.admin),
      .alloc_fn_s4     (stage_s4.entry.fn),
      .alloc_valid_s5  (valid_s5),
      .alloc_take_s5   (take_s5),
      .alloc_admin_s5  (stage_s5.admin),
      .alloc_fn_s5     (stage_s5.entry.fn),
      .alloc_fn_hit_s5 (fn_hit_s5),
      .alloc_entry_s5  (table_entry_s5),
      .alloc_tag_s5    (tag_s5),
      .back_valid      (back_valid),
      .back_tag        (back_tag),
      .back_fn         (back_fn),
      .front_free_valid(front_free_valid),
      .front_free      (front_free),
      .claim_valid     (cpl_parse_claim_valid),
      .claim_tag       (cpl_parse_claim_tag),
      .claim_rsp_valid (parse_cpl_claim_rsp_valid),
      .claim_rsp       (parse_cpl_claim_rsp),
      .free_valid      (cpl_parse_free_valid),
      .free_tag        (cpl_parse_free_tag),
      .free_stale_s2   (parse_arb_free_stale),
      .entry_done_valid(parse_arb_entry_done_valid),
      .entry_done      (parse_arb_entry_done),
      .io_free         (parse_all_io_free),
      .admin_free      (parse_all_admin_free),
      .fn_idle         (parse_ctrl_fn_idle)
  );

  // Claims are taken every cycle, frees when the front end is not freeing a tag itself
  assign parse_cpl_claim_ready = 1'b1;
  assign parse_cpl_free_ready  = !front_free_valid;

  // Queue the entry for dispatch
  always_comb begin
    disp_s5          = '0;
    disp_s5.sqe      = stage_s5.entry.sqe;
    disp_s5.tag      = take_s5 ? tag_s5 : '0;
    disp_s5.fn       = stage_s5.entry.fn;
    disp_s5.qid      = stage_s5.entry.qid;
    disp_s5.epoch    = stage_s5.entry.epoch;
    disp_s5.length   = stage_s5.length;
    disp_s5.mps      = stage_s5.mps;
    disp_s5.code     = stage_s5.code;
    disp_s5.discard  = stage_s5.discard;
    disp_s5.admin    = stage_s5.admin;
    disp_s5.has_data = stage_s5.has_data;
    disp_s5.h2d      = stage_s5.op.dir == DIR_H2D;
    disp_s5.list     = stage_s5.list;
  end

  mbo_cmd_parse_dispatch #(
      .IO_DEPTH   (IO_DEPTH),
      .ADMIN_DEPTH(ADMIN_DEPTH),
      .NUM_FUNCS  (NUM_FUNCS)
  ) u_dispatch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .fn_epoch                  (fn_epoch),
      .disp_valid_s5             (valid_s5 && !stage_s5.entry.failed),
      .disp_s5                   (disp_s5),
      .disp_return               (disp_return),
      .disp_leave                (disp_leave),
      .disp_leave_fn             (disp_leave_fn),
      .disp_drain                (disp_drain),
      .disp_drain_fn             (disp_drain_fn),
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
      .parse_rd_release_valid    (parse_rd_release_valid),
      .rd_parse_release_ready    (rd_parse_release_ready),
      .parse_rd_release          (parse_rd_release),
      .parse_err_valid           (parse_err_valid),
      .err_parse_ready           (err_parse_ready),
      .parse_err_record          (parse_err_record),
      .back_valid                (back_valid),
      .back_tag                  (back_tag),
      .back_fn                   (back_fn),
      .front_free_valid          (front_free_valid),
      .front_free                (front_free)
  );

  // Tell the walker which commands have left on the command stream and the mailbox
  assign parse_walk_cmd_hand_valid = back_valid[BACK_CMD];
  assign parse_walk_cmd_hand_tag   = back_tag[BACK_CMD];
  assign parse_walk_mbx_hand_valid = back_valid[BACK_MBX];
  assign parse_walk_mbx_hand_tag   = back_tag[BACK_MBX];

endmodule
