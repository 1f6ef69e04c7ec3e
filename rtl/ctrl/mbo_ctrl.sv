// Controller state

module mbo_ctrl
  import mbo_pkg::*;
  import mbo_ctrl_pkg::*;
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

  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int QUEUE_INDEX_W = $clog2(NUM_QUEUES);

  // Queues created by this block
  logic             [   NUM_QUEUES-1:0] sq_created;
  logic             [   NUM_QUEUES-1:0] cq_created;

  // Queue context port
  mbo_ctrl_port_e                       port_owner;
  logic                                 port_prefer_fwc;
  logic                                 port_engine_request;
  logic                                 port_fwc_request;
  logic                                 port_release;
  logic                                 op_issue;
  mbo_qop_t                             op_issue_data;
  logic                                 op_waiting;
  logic                                 op_done;
  logic             [QUEUE_INDEX_W-1:0] op_queue;

  // Event engine
  mbo_ctrl_engine_e                     eng_state;
  logic             [   FN_INDEX_W-1:0] eng_fn_index;
  logic                                 eng_cc_en;
  logic             [              1:0] eng_cc_shn;
  logic                                 eng_checks_ok;
  logic                                 eng_issue;
  mbo_qop_t                             eng_op;
  logic                                 scan_take;
  logic             [   FN_INDEX_W-1:0] scan_fn_index;
  logic                                 scan_shutdown_done;
  logic             [    NUM_FUNCS-1:0] flr_req_s1;

  // Firmware control
  mbo_ctrl_fwc_e                        fwc_state;
  logic                                 fwc_issue;
  mbo_qop_t                             fwc_op;
  logic                                 fwc_ack;
  logic             [   FN_INDEX_W-1:0] fwc_fn_index;

  // Function state
  mbo_ctrl_fn_t     [    NUM_FUNCS-1:0] fn_all_state;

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

  // Enable, disable and shutdown sequencing
  mbo_ctrl_engine #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_engine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ctrl_cc_evt_valid   (regs_ctrl_cc_evt_valid),
      .ctrl_regs_cc_evt_ready   (ctrl_regs_cc_evt_ready),
      .regs_ctrl_cc_evt         (regs_ctrl_cc_evt),
      .fn_all_state             (fn_all_state),
      .sq_created               (sq_created),
      .cq_created               (cq_created),
      .port_owner               (port_owner),
      .op_done                  (op_done),
      .qctx_ctrl_op_status      (qctx_ctrl_op_status),
      .engine_op_issue          (eng_issue),
      .engine_op                (eng_op),
      .cfg_flr_req              (cfg_flr_req),
      .cfg_flr_done             (cfg_flr_done),
      .hport_ctrl_fn_idle       (hport_ctrl_fn_idle),
      .parse_ctrl_fn_idle       (parse_ctrl_fn_idle),
      .walk_ctrl_fn_idle        (walk_ctrl_fn_idle),
      .cpl_ctrl_fn_idle         (cpl_ctrl_fn_idle),
      .intr_ctrl_fn_idle        (intr_ctrl_fn_idle),
      .engine_state             (eng_state),
      .engine_fn_index          (eng_fn_index),
      .engine_cc_en             (eng_cc_en),
      .engine_cc_shn            (eng_cc_shn),
      .engine_checks_ok         (eng_checks_ok),
      .engine_scan_take         (scan_take),
      .engine_scan_index        (scan_fn_index),
      .engine_scan_shutdown_done(scan_shutdown_done),
      .engine_flr_req           (flr_req_s1),
      .ctrl_err_valid           (ctrl_err_valid),
      .err_ctrl_ready           (err_ctrl_ready),
      .ctrl_err_record          (ctrl_err_record)
  );

  // Per-function state
  mbo_ctrl_fn #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_fn (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_state             (eng_state),
      .engine_fn_index          (eng_fn_index),
      .engine_cc_en             (eng_cc_en),
      .engine_cc_shn            (eng_cc_shn),
      .engine_checks_ok         (eng_checks_ok),
      .port_owner               (port_owner),
      .op_done                  (op_done),
      .qctx_ctrl_op_status      (qctx_ctrl_op_status),
      .fwc_fn_ack               (fwc_ack),
      .fwc_fn_index             (fwc_fn_index),
      .engine_scan_take         (scan_take),
      .engine_scan_index        (scan_fn_index),
      .engine_scan_shutdown_done(scan_shutdown_done),
      .engine_flr_req           (flr_req_s1),
      .fn_all_state             (fn_all_state),
      .ctrl_regs_csts           (ctrl_regs_csts),
      .ctrl_all_fn_state        (ctrl_all_fn_state)
  );

  // Firmware control port
  mbo_ctrl_fwc #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_fwc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fwc_req_valid        (fwc_req_valid),
      .fwc_req_ready        (fwc_req_ready),
      .fwc_req              (fwc_req),
      .fwc_rsp_valid        (fwc_rsp_valid),
      .fwc_rsp_ready        (fwc_rsp_ready),
      .fwc_rsp              (fwc_rsp),
      .fn_all_state         (fn_all_state),
      .err_ctrl_overflow    (err_ctrl_overflow),
      .parse_all_io_free    (parse_all_io_free),
      .parse_all_admin_free (parse_all_admin_free),
      .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
      .ctrl_all_cfg_wr      (ctrl_all_cfg_wr),
      .port_owner           (port_owner),
      .op_done              (op_done),
      .qctx_ctrl_op_status  (qctx_ctrl_op_status),
      .fwc_state            (fwc_state),
      .fwc_op_issue         (fwc_issue),
      .fwc_op               (fwc_op),
      .fwc_fn_ack           (fwc_ack),
      .fwc_fn_index         (fwc_fn_index)
  );

endmodule
