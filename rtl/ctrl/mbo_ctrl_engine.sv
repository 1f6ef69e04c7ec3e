// Controller event engine

module mbo_ctrl_engine
  import mbo_pkg::*;
  import mbo_ctrl_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1
) (
    input logic clk,
    input logic rst_n,

    // CC events
    input  logic        regs_ctrl_cc_evt_valid,
    output logic        ctrl_regs_cc_evt_ready,
    input  mbo_cc_evt_t regs_ctrl_cc_evt,

    // Function state and created queues
    input mbo_ctrl_fn_t [ NUM_FUNCS-1:0] fn_all_state,
    input logic         [NUM_QUEUES-1:0] sq_created,
    input logic         [NUM_QUEUES-1:0] cq_created,

    // Queue context port
    input  mbo_ctrl_port_e       port_owner,
    input  logic                 op_done,
    input  logic           [3:0] qctx_ctrl_op_status,
    output logic                 engine_op_issue,
    output mbo_qop_t             engine_op,

    // Function-level reset
    // verilator lint_off UNUSEDSIGNAL
    // Requests for functions outside the build are ignored.
    input  logic [MAX_FUNCS-1:0] cfg_flr_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic [MAX_FUNCS-1:0] cfg_flr_done,

    // Idle inputs
    input logic [MAX_FUNCS-1:0] hport_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0] parse_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0] walk_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0] cpl_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0] intr_ctrl_fn_idle,

    // Engine state for the function table
    output mbo_ctrl_engine_e                  engine_state,
    output logic             [FN_INDEX_W-1:0] engine_fn_index,
    output logic                              engine_cc_en,
    output logic             [           1:0] engine_cc_shn,
    output logic                              engine_checks_ok,
    output logic                              engine_scan_take,
    output logic             [FN_INDEX_W-1:0] engine_scan_index,
    output logic                              engine_scan_shutdown_done,
    output logic             [ NUM_FUNCS-1:0] engine_flr_req,

    // Event records
    output logic         ctrl_err_valid,
    input  logic         err_ctrl_ready,
    output mbo_err_rec_t ctrl_err_record
);

  localparam int CC_FIFO_DEPTH = (NUM_FUNCS > 4) ? NUM_FUNCS : 4;
  localparam int REC_FIFO_DEPTH = 4;
  localparam int QID_INDEX_W = $clog2(QUEUES_PER_FUNC);
  localparam int SEARCH_GROUP = 16;
  localparam int SEARCH_MEMBER_W = $clog2(SEARCH_GROUP);
  localparam int SEARCH_GROUPS = (QUEUES_PER_FUNC + SEARCH_GROUP - 1) / SEARCH_GROUP;
  localparam int SEARCH_W = SEARCH_GROUPS * SEARCH_GROUP;

  // Global index of a queue of a function
  function automatic logic [GQ_W-1:0] queue_index(input logic [FN_W-1:0] fn,
                                                  input logic [QID_W-1:0] qid);
    return GQ_W'(fn * QUEUES_PER_FUNC) + GQ_W'(qid);
  endfunction

  // Lowest created queue of one search group
  typedef struct packed {
    logic                       found;
    logic [SEARCH_MEMBER_W-1:0] member;
  } search_group_t;

  // Event queue
  logic                                            cc_fifo_valid;
  logic                                            cc_fifo_pop;
  mbo_cc_evt_t                                     cc_fifo_out;
  // verilator lint_off UNUSEDSIGNAL
  // FIFO counts are not needed.
  logic             [ $clog2(CC_FIFO_DEPTH+1)-1:0] cc_fifo_count;
  logic             [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Event engine
  mbo_ctrl_engine_e                                eng_state;
  mbo_cc_evt_t                                     eng_evt;
  logic             [              FN_INDEX_W-1:0] eng_fn_index;
  logic                                            eng_enabling;
  logic             [                        31:0] eng_info;
  // verilator lint_off UNUSEDSIGNAL
  // Each lookup reads only the fields its decision needs.
  mbo_ctrl_fn_t                                    eng_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                            eng_issued;
  mbo_err_code_e                                   eng_code;
  logic                                            eng_checks_ok;
  logic             [         QUEUES_PER_FUNC-1:0] eng_sq_slice;
  logic             [         QUEUES_PER_FUNC-1:0] eng_cq_slice;
  search_group_t    [           SEARCH_GROUPS-1:0] eng_sq_group;
  search_group_t    [           SEARCH_GROUPS-1:0] eng_cq_group;
  search_group_t    [           SEARCH_GROUPS-1:0] eng_sq_group_s1;
  search_group_t    [           SEARCH_GROUPS-1:0] eng_cq_group_s1;
  logic                                            eng_scan_sq_found;
  logic                                            eng_scan_cq_found;
  logic             [             QID_INDEX_W-1:0] eng_scan_sq_qid;
  logic             [             QID_INDEX_W-1:0] eng_scan_cq_qid;
  logic                                            eng_target_is_cq;
  logic             [                    GQ_W-1:0] eng_target_gq;
  logic                                            eng_issue;
  mbo_qop_t                                        eng_op;

  // Deferred enable
  logic                                            defer_valid;
  mbo_cc_evt_t                                     defer_evt;
  // verilator lint_off UNUSEDSIGNAL
  // Each lookup reads only the fields its decision needs.
  mbo_ctrl_fn_t                                    defer_fn_state;
  mbo_ctrl_fn_t                                    head_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                            head_discard;
  logic                                            head_blocked;
  logic                                            head_defer;
  logic                                            defer_take;
  logic                                            head_take;

  // Function scan
  logic             [               NUM_FUNCS-1:0] idle_s1;
  logic             [               NUM_FUNCS-1:0] shutdown_idle_s1;
  logic             [              FN_INDEX_W-1:0] scan_fn_index;
  // verilator lint_off UNUSEDSIGNAL
  // Each lookup reads only the fields its decision needs.
  mbo_ctrl_fn_t                                    scan_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                            scan_idle;
  logic                                            scan_shutdown_idle;
  logic                                            scan_finish;
  logic                                            scan_shutdown_done;
  logic                                            scan_take;
  logic             [               NUM_FUNCS-1:0] flr_req_s1;

  // Records
  logic                                            rec_push;
  mbo_err_rec_t                                    rec_data;
  logic                                            rec_fifo_ready;

  // Accept cc events at once and serve them in order
  mbo_fifo #(
      .WIDTH($bits(mbo_cc_evt_t)),
      .DEPTH(CC_FIFO_DEPTH)
  ) u_cc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (regs_ctrl_cc_evt_valid),
      .in_ready (ctrl_regs_cc_evt_ready),
      .in_data  (regs_ctrl_cc_evt),
      .out_valid(cc_fifo_valid),
      .out_ready(cc_fifo_pop),
      .out_data (cc_fifo_out),
      .count    (cc_fifo_count)
  );

  // Look up the engine's, the oldest event's, the deferred event's and the scanned function
  assign eng_fn_index = FN_INDEX_W'(eng_evt.fn);

  always_comb begin
    eng_fn_state       = '0;
    head_fn_state      = '0;
    defer_fn_state     = '0;
    scan_fn_state      = '0;
    scan_idle          = 1'b0;
    scan_shutdown_idle = 1'b0;
    eng_sq_slice       = '0;
    eng_cq_slice       = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (eng_fn_index == FN_INDEX_W'(f)) begin
        eng_fn_state = fn_all_state[f];
        eng_sq_slice = sq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
        eng_cq_slice = cq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
      end
      if (FN_INDEX_W'(cc_fifo_out.fn) == FN_INDEX_W'(f)) begin
        head_fn_state = fn_all_state[f];
      end
      if (FN_INDEX_W'(defer_evt.fn) == FN_INDEX_W'(f)) begin
        defer_fn_state = fn_all_state[f];
      end
      if (scan_fn_index == FN_INDEX_W'(f)) begin
        scan_fn_state      = fn_all_state[f];
        scan_idle          = idle_s1[f];
        scan_shutdown_idle = shutdown_idle_s1[f];
      end
    end
  end

  // Check CC and the admin queue sizes
  assign eng_checks_ok = (eng_evt.cc.mps <= MPS_W'(MPS_MAX)) && (eng_evt.cc.ams <= 3'd1)
      && (eng_evt.cc.css == 3'd0) && (eng_evt.asqs != '0) && (eng_evt.acqs != '0);

  // Find the lowest created queue of each group
  always_comb begin
    logic [SEARCH_W-1:0] sq_bits;
    logic [SEARCH_W-1:0] cq_bits;
    sq_bits      = SEARCH_W'(eng_sq_slice);
    cq_bits      = SEARCH_W'(eng_cq_slice);
    eng_sq_group = '0;
    eng_cq_group = '0;
    for (int g = 0; g < SEARCH_GROUPS; g++) begin
      for (int m = SEARCH_GROUP - 1; m >= 0; m--) begin
        if (sq_bits[g*SEARCH_GROUP+m]) begin
          eng_sq_group[g] = '{found: 1'b1, member: SEARCH_MEMBER_W'(m)};
        end
        if (cq_bits[g*SEARCH_GROUP+m]) begin
          eng_cq_group[g] = '{found: 1'b1, member: SEARCH_MEMBER_W'(m)};
        end
      end
    end
  end

  // Register the groups in ENG_SEARCH, once the last delete has reached the created bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sq_group_s1 <= '0;
      eng_cq_group_s1 <= '0;
    end else if (eng_state == ENG_SEARCH) begin
      eng_sq_group_s1 <= eng_sq_group;
      eng_cq_group_s1 <= eng_cq_group;
    end
  end

  // Pick the lowest group
  always_comb begin
    eng_scan_sq_found = 1'b0;
    eng_scan_cq_found = 1'b0;
    eng_scan_sq_qid   = '0;
    eng_scan_cq_qid   = '0;
    for (int g = SEARCH_GROUPS - 1; g >= 0; g--) begin
      if (eng_sq_group_s1[g].found) begin
        eng_scan_sq_found = 1'b1;
        eng_scan_sq_qid   = QID_INDEX_W'(g * SEARCH_GROUP + int'(eng_sq_group_s1[g].member));
      end
      if (eng_cq_group_s1[g].found) begin
        eng_scan_cq_found = 1'b1;
        eng_scan_cq_qid   = QID_INDEX_W'(g * SEARCH_GROUP + int'(eng_cq_group_s1[g].member));
      end
    end
  end

  // Build the engine's queue op
  always_comb begin
    eng_op    = '0;
    eng_op.fn = eng_evt.fn;
    eng_op.gq = queue_index(eng_evt.fn, '0);
    case (eng_state)
      ENG_CREATE_CQ: begin
        eng_op.op      = QOP_CREATE_CQ;
        eng_op.base    = eng_evt.acq;
        eng_op.size_m1 = QPTR_W'(eng_evt.acqs);
        eng_op.vector  = VEC_W'(queue_index(eng_evt.fn, '0));
        eng_op.ien     = 1'b1;
      end
      ENG_CREATE_SQ: begin
        eng_op.op      = QOP_CREATE_SQ;
        eng_op.base    = eng_evt.asq;
        eng_op.size_m1 = QPTR_W'(eng_evt.asqs);
        eng_op.cq_gq   = queue_index(eng_evt.fn, '0);
        eng_op.prio    = CLASS_URGENT;
      end
      default: begin
        eng_op.op = eng_target_is_cq ? QOP_DELETE_CQ : QOP_DELETE_SQ;
        eng_op.gq = eng_target_gq;
      end
    endcase
  end

  assign eng_issue = !eng_issued
      && ((eng_state == ENG_CREATE_CQ) || (eng_state == ENG_CREATE_SQ) || (eng_state == ENG_DELETE));

  // Choose the engine's next job
  // An enable that finds its function still disabling is parked in the deferred slot, and later
  // events of that function wait behind it so that they keep their order. Events of a function
  // under reset are dropped, because the reset returns CC to zero.
  assign head_discard = head_fn_state.resetting || head_fn_state.flr_pending;
  assign head_defer = cc_fifo_out.cc.en && !head_fn_state.en && head_fn_state.disabling;
  assign head_blocked = !head_discard && defer_valid
      && ((defer_evt.fn == cc_fifo_out.fn) || head_defer);

  assign defer_take = (eng_state == ENG_IDLE) && defer_valid && !defer_fn_state.disabling;
  assign head_take = (eng_state == ENG_IDLE) && !defer_take && cc_fifo_valid && !head_blocked;
  assign cc_fifo_pop = head_take;

  // Scan the functions in turn for a finished wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_fn_index <= '0;
    end else if (scan_fn_index == FN_INDEX_W'(NUM_FUNCS - 1)) begin
      scan_fn_index <= '0;
    end else begin
      scan_fn_index <= scan_fn_index + 1'b1;
    end
  end

  // Register the idle inputs and reset requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_s1          <= '0;
      shutdown_idle_s1 <= '0;
      flr_req_s1       <= '0;
    end else begin
      idle_s1 <= NUM_FUNCS'(parse_ctrl_fn_idle & walk_ctrl_fn_idle & cpl_ctrl_fn_idle
          & intr_ctrl_fn_idle & hport_ctrl_fn_idle);
      shutdown_idle_s1 <= NUM_FUNCS'(cpl_ctrl_fn_idle & intr_ctrl_fn_idle);
      flr_req_s1 <= NUM_FUNCS'(cfg_flr_req);
    end
  end

  // Trust the idle inputs only once the settle count is full, because the other units see a new
  // disabling bit or acknowledgement and report on it a few cycles later.
  assign scan_finish = scan_fn_state.disabling && !scan_fn_state.flr_pending
      && (scan_fn_state.settle == '1) && scan_idle;
  assign scan_shutdown_done = (scan_fn_state.shutdown == SD_WAIT_IDLE)
      && !scan_fn_state.flr_pending && (scan_fn_state.settle == '1) && scan_shutdown_idle;
  assign scan_take = (eng_state == ENG_IDLE) && !defer_take && !head_take
      && (scan_finish || scan_shutdown_done);

  // Hold one deferred enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_valid <= 1'b0;
      defer_evt   <= '0;
    end else if (defer_take || (defer_valid && defer_fn_state.resetting)) begin
      defer_valid <= 1'b0;
    end else if (head_take && !head_discard && head_defer) begin
      defer_valid <= 1'b1;
      defer_evt   <= cc_fifo_out;
    end
  end

  // Sequence enable, disable completion and shutdown events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state        <= ENG_IDLE;
      eng_evt          <= '0;
      eng_enabling     <= 1'b0;
      eng_issued       <= 1'b0;
      eng_code         <= ERR_NONE;
      eng_info         <= '0;
      eng_target_is_cq <= 1'b0;
      eng_target_gq    <= '0;
    end else begin
      if (eng_issue) begin
        eng_issued <= 1'b1;
      end else if (op_done && (port_owner == PORT_ENGINE)) begin
        eng_issued <= 1'b0;
      end

      case (eng_state)
        ENG_IDLE: begin
          eng_info <= '0;
          if (defer_take) begin
            eng_evt   <= defer_evt;
            eng_state <= ENG_DECIDE;
          end else if (head_take && !head_discard && !head_defer) begin
            eng_evt   <= cc_fifo_out;
            eng_state <= ENG_DECIDE;
          end else if (scan_take) begin
            eng_evt    <= '0;
            eng_evt.fn <= FN_W'(scan_fn_index);
            if (scan_finish) begin
              eng_enabling <= 1'b0;
              eng_state    <= ENG_LOCK;
            end else begin
              eng_code  <= EVT_SHUTDOWN_DONE;
              eng_state <= ENG_REPORT;
            end
          end
        end

        ENG_DECIDE: begin
          if (eng_fn_state.resetting) begin
            eng_state <= ENG_IDLE;
          end else if (!eng_fn_state.en && eng_evt.cc.en) begin
            eng_enabling <= 1'b1;
            if (eng_checks_ok) begin
              eng_state <= ENG_LOCK;
            end else begin
              eng_code  <= EVT_ENABLE_FAILED;
              eng_state <= ENG_REPORT;
            end
          end else if (eng_fn_state.en && !eng_evt.cc.en) begin
            eng_state <= ENG_IDLE;
          end else if (eng_fn_state.en && (eng_evt.cc.shn != 2'd0) && eng_fn_state.ready
              && !eng_fn_state.quiesce) begin
            eng_code  <= EVT_SHUTDOWN_REQ;
            eng_info  <= 32'(eng_evt.cc.shn);
            eng_state <= ENG_REPORT;
          end else begin
            eng_state <= ENG_IDLE;
          end
        end

        ENG_LOCK: begin
          if (port_owner == PORT_ENGINE) begin
            eng_state <= eng_enabling ? ENG_CREATE_CQ : ENG_SEARCH;
          end
        end

        ENG_CREATE_CQ: begin
          if (op_done) begin
            if (qctx_ctrl_op_status == FWS_OK) begin
              eng_state <= ENG_CREATE_SQ;
            end else begin
              eng_code  <= EVT_ENABLE_FAILED;
              eng_state <= ENG_REPORT;
            end
          end
        end

        ENG_CREATE_SQ: begin
          if (op_done) begin
            eng_code  <= (qctx_ctrl_op_status == FWS_OK) ? EVT_ENABLED : EVT_ENABLE_FAILED;
            eng_state <= ENG_REPORT;
          end
        end

        ENG_SEARCH: begin
          eng_state <= ENG_SCAN;
        end

        ENG_SCAN: begin
          if (eng_scan_sq_found) begin
            eng_target_is_cq <= 1'b0;
            eng_target_gq    <= queue_index(eng_evt.fn, QID_W'(eng_scan_sq_qid));
            eng_state        <= ENG_DELETE;
          end else if (eng_scan_cq_found) begin
            eng_target_is_cq <= 1'b1;
            eng_target_gq    <= queue_index(eng_evt.fn, QID_W'(eng_scan_cq_qid));
            eng_state        <= ENG_DELETE;
          end else begin
            eng_state <= ENG_FINISH;
          end
        end

        ENG_DELETE: begin
          if (op_done) begin
            eng_state <= ENG_SEARCH;
          end
        end

        ENG_FINISH: begin
          eng_code  <= eng_fn_state.resetting ? EVT_FLR_DONE : EVT_DISABLED;
          eng_state <= ENG_REPORT;
        end

        ENG_REPORT: begin
          if (rec_fifo_ready) begin
            eng_state <= ENG_IDLE;
          end
        end

        default: eng_state <= ENG_IDLE;
      endcase
    end
  end

  // Signal the end of a function-level reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_flr_done <= '0;
    end else begin
      cfg_flr_done <= '0;
      if ((eng_state == ENG_FINISH) && eng_fn_state.resetting) begin
        cfg_flr_done[eng_evt.fn] <= 1'b1;
      end
    end
  end

  // Queue event records
  // The engine waits in ENG_REPORT until the FIFO has room, so no event is lost here.
  always_comb begin
    rec_data      = '0;
    rec_data.code = eng_code;
    rec_data.fn   = eng_evt.fn;
    rec_data.info = eng_info;
  end

  assign rec_push = eng_state == ENG_REPORT;

  mbo_fifo #(
      .WIDTH($bits(mbo_err_rec_t)),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_fifo_ready),
      .in_data  (rec_data),
      .out_valid(ctrl_err_valid),
      .out_ready(err_ctrl_ready),
      .out_data (ctrl_err_record),
      .count    (rec_fifo_count)
  );

  assign engine_state              = eng_state;
  assign engine_fn_index           = eng_fn_index;
  assign engine_cc_en              = eng_evt.cc.en;
  assign engine_cc_shn             = eng_evt.cc.shn;
  assign engine_checks_ok          = eng_checks_ok;
  assign engine_op_issue           = eng_issue;
  assign engine_op                 = eng_op;
  assign engine_scan_take          = scan_take;
  assign engine_scan_index         = scan_fn_index;
  assign engine_scan_shutdown_done = scan_shutdown_done;
  assign engine_flr_req            = flr_req_s1;

endmodule
