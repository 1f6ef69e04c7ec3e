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

    // Idle and status inputs
    input logic [MAX_FUNCS-1:0]      hport_ctrl_fn_idle,
    input logic [MAX_FUNCS-1:0]      parse_ctrl_fn_idle,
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

  // Shutdown status values
  localparam logic [1:0] SHST_NORMAL = 2'd0;
  localparam logic [1:0] SHST_BUSY = 2'd1;
  localparam logic [1:0] SHST_DONE = 2'd2;

  // Function state word of FWC_READ_STATUS
  localparam int STATE_READY_BIT = 0;
  localparam int STATE_DISABLING_BIT = 1;
  localparam int STATE_QUIESCE_BIT = 2;
  localparam int STATE_EPOCH_LSB = 4;
  localparam int STATE_RDY_BIT = 8;
  localparam int STATE_CFS_BIT = 9;
  localparam int STATE_SHST_LSB = 10;
  localparam int STATE_EN_BIT = 12;

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_DECIDE,
    ENG_LOCK,
    ENG_CREATE_CQ,
    ENG_CREATE_SQ,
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

  // Per-function controller state
  logic          [               NUM_FUNCS-1:0] fn_en;
  logic          [               NUM_FUNCS-1:0] fn_ready;
  logic          [               NUM_FUNCS-1:0] fn_disabling;
  logic          [               NUM_FUNCS-1:0] fn_quiesce;
  logic          [                 EPOCH_W-1:0] fn_epoch            [NUM_FUNCS];
  logic          [               NUM_FUNCS-1:0] fn_rdy;
  logic          [               NUM_FUNCS-1:0] fn_cfs;
  logic          [                         1:0] fn_shst             [NUM_FUNCS];
  logic          [               NUM_FUNCS-1:0] fn_shutdown_wait;

  // Queues created by this block
  logic          [              NUM_QUEUES-1:0] sq_created;
  logic          [              NUM_QUEUES-1:0] cq_created;

  // Event queue
  logic                                         cc_fifo_valid;
  logic                                         cc_fifo_pop;
  mbo_cc_evt_t                                  cc_fifo_out;
  // verilator lint_off UNUSEDSIGNAL
  // FIFO counts are not needed.
  logic          [ $clog2(CC_FIFO_DEPTH+1)-1:0] cc_fifo_count;
  logic          [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Queue context port
  port_owner_e                                  port_owner;
  logic                                         port_prefer_fwc;
  logic                                         port_engine_request;
  logic                                         port_fwc_request;
  logic                                         port_release;
  logic                                         op_issue;
  mbo_qop_t                                     op_issue_data;
  logic                                         op_waiting;
  logic                                         op_done;
  logic          [           QUEUE_INDEX_W-1:0] op_queue;

  // Event engine
  engine_state_e                                eng_state;
  mbo_cc_evt_t                                  eng_evt;
  logic          [              FN_INDEX_W-1:0] eng_fn_index;
  logic                                         eng_enabling;
  logic                                         eng_issued;
  mbo_err_code_e                                eng_code;
  logic                                         eng_en_seen;
  logic                                         eng_checks_ok;
  logic          [         QUEUES_PER_FUNC-1:0] eng_sq_slice;
  logic          [         QUEUES_PER_FUNC-1:0] eng_cq_slice;
  logic          [             QID_INDEX_W-1:0] eng_scan_sq_qid;
  logic          [             QID_INDEX_W-1:0] eng_scan_cq_qid;
  logic                                         eng_target_is_cq;
  logic          [                    GQ_W-1:0] eng_target_gq;
  logic                                         eng_issue;
  mbo_qop_t                                     eng_op;
  logic                                         eng_rec_push;

  // Shutdown completion
  logic          [               NUM_FUNCS-1:0] sd_idle_s1;
  logic          [               NUM_FUNCS-1:0] sd_candidates;
  logic          [              FN_INDEX_W-1:0] sd_fn_index;
  logic                                         sd_push;

  // Firmware control
  fwc_state_e                                   fwc_state;
  mbo_fwc_req_t                                 fwc_req_q;
  logic                                         fwc_fn_ok;
  logic          [              FN_INDEX_W-1:0] fwc_fn_index;
  logic                                         fwc_qid_ok;
  logic                                         fwc_cqid_ok;
  logic                                         fwc_vector_ok;
  logic                                         fwc_param_ok;
  logic                                         fwc_needs_port;
  logic          [                         3:0] fwc_decode_status;
  logic          [                        31:0] fwc_decode_data;
  logic                                         fwc_decode_cfg;
  mbo_cfg_wr_t                                  fwc_decode_cfg_wr;
  logic                                         fwc_fn_ready;
  logic                                         fwc_issue;
  mbo_qop_t                                     fwc_op;
  logic          [                         3:0] fwc_rsp_status;
  logic          [                        31:0] fwc_rsp_data;

  // Records
  logic                                         rec_push;
  mbo_err_rec_t                                 rec_data;
  logic                                         rec_fifo_ready;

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

  // Look up the event's function
  assign eng_fn_index = FN_INDEX_W'(eng_evt.fn);

  always_comb begin
    eng_en_seen  = 1'b0;
    eng_sq_slice = '0;
    eng_cq_slice = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (eng_fn_index == FN_INDEX_W'(f)) begin
        eng_en_seen  = fn_en[f];
        eng_sq_slice = sq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
        eng_cq_slice = cq_created[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC];
      end
    end
  end

  // Check CC and the admin queue sizes
  assign eng_checks_ok = (eng_evt.cc.mps <= MPS_W'(MPS_MAX)) && (eng_evt.cc.ams <= 3'd1)
      && (eng_evt.cc.css == 3'd0) && (eng_evt.asqs != '0) && (eng_evt.acqs != '0);

  // Find the lowest created queue of the function
  always_comb begin
    eng_scan_sq_qid = '0;
    eng_scan_cq_qid = '0;
    for (int q = QUEUES_PER_FUNC - 1; q >= 0; q--) begin
      if (eng_sq_slice[q]) begin
        eng_scan_sq_qid = QID_INDEX_W'(q);
      end
      if (eng_cq_slice[q]) begin
        eng_scan_cq_qid = QID_INDEX_W'(q);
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
  assign eng_rec_push = (eng_state == ENG_REPORT) && rec_fifo_ready;
  assign cc_fifo_pop = (eng_state == ENG_IDLE) && cc_fifo_valid;

  // Sequence enable, disable and shutdown start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state        <= ENG_IDLE;
      eng_evt          <= '0;
      eng_enabling     <= 1'b0;
      eng_issued       <= 1'b0;
      eng_code         <= ERR_NONE;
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
          if (cc_fifo_valid) begin
            eng_evt   <= cc_fifo_out;
            eng_state <= ENG_DECIDE;
          end
        end

        ENG_DECIDE: begin
          if (!eng_en_seen && eng_evt.cc.en) begin
            eng_enabling <= 1'b1;
            if (eng_checks_ok) begin
              eng_state <= ENG_LOCK;
            end else begin
              eng_code  <= EVT_ENABLE_FAILED;
              eng_state <= ENG_REPORT;
            end
          end else if (eng_en_seen && !eng_evt.cc.en) begin
            eng_enabling <= 1'b0;
            eng_state    <= ENG_LOCK;
          end else begin
            eng_state <= ENG_IDLE;
          end
        end

        ENG_LOCK: begin
          if (port_owner == PORT_ENGINE) begin
            eng_state <= eng_enabling ? ENG_CREATE_CQ : ENG_SCAN;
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

        ENG_SCAN: begin
          if (|eng_sq_slice) begin
            eng_target_is_cq <= 1'b0;
            eng_target_gq    <= queue_index(eng_evt.fn, QID_W'(eng_scan_sq_qid));
            eng_state        <= ENG_DELETE;
          end else if (|eng_cq_slice) begin
            eng_target_is_cq <= 1'b1;
            eng_target_gq    <= queue_index(eng_evt.fn, QID_W'(eng_scan_cq_qid));
            eng_state        <= ENG_DELETE;
          end else begin
            eng_state <= ENG_FINISH;
          end
        end

        ENG_DELETE: begin
          if (op_done) begin
            eng_state <= ENG_SCAN;
          end
        end

        ENG_FINISH: begin
          eng_code  <= EVT_DISABLED;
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

  // Wait for every idle signal of a shutting-down function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_idle_s1 <= '0;
    end else begin
      sd_idle_s1 <= NUM_FUNCS'(parse_ctrl_fn_idle & cpl_ctrl_fn_idle & intr_ctrl_fn_idle
          & hport_ctrl_fn_idle);
    end
  end

  assign sd_candidates = fn_shutdown_wait & sd_idle_s1;

  always_comb begin
    sd_fn_index = '0;
    for (int f = NUM_FUNCS - 1; f >= 0; f--) begin
      if (sd_candidates[f]) begin
        sd_fn_index = FN_INDEX_W'(f);
      end
    end
  end

  assign sd_push = (|sd_candidates) && rec_fifo_ready && (eng_state != ENG_REPORT)
      && (eng_state != ENG_DECIDE) && (eng_state != ENG_FINISH);

  // Update the per-function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_function
    logic engine_here;
    logic decide_here;
    logic shutdown_done_here;

    assign engine_here = eng_fn_index == FN_INDEX_W'(f);
    assign decide_here = engine_here && (eng_state == ENG_DECIDE);
    assign shutdown_done_here = sd_push && (sd_fn_index == FN_INDEX_W'(f));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_en[f]            <= 1'b0;
        fn_ready[f]         <= 1'b0;
        fn_disabling[f]     <= 1'b0;
        fn_quiesce[f]       <= 1'b0;
        fn_epoch[f]         <= '0;
        fn_rdy[f]           <= 1'b0;
        fn_cfs[f]           <= 1'b0;
        fn_shst[f]          <= SHST_NORMAL;
        fn_shutdown_wait[f] <= 1'b0;
      end else begin
        // Enable, disable or shutdown request
        if (decide_here) begin
          if (!fn_en[f] && eng_evt.cc.en) begin
            fn_en[f] <= 1'b1;
            if (!eng_checks_ok) begin
              fn_cfs[f] <= 1'b1;
            end
          end else if (fn_en[f] && !eng_evt.cc.en) begin
            fn_en[f]            <= 1'b0;
            fn_ready[f]         <= 1'b0;
            fn_disabling[f]     <= 1'b1;
            fn_epoch[f]         <= fn_epoch[f] + 1'b1;
            fn_shutdown_wait[f] <= 1'b0;
          end else if (fn_en[f] && (eng_evt.cc.shn != 2'd0) && fn_ready[f] && !fn_quiesce[f]) begin
            fn_quiesce[f]       <= 1'b1;
            fn_shst[f]          <= SHST_BUSY;
            fn_shutdown_wait[f] <= 1'b1;
          end
        end

        // Admin queue creation result
        if (engine_here && op_done && (port_owner == PORT_ENGINE)) begin
          if ((eng_state == ENG_CREATE_CQ) && (qctx_ctrl_op_status != FWS_OK)) begin
            fn_cfs[f] <= 1'b1;
          end else if (eng_state == ENG_CREATE_SQ) begin
            if (qctx_ctrl_op_status == FWS_OK) begin
              fn_rdy[f]   <= 1'b1;
              fn_ready[f] <= 1'b1;
            end else begin
              fn_cfs[f] <= 1'b1;
            end
          end
        end

        // Disable complete
        if (engine_here && (eng_state == ENG_FINISH)) begin
          fn_rdy[f]       <= 1'b0;
          fn_cfs[f]       <= 1'b0;
          fn_shst[f]      <= SHST_NORMAL;
          fn_disabling[f] <= 1'b0;
          fn_quiesce[f]   <= 1'b0;
        end

        // Shutdown complete
        if (shutdown_done_here) begin
          fn_shst[f]          <= SHST_DONE;
          fn_shutdown_wait[f] <= 1'b0;
        end
      end
    end
  end

  // Publish CSTS and the function state
  always_comb begin
    ctrl_regs_csts    = '0;
    ctrl_all_fn_state = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      ctrl_regs_csts[f].rdy          = fn_rdy[f];
      ctrl_regs_csts[f].cfs          = fn_cfs[f];
      ctrl_regs_csts[f].shst         = fn_shst[f];
      ctrl_all_fn_state[f].ready     = fn_ready[f];
      ctrl_all_fn_state[f].disabling = fn_disabling[f];
      ctrl_all_fn_state[f].quiesce   = fn_quiesce[f];
      ctrl_all_fn_state[f].epoch     = fn_epoch[f];
    end
  end

  // Queue event records
  always_comb begin
    rec_push = eng_rec_push || sd_push;
    rec_data = '0;
    if (eng_rec_push) begin
      rec_data.code = eng_code;
      rec_data.fn   = eng_evt.fn;
    end else begin
      rec_data.code = EVT_SHUTDOWN_DONE;
      rec_data.fn   = FN_W'(sd_fn_index);
    end
  end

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
    fwc_fn_ready = 1'b0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fwc_fn_index == FN_INDEX_W'(f)) begin
        fwc_fn_ready = fn_ready[f];
      end
    end
  end

  // Check the request fields
  assign fwc_qid_ok = (fwc_req_q.qid != '0) && ({1'b0, fwc_req_q.qid} <= (QID_W + 1)'(IOQ_PER_FUNC));
  assign fwc_cqid_ok = (fwc_req_q.aux != '0) && (fwc_req_q.aux <= 16'(IOQ_PER_FUNC));
  assign fwc_vector_ok = fwc_req_q.aux < 16'(QUEUES_PER_FUNC);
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
        fwc_decode_cfg_wr.target = CFG_COALESCE;
        fwc_decode_cfg_wr.index  = fwc_req_q.aux[8:0];
        if (!fwc_fn_ok) begin
          fwc_decode_status = FWS_BAD_PARAM;
        end else if (!fwc_vector_ok) begin
          fwc_decode_status = FWS_BAD_VECTOR;
        end else begin
          fwc_decode_cfg = 1'b1;
        end
      end
      FWC_SET_TICK: begin
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = CFG_TICK;
        fwc_decode_cfg_wr.fn     = '0;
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
                fwc_decode_data[STATE_READY_BIT]          = fn_ready[f];
                fwc_decode_data[STATE_DISABLING_BIT]      = fn_disabling[f];
                fwc_decode_data[STATE_QUIESCE_BIT]        = fn_quiesce[f];
                fwc_decode_data[STATE_EPOCH_LSB+:EPOCH_W] = fn_epoch[f];
                fwc_decode_data[STATE_RDY_BIT]            = fn_rdy[f];
                fwc_decode_data[STATE_CFS_BIT]            = fn_cfs[f];
                fwc_decode_data[STATE_SHST_LSB+:2]        = fn_shst[f];
                fwc_decode_data[STATE_EN_BIT]             = fn_en[f];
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

  assign fwc_rsp_valid  = fwc_state == FWC_RESPOND;
  assign fwc_rsp.status = fwc_rsp_status;
  assign fwc_rsp.data   = fwc_rsp_data;

endmodule
