// Controller firmware command decoder

module mbo_ctrl_fwc
  import mbo_pkg::*;
  import mbo_ctrl_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1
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

    // Function state
    input mbo_ctrl_fn_t [NUM_FUNCS-1:0] fn_all_state,

    // Status inputs
    input logic [         15:0]      err_ctrl_overflow,
    input logic [    TAG_W-1:0]      parse_all_io_free,
    input logic [MAX_FUNCS-1:0][6:0] parse_all_admin_free,

    // Configuration broadcast
    output logic        ctrl_all_cfg_wr_valid,
    output mbo_cfg_wr_t ctrl_all_cfg_wr,

    // Queue context port
    input  mbo_ctrl_port_e       port_owner,
    input  logic                 op_done,
    input  logic           [3:0] qctx_ctrl_op_status,
    output mbo_ctrl_fwc_e        fwc_state,
    output logic                 fwc_op_issue,
    output mbo_qop_t             fwc_op,

    // Shutdown acknowledge
    output logic                  fwc_fn_ack,
    output logic [FN_INDEX_W-1:0] fwc_fn_index
);

  localparam int BASE_ALIGN_W = 12;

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

  // Global index of a queue or vector of a function
  function automatic logic [GQ_W-1:0] queue_index(input logic [FN_W-1:0] fn,
                                                  input logic [QID_W-1:0] qid);
    return GQ_W'(fn * QUEUES_PER_FUNC) + GQ_W'(qid);
  endfunction

  mbo_fwc_req_t              fwc_req_q;
  logic                      fwc_qid_ok;
  logic                      fwc_cqid_ok;
  logic                      fwc_vector_ok;
  logic                      fwc_coalesce_vector_ok;
  logic                      fwc_param_ok;
  logic                      fwc_needs_port;
  logic               [ 3:0] fwc_decode_status;
  logic               [31:0] fwc_decode_data;
  logic                      fwc_decode_cfg;
  mbo_cfg_wr_t               fwc_decode_cfg_wr;
  logic                      fwc_fn_ready;
  mbo_ctrl_shutdown_e        fwc_fn_shutdown;
  logic                      fwc_ack;
  logic                      fwc_issue;
  logic               [ 3:0] fwc_rsp_status;
  logic               [31:0] fwc_rsp_data;

  // Take one firmware request at a time
  assign fwc_req_ready = fwc_state == FWC_IDLE;
  assign fwc_fn_index  = FN_INDEX_W'(fwc_req_q.fn);

  always_comb begin
    fwc_fn_ready    = 1'b0;
    fwc_fn_shutdown = SD_NONE;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fwc_fn_index == FN_INDEX_W'(f)) begin
        fwc_fn_ready    = fn_all_state[f].ready;
        fwc_fn_shutdown = fn_all_state[f].shutdown;
      end
    end
  end

  // Check the request fields
  assign fwc_qid_ok = (fwc_req_q.qid != '0) && ({1'b0, fwc_req_q.qid} <= (QID_W + 1)'(IOQ_PER_FUNC));
  assign fwc_cqid_ok = (fwc_req_q.aux != '0) && (fwc_req_q.aux <= 16'(IOQ_PER_FUNC));
  assign fwc_vector_ok = fwc_req_q.aux < 16'(QUEUES_PER_FUNC);
  assign fwc_coalesce_vector_ok = fwc_req_q.aux[8:0] < 9'(QUEUES_PER_FUNC);
  assign fwc_param_ok = fwc_req_q.flags[FWC_FLAG_PC]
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
        end else if (!fwc_fn_ready) begin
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
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = CFG_NAMESPACE;
        fwc_decode_cfg_wr.index  = 9'(fwc_req_q.aux[NSID_W-1:0]);
      end
      FWC_SET_ARB: begin
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = CFG_ARB;
      end
      FWC_SET_FN_ARB: begin
        fwc_decode_cfg           = 1'b1;
        fwc_decode_cfg_wr.target = CFG_FN_ARB;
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
        if (fwc_req_q.aux[COALESCE_VECTOR_BIT] && !fwc_coalesce_vector_ok) begin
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
        if (fwc_fn_shutdown == SD_NONE) begin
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
                fwc_decode_data[STATE_READY_BIT]          = fn_all_state[f].ready;
                fwc_decode_data[STATE_DISABLING_BIT]      = fn_all_state[f].disabling;
                fwc_decode_data[STATE_QUIESCE_BIT]        = fn_all_state[f].quiesce;
                fwc_decode_data[STATE_RESETTING_BIT]      = fn_all_state[f].resetting;
                fwc_decode_data[STATE_EPOCH_LSB+:EPOCH_W] = fn_all_state[f].epoch;
                fwc_decode_data[STATE_RDY_BIT]            = fn_all_state[f].rdy;
                fwc_decode_data[STATE_CFS_BIT]            = fn_all_state[f].cfs;
                fwc_decode_data[STATE_SHST_LSB+:2]        = fn_all_state[f].shst;
                fwc_decode_data[STATE_EN_BIT]             = fn_all_state[f].en;
              end
            end
          end
          default:           fwc_decode_status = FWS_BAD_PARAM;
        endcase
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

  assign fwc_op_issue = fwc_issue;
  assign fwc_fn_ack = fwc_ack;

endmodule
