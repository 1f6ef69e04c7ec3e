// Controller state

module mbo_ctrl
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Firmware control port
    input  logic         fwc_req_valid,
    output logic         fwc_req_ready,
    input  mbo_fwc_req_t fwc_req,
    output logic         fwc_rsp_valid,
    input  logic         fwc_rsp_ready,
    output mbo_fwc_rsp_t fwc_rsp,

    // Register block
    input  logic                        regs_ctrl_cc_evt_valid,
    output logic                        ctrl_regs_cc_evt_ready,
    input  mbo_cc_evt_t                 regs_ctrl_cc_evt,
    output mbo_csts_t   [MAX_FUNCS-1:0] ctrl_regs_csts,

    // Function state and configuration broadcast
    output mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    output logic                          ctrl_all_cfg_wr_valid,
    output mbo_cfg_wr_t                   ctrl_all_cfg_wr,

    // Queue create and delete
    output logic           ctrl_qctx_op_valid,
    input  logic           qctx_ctrl_op_ready,
    output mbo_qop_t       ctrl_qctx_op,
    input  logic           qctx_ctrl_op_done_valid,
    input  logic     [3:0] qctx_ctrl_op_status,

    // Function-level reset
    // verilator lint_off UNUSEDSIGNAL
    // Requests for functions outside the build are ignored.
    input  logic [MAX_FUNCS-1:0] cfg_flr_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic [MAX_FUNCS-1:0] cfg_flr_done,

    // Idle and status inputs
    input logic [MAX_FUNCS-1:0]      hport_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0]      parse_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0]      walk_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0]      cpl_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0]      intr_ctrl_fn_idle,
    input logic [         15:0]      err_ctrl_overflow,
    input logic [    TAG_W-1:0]      parse_all_io_free,
    input logic [MAX_FUNCS-1:0][6:0] parse_all_admin_free,

    // Error and event records
    output logic         ctrl_err_valid,
    input  logic         err_ctrl_ready,
    output mbo_err_rec_t ctrl_err_record
);

  localparam int CC_FIFO_DEPTH = (NUM_FUNCS > 4) ? NUM_FUNCS : 4;
  localparam int REC_FIFO_DEPTH = 4;
  localparam int QID_INDEX_W = $clog2(QUEUES_PER_FUNC);
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int BASE_ALIGN_W = 12;
  localparam int QUEUE_INDEX_W = $clog2(NUM_QUEUES);
  localparam int SETTLE_W = 3;
  localparam int SEARCH_GROUP = 16;
  localparam int SEARCH_MEMBER_W = $clog2(SEARCH_GROUP);
  localparam int SEARCH_GROUPS = (QUEUES_PER_FUNC + SEARCH_GROUP - 1) / SEARCH_GROUP;
  localparam int SEARCH_W = SEARCH_GROUPS * SEARCH_GROUP;

  // Shutdown status values
  localparam logic [1:0] SHST_NORMAL = 2'd0;
  localparam logic [1:0] SHST_BUSY = 2'd1;
  localparam logic [1:0] SHST_DONE = 2'd2;

  // Function state word of FWC_READ_STATUS
  localparam int STATE_READY_BIT = 0;
  localparam int STATE_DISABLING_BIT = 1;
  localparam int STATE_QUIESCE_BIT = 2;
  localparam int STATE_RESETTING_BIT = 3;
  localparam int STATE_EPOCH_LSB = 4;
  localparam int STATE_RDY_BIT = 8;
  localparam int STATE_CFS_BIT = 9;
  localparam int STATE_SHST_LSB = 10;
  localparam int STATE_EN_BIT = 12;

  // Configuration fields
  localparam int COALESCE_VECTOR_BIT = 15;
  localparam logic [31:0] COALESCE_FN_MASK = 32'h0000_FFFF;
  localparam logic [31:0] COALESCE_CD_MASK = 32'h0001_0000;
  localparam logic [31:0] TICK_MASK = 32'h00FF_FFFF;

  // Shutdown progress
  typedef enum logic [1:0] {
    SD_NONE,
    SD_WAIT_ACK,
    SD_WAIT_IDLE
  } shutdown_state_e;

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_DECIDE,
    ENG_LOCK,
    ENG_CREATE_CQ,
    ENG_CREATE_SQ,
    ENG_SEARCH,
    ENG_SCAN,
    ENG_DELETE,
    ENG_FINISH,
    ENG_REPORT
  } engine_state_e;

  typedef enum logic [2:0] {
    FWC_IDLE,
    FWC_DECODE,
    FWC_LOCK,
    FWC_WAIT,
    FWC_RESPOND
  } fwc_state_e;

  typedef enum logic [1:0] {
    PORT_FREE,
    PORT_ENGINE,
    PORT_FWC
  } port_owner_e;

  // Global index of a queue or vector of a function
  function automatic logic [GQ_W-1:0] queue_index(input logic [FN_W-1:0] fn,
                                                  input logic [QID_W-1:0] qid);
    return GQ_W'(fn * QUEUES_PER_FUNC) + GQ_W'(qid);
  endfunction

  // Lowest created queue of one search group
  typedef struct packed {
    logic                       found;
    logic [SEARCH_MEMBER_W-1:0] member;
  } search_group_t;

  // Per-function controller state
  typedef struct packed {
    logic                en;
    logic                ready;
    logic                disabling;
    logic                quiesce;
    logic                resetting;
    logic                flr_pending;
    logic [EPOCH_W-1:0]  epoch;
    logic                rdy;
    logic                cfs;
    logic [1:0]          shst;
    shutdown_state_e     shutdown;
    logic [SETTLE_W-1:0] settle;
  } fn_ctrl_t;

  fn_ctrl_t                                       fn_q                   [NUM_FUNCS];

  // Queues created by this block
  logic            [              NUM_QUEUES-1:0] sq_created;
  logic            [              NUM_QUEUES-1:0] cq_created;

  // Event queue
  logic                                           cc_fifo_valid;
  logic                                           cc_fifo_pop;
  mbo_cc_evt_t                                    cc_fifo_out;
  // verilator lint_off UNUSEDSIGNAL
  // FIFO counts are not needed.
  logic            [ $clog2(CC_FIFO_DEPTH+1)-1:0] cc_fifo_count;
  logic            [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Queue context port
  port_owner_e                                    port_owner;
  logic                                           port_prefer_fwc;
  logic                                           port_engine_request;
  logic                                           port_fwc_request;
  logic                                           port_release;
  logic                                           op_issue;
  mbo_qop_t                                       op_issue_data;
  logic                                           op_waiting;
  logic                                           op_done;
  logic            [           QUEUE_INDEX_W-1:0] op_queue;

  // Event engine
  engine_state_e                                  eng_state;
  mbo_cc_evt_t                                    eng_evt;
  logic            [              FN_INDEX_W-1:0] eng_fn_index;
  logic                                           eng_enabling;
  logic            [                        31:0] eng_info;
  // verilator lint_off UNUSEDSIGNAL
  // Each lookup reads only the fields its decision needs.
  fn_ctrl_t                                       eng_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           eng_issued;
  mbo_err_code_e                                  eng_code;
  logic                                           eng_checks_ok;
  logic            [         QUEUES_PER_FUNC-1:0] eng_sq_slice;
  logic            [         QUEUES_PER_FUNC-1:0] eng_cq_slice;
  search_group_t   [           SEARCH_GROUPS-1:0] eng_sq_group;
  search_group_t   [           SEARCH_GROUPS-1:0] eng_cq_group;
  search_group_t   [           SEARCH_GROUPS-1:0] eng_sq_group_s1;
  search_group_t   [           SEARCH_GROUPS-1:0] eng_cq_group_s1;
  logic                                           eng_scan_sq_found;
  logic                                           eng_scan_cq_found;
  logic            [             QID_INDEX_W-1:0] eng_scan_sq_qid;
  logic            [             QID_INDEX_W-1:0] eng_scan_cq_qid;
  logic                                           eng_target_is_cq;
  logic            [                    GQ_W-1:0] eng_target_gq;
  logic                                           eng_issue;
  mbo_qop_t                                       eng_op;

  // Deferred enable
  logic                                           defer_valid;
  mbo_cc_evt_t                                    defer_evt;
  // verilator lint_off UNUSEDSIGNAL
  fn_ctrl_t                                       defer_fn_state;
  fn_ctrl_t                                       head_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           head_discard;
  logic                                           head_blocked;
  logic                                           head_defer;
  logic                                           defer_take;
  logic                                           head_take;

  // Function scan
  logic            [               NUM_FUNCS-1:0] idle_s1;
  logic            [               NUM_FUNCS-1:0] shutdown_idle_s1;
  logic            [              FN_INDEX_W-1:0] scan_fn_index;
  // verilator lint_off UNUSEDSIGNAL
  fn_ctrl_t                                       scan_fn_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           scan_idle;
  logic                                           scan_shutdown_idle;
  logic                                           scan_finish;
  logic                                           scan_shutdown_done;
  logic                                           scan_take;
  logic            [               NUM_FUNCS-1:0] flr_req_s1;

  // Firmware control
  fwc_state_e                                     fwc_state;
  mbo_fwc_req_t                                   fwc_req_q;
  logic                                           fwc_fn_ok;
  logic            [              FN_INDEX_W-1:0] fwc_fn_index;
  logic                                           fwc_qid_ok;
  logic                                           fwc_cqid_ok;
  logic                                           fwc_vector_ok;
  logic                                           fwc_coalesce_vector_ok;
  logic                                           fwc_param_ok;
  logic                                           fwc_needs_port;
  logic            [                         3:0] fwc_decode_status;
  logic            [                        31:0] fwc_decode_data;
  logic                                           fwc_decode_cfg;
  mbo_cfg_wr_t                                    fwc_decode_cfg_wr;
  logic                                           fwc_fn_ready;
  shutdown_state_e                                fwc_fn_shutdown;
  logic                                           fwc_ack;
  logic                                           fwc_issue;
  mbo_qop_t                                       fwc_op;
  logic            [                         3:0] fwc_rsp_status;
  logic            [                        31:0] fwc_rsp_data;

  // Records
  logic                                           rec_push;
  mbo_err_rec_t                                   rec_data;
  logic                                           rec_fifo_ready;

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

  // Grant the queue context port
  // An owner keeps the port from its first op to its release, so an enable or a disable runs
  // as one sequence and a firmware create cannot slip between the last delete and the end of a
  // disable.
  assign port_engine_request = eng_state == ENG_LOCK;
  assign port_fwc_request    = fwc_state == FWC_LOCK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_owner      <= PORT_FREE;
      port_prefer_fwc <= 1'b0;
    end else if (port_owner == PORT_FREE) begin
      if (port_fwc_request && (port_prefer_fwc || !port_engine_request)) begin
        port_owner      <= PORT_FWC;
        port_prefer_fwc <= 1'b0;
      end else if (port_engine_request) begin
        port_owner      <= PORT_ENGINE;
        port_prefer_fwc <= 1'b1;
      end
    end else if (port_release) begin
      port_owner <= PORT_FREE;
    end
  end

  // Send one queue op and wait for its completion
  assign op_issue = eng_issue || fwc_issue;
  assign op_issue_data = eng_issue ? eng_op : fwc_op;
  assign op_done = qctx_ctrl_op_done_valid
      && (op_waiting || (ctrl_qctx_op_valid && qctx_ctrl_op_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_qctx_op_valid <= 1'b0;
      ctrl_qctx_op       <= '0;
      op_waiting         <= 1'b0;
    end else begin
      if (op_issue) begin
        ctrl_qctx_op_valid <= 1'b1;
        ctrl_qctx_op       <= op_issue_data;
      end else if (qctx_ctrl_op_ready) begin
        ctrl_qctx_op_valid <= 1'b0;
      end
      if (op_done) begin
        op_waiting <= 1'b0;
      end else if (ctrl_qctx_op_valid && qctx_ctrl_op_ready) begin
        op_waiting <= 1'b1;
      end
    end
  end

  // Track queues created here
  assign op_queue = QUEUE_INDEX_W'(ctrl_qctx_op.gq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_created <= '0;
      cq_created <= '0;
    end else if (op_done) begin
      case (ctrl_qctx_op.op)
        QOP_CREATE_SQ: begin
          if (qctx_ctrl_op_status == FWS_OK) begin
            sq_created[op_queue] <= 1'b1;
          end
        end
        QOP_CREATE_CQ: begin
          if (qctx_ctrl_op_status == FWS_OK) begin
            cq_created[op_queue] <= 1'b1;
          end
        end
        QOP_DELETE_SQ: sq_created[op_queue] <= 1'b0;
        default: cq_created[op_queue] <= 1'b0;
      endcase
    end
  end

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
        eng_fn_state = fn_q[f];
        eng_sq_slice = sq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
        eng_cq_slice = cq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
      end
      if (FN_INDEX_W'(cc_fifo_out.fn) == FN_INDEX_W'(f)) begin
        head_fn_state = fn_q[f];
      end
      if (FN_INDEX_W'(defer_evt.fn) == FN_INDEX_W'(f)) begin
        defer_fn_state = fn_q[f];
      end
      if (scan_fn_index == FN_INDEX_W'(f)) begin
        scan_fn_state      = fn_q[f];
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

  // Trust the idle inputs only once the settle count has reached seven, because the other units
  // see a new disabling bit or acknowledgement and report on it a few cycles later.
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

  // Release the port at the end of a sequence
  always_comb begin
    port_release = 1'b0;
    if (port_owner == PORT_ENGINE) begin
      port_release = op_done && (((eng_state == ENG_CREATE_CQ) && (qctx_ctrl_op_status != FWS_OK))
          || (eng_state == ENG_CREATE_SQ)) || (eng_state == ENG_FINISH);
    end else if (port_owner == PORT_FWC) begin
      port_release = (fwc_state == FWC_WAIT) ? op_done : (fwc_state == FWC_LOCK) && !fwc_issue;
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

  // Update the per-function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_function
    logic engine_here;
    logic engine_owns;
    logic decide_here;
    logic scan_here;
    logic flr_apply;

    assign engine_here = eng_fn_index == FN_INDEX_W'(f);
    assign engine_owns = engine_here && (eng_state != ENG_IDLE);
    assign decide_here = engine_here && (eng_state == ENG_DECIDE) && !fn_q[f].resetting;
    assign scan_here   = scan_take && (scan_fn_index == FN_INDEX_W'(f));

    // Start a pending reset only while the engine is not working on the function
    assign flr_apply   = fn_q[f].flr_pending && !engine_owns && !scan_here;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_q[f] <= '0;
      end else begin
        // Count settling cycles of a wait
        if ((fn_q[f].disabling || (fn_q[f].shutdown == SD_WAIT_IDLE)) && (fn_q[f].settle != '1))
        begin
          fn_q[f].settle <= fn_q[f].settle + 1'b1;
        end

        // Enable, disable or shutdown request
        if (decide_here) begin
          if (!fn_q[f].en && eng_evt.cc.en) begin
            fn_q[f].en <= 1'b1;
            if (!eng_checks_ok) begin
              fn_q[f].cfs <= 1'b1;
            end
          end else if (fn_q[f].en && !eng_evt.cc.en) begin
            fn_q[f].en        <= 1'b0;
            fn_q[f].ready     <= 1'b0;
            fn_q[f].disabling <= 1'b1;
            fn_q[f].epoch     <= fn_q[f].epoch + 1'b1;
            fn_q[f].shutdown  <= SD_NONE;
            fn_q[f].settle    <= '0;
          end else if (fn_q[f].en && (eng_evt.cc.shn != 2'd0) && fn_q[f].ready
              && !fn_q[f].quiesce) begin
            fn_q[f].quiesce  <= 1'b1;
            fn_q[f].shst     <= SHST_BUSY;
            fn_q[f].shutdown <= SD_WAIT_ACK;
          end
        end

        // Admin queue creation result
        if (engine_here && op_done && (port_owner == PORT_ENGINE)) begin
          if ((eng_state == ENG_CREATE_CQ) && (qctx_ctrl_op_status != FWS_OK)) begin
            fn_q[f].cfs <= 1'b1;
          end else if (eng_state == ENG_CREATE_SQ) begin
            if (qctx_ctrl_op_status == FWS_OK) begin
              fn_q[f].rdy   <= 1'b1;
              fn_q[f].ready <= 1'b1;
            end else begin
              fn_q[f].cfs <= 1'b1;
            end
          end
        end

        // Disable complete
        if (engine_here && (eng_state == ENG_FINISH)) begin
          fn_q[f].rdy       <= 1'b0;
          fn_q[f].cfs       <= 1'b0;
          fn_q[f].shst      <= SHST_NORMAL;
          fn_q[f].disabling <= 1'b0;
          fn_q[f].quiesce   <= 1'b0;
          fn_q[f].resetting <= 1'b0;
        end

        // Shutdown acknowledged by firmware
        if (fwc_ack && (fwc_fn_index == FN_INDEX_W'(f)) && (fn_q[f].shutdown == SD_WAIT_ACK)) begin
          fn_q[f].shutdown <= SD_WAIT_IDLE;
          fn_q[f].settle   <= '0;
        end

        // Shutdown complete
        if (scan_here && scan_shutdown_done) begin
          fn_q[f].shst     <= SHST_DONE;
          fn_q[f].shutdown <= SD_NONE;
        end

        // Function-level reset
        if (flr_req_s1[f] && !fn_q[f].resetting && !fn_q[f].flr_pending) begin
          fn_q[f].flr_pending <= 1'b1;
        end
        if (flr_apply) begin
          fn_q[f].flr_pending <= 1'b0;
          fn_q[f].resetting   <= 1'b1;
          fn_q[f].en          <= 1'b0;
          fn_q[f].ready       <= 1'b0;
          fn_q[f].disabling   <= 1'b1;
          fn_q[f].shutdown    <= SD_NONE;
          fn_q[f].settle      <= '0;
          if (!fn_q[f].disabling) begin
            fn_q[f].epoch <= fn_q[f].epoch + 1'b1;
          end
        end
      end
    end
  end

  // Publish CSTS and the function state
  always_comb begin
    ctrl_regs_csts    = '0;
    ctrl_all_fn_state = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      ctrl_regs_csts[f].rdy          = fn_q[f].rdy;
      ctrl_regs_csts[f].cfs          = fn_q[f].cfs;
      ctrl_regs_csts[f].shst         = fn_q[f].shst;
      ctrl_all_fn_state[f].ready     = fn_q[f].ready;
      ctrl_all_fn_state[f].disabling = fn_q[f].disabling;
      ctrl_all_fn_state[f].quiesce   = fn_q[f].quiesce;
      ctrl_all_fn_state[f].resetting = fn_q[f].resetting;
      ctrl_all_fn_state[f].epoch     = fn_q[f].epoch;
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

  // Take one firmware request at a time
  assign fwc_req_ready = fwc_state == FWC_IDLE;
  assign fwc_fn_index  = FN_INDEX_W'(fwc_req_q.fn);
  assign fwc_fn_ok     = (NUM_FUNCS == 1) || ({1'b0, fwc_req_q.fn} < (FN_W + 1)'(NUM_FUNCS));

  always_comb begin
    fwc_fn_ready    = 1'b0;
    fwc_fn_shutdown = SD_NONE;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fwc_fn_index == FN_INDEX_W'(f)) begin
        fwc_fn_ready    = fn_q[f].ready;
        fwc_fn_shutdown = fn_q[f].shutdown;
      end
    end
  end

  // Check the request fields
  assign fwc_qid_ok = (fwc_req_q.qid != '0) && ({1'b0, fwc_req_q.qid} <= (QID_W + 1)'(IOQ_PER_FUNC));
  assign fwc_cqid_ok = (fwc_req_q.aux != '0) && (fwc_req_q.aux <= 16'(IOQ_PER_FUNC));
  assign fwc_vector_ok = fwc_req_q.aux < 16'(QUEUES_PER_FUNC);
  assign fwc_coalesce_vector_ok = fwc_req_q.aux[8:0] < 9'(QUEUES_PER_FUNC);
  assign fwc_param_ok = fwc_fn_ok && fwc_req_q.flags[FWC_FLAG_PC]
      && (fwc_req_q.addr[BASE_ALIGN_W-1:0] == '0);

  always_comb begin
    fwc_decode_status = FWS_OK;
    fwc_decode_data   = '0;
    fwc_decode_cfg    = 1'b0;
    fwc_decode_cfg_wr = '0;
    fwc_needs_port    = 1'b0;
    fwc_decode_cfg_wr.fn   = fwc_req_q.fn;
    fwc_decode_cfg_wr.data = fwc_req_q.data;
    case (fwc_req_q.op)
      FWC_NOP: begin
      end
      FWC_CREATE_CQ, FWC_CREATE_SQ: begin
        if (!fwc_qid_ok) begin
          fwc_decode_status = FWS_BAD_QID;
        end else if (fwc_fn_ok && !fwc_fn_ready) begin
          fwc_decode_status = FWS_NOT_READY;
        end else if (fwc_req_q.size == '0) begin
          fwc_decode_status = FWS_BAD_SIZE;
        end else if ((fwc_req_q.op == FWC_CREATE_CQ) && !fwc_vector_ok) begin
          fwc_decode_status = FWS_BAD_VECTOR;
        end else if ((fwc_req_q.op == FWC_CREATE_SQ) && !fwc_cqid_ok) begin
          fwc_decode_status = FWS_CQ_ABSENT;
        end else if (!fwc_param_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end else begin
          fwc_needs_port = 1'b1;
        end
      end
      FWC_DELETE_SQ, FWC_DELETE_CQ: begin
        if (!fwc_qid_ok) begin
          fwc_decode_status = FWS_BAD_QID;
        end else if (!fwc_fn_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end else begin
          fwc_needs_port = 1'b1;
        end
      end
      FWC_SET_OPCODE: begin
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = fwc_req_q.aux[8] ? CFG_OPCODE_ADMIN : CFG_OPCODE_IO;
        fwc_decode_cfg_wr.index  = {1'b0, fwc_req_q.aux[OPCODE_W-1:0]};
      end
      FWC_SET_NAMESPACE: begin
        fwc_decode_cfg           = fwc_fn_ok;
        fwc_decode_cfg_wr.target = CFG_NAMESPACE;
        fwc_decode_cfg_wr.index  = 9'(fwc_req_q.aux[NSID_W-1:0]);
        fwc_decode_status        = fwc_fn_ok ? FWS_OK : FWS_BAD_PARAM;
      end
      FWC_SET_ARB: begin
        fwc_decode_cfg           = fwc_fn_ok;
        fwc_decode_cfg_wr.target = CFG_ARB;
        fwc_decode_status        = fwc_fn_ok ? FWS_OK : FWS_BAD_PARAM;
      end
      FWC_SET_FN_ARB: begin
        fwc_decode_cfg           = fwc_fn_ok;
        fwc_decode_cfg_wr.target = CFG_FN_ARB;
        fwc_decode_status        = fwc_fn_ok ? FWS_OK : FWS_BAD_PARAM;
      end
      FWC_SET_COALESCE: begin
        if (fwc_req_q.aux[COALESCE_VECTOR_BIT]) begin
          fwc_decode_cfg_wr.target = CFG_COALESCE;
          fwc_decode_cfg_wr.index  = fwc_req_q.aux[8:0];
          fwc_decode_cfg_wr.data   = fwc_req_q.data & COALESCE_CD_MASK;
        end else begin
          fwc_decode_cfg_wr.target = CFG_COALESCE_FN;
          fwc_decode_cfg_wr.data   = fwc_req_q.data & COALESCE_FN_MASK;
        end
        if (!fwc_fn_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end else if (fwc_req_q.aux[COALESCE_VECTOR_BIT] && !fwc_coalesce_vector_ok) begin
          fwc_decode_status = FWS_BAD_VECTOR;
        end else begin
          fwc_decode_cfg = 1'b1;
        end
      end
      FWC_SET_TICK: begin
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = CFG_TICK;
        fwc_decode_cfg_wr.fn     = '0;
        fwc_decode_cfg_wr.data   = fwc_req_q.data & TICK_MASK;
      end
      FWC_SHUTDOWN_ACK: begin
        if (!fwc_fn_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end else if (fwc_fn_shutdown == SD_NONE) begin
          fwc_decode_status = FWS_NOT_READY;
        end
      end
      FWC_READ_STATUS: begin
        case (fwc_req_q.aux[3:0])
          STAT_ERR_OVERFLOW: fwc_decode_data = 32'(err_ctrl_overflow);
          STAT_IO_TAGS_FREE: fwc_decode_data = 32'(parse_all_io_free);
          STAT_ADMIN_TAGS_FREE: begin
            for (int f = 0; f < NUM_FUNCS; f++) begin
              if (fwc_fn_index == FN_INDEX_W'(f)) begin
                fwc_decode_data = 32'(parse_all_admin_free[f]);
              end
            end
          end
          STAT_FN_STATE: begin
            for (int f = 0; f < NUM_FUNCS; f++) begin
              if (fwc_fn_index == FN_INDEX_W'(f)) begin
                fwc_decode_data[STATE_READY_BIT]          = fn_q[f].ready;
                fwc_decode_data[STATE_DISABLING_BIT]      = fn_q[f].disabling;
                fwc_decode_data[STATE_QUIESCE_BIT]        = fn_q[f].quiesce;
                fwc_decode_data[STATE_RESETTING_BIT]      = fn_q[f].resetting;
                fwc_decode_data[STATE_EPOCH_LSB+:EPOCH_W] = fn_q[f].epoch;
                fwc_decode_data[STATE_RDY_BIT]            = fn_q[f].rdy;
                fwc_decode_data[STATE_CFS_BIT]            = fn_q[f].cfs;
                fwc_decode_data[STATE_SHST_LSB+:2]        = fn_q[f].shst;
                fwc_decode_data[STATE_EN_BIT]             = fn_q[f].en;
              end
            end
          end
          default:           fwc_decode_status = FWS_BAD_PARAM;
        endcase
        if (!fwc_fn_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end
      end
      default: fwc_decode_status = FWS_BAD_OP;
    endcase
  end

  // Build the firmware queue op
  always_comb begin
    fwc_op         = '0;
    fwc_op.fn      = fwc_req_q.fn;
    fwc_op.gq      = queue_index(fwc_req_q.fn, fwc_req_q.qid);
    fwc_op.base    = fwc_req_q.addr;
    fwc_op.size_m1 = fwc_req_q.size;
    case (fwc_req_q.op)
      FWC_CREATE_CQ: begin
        fwc_op.op     = QOP_CREATE_CQ;
        fwc_op.vector = VEC_W'(queue_index(fwc_req_q.fn, QID_W'(fwc_req_q.aux)));
        fwc_op.ien    = fwc_req_q.flags[FWC_FLAG_IEN];
      end
      FWC_CREATE_SQ: begin
        fwc_op.op    = QOP_CREATE_SQ;
        fwc_op.cq_gq = queue_index(fwc_req_q.fn, QID_W'(fwc_req_q.aux));
        fwc_op.prio  = fwc_req_q.flags[FWC_FLAG_CLASS_LSB+:2];
      end
      FWC_DELETE_SQ: begin
        fwc_op.op      = QOP_DELETE_SQ;
        fwc_op.base    = '0;
        fwc_op.size_m1 = '0;
      end
      default: begin
        fwc_op.op      = QOP_DELETE_CQ;
        fwc_op.base    = '0;
        fwc_op.size_m1 = '0;
      end
    endcase
  end

  // Creates need a ready function, checked while the port is held
  assign fwc_issue = (fwc_state == FWC_LOCK) && (port_owner == PORT_FWC)
      && (fwc_fn_ready || (fwc_op.op == QOP_DELETE_SQ) || (fwc_op.op == QOP_DELETE_CQ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwc_state             <= FWC_IDLE;
      fwc_req_q             <= '0;
      fwc_rsp_status        <= FWS_OK;
      fwc_rsp_data          <= '0;
      ctrl_all_cfg_wr_valid <= 1'b0;
      ctrl_all_cfg_wr       <= '0;
    end else begin
      ctrl_all_cfg_wr_valid <= 1'b0;
      case (fwc_state)
        FWC_IDLE: begin
          if (fwc_req_valid) begin
            fwc_req_q    <= fwc_req;
            fwc_req_q.fn <= (NUM_FUNCS == 1) ? '0 : fwc_req.fn;
            fwc_state    <= FWC_DECODE;
          end
        end

        FWC_DECODE: begin
          fwc_rsp_status <= fwc_decode_status;
          fwc_rsp_data   <= fwc_decode_data;
          if (fwc_decode_cfg) begin
            ctrl_all_cfg_wr_valid <= 1'b1;
            ctrl_all_cfg_wr       <= fwc_decode_cfg_wr;
          end
          fwc_state <= fwc_needs_port ? FWC_LOCK : FWC_RESPOND;
        end

        // Check readiness again under the lock, because a disable can start after the decode
        FWC_LOCK: begin
          if (port_owner == PORT_FWC) begin
            if (fwc_issue) begin
              fwc_state <= FWC_WAIT;
            end else begin
              fwc_rsp_status <= FWS_NOT_READY;
              fwc_state      <= FWC_RESPOND;
            end
          end
        end

        FWC_WAIT: begin
          if (op_done) begin
            fwc_rsp_status <= qctx_ctrl_op_status;
            fwc_state      <= FWC_RESPOND;
          end
        end

        FWC_RESPOND: begin
          if (fwc_rsp_ready) begin
            fwc_state <= FWC_IDLE;
          end
        end

        default: fwc_state <= FWC_IDLE;
      endcase
    end
  end

  assign fwc_ack = (fwc_state == FWC_DECODE) && (fwc_req_q.op == FWC_SHUTDOWN_ACK)
      && (fwc_decode_status == FWS_OK);

  assign fwc_rsp_valid = fwc_state == FWC_RESPOND;
  assign fwc_rsp.status = fwc_rsp_status;
  assign fwc_rsp.data = fwc_rsp_data;

endmodule
