// Register and doorbell block

module mbo_regs
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // BAR0 AXI4-Lite subordinate
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [BAR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [      FN_W-1:0] s_axil_awuser,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [BAR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [BAR_ADDR_W-1:0] s_axil_araddr,
    input  logic [      FN_W-1:0] s_axil_aruser,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [BAR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // Controller
    output logic                        regs_ctrl_cc_evt_valid,
    input  logic                        ctrl_regs_cc_evt_ready,
    output mbo_cc_evt_t                 regs_ctrl_cc_evt,
    input  mbo_csts_t   [MAX_FUNCS-1:0] ctrl_regs_csts,
    output mbo_cc_t     [MAX_FUNCS-1:0] regs_all_cc,

    // Function state
    // verilator lint_off UNUSEDSIGNAL
    // Only the resetting bit of each function is needed here.
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    // verilator lint_on UNUSEDSIGNAL

    // Queue context store
    output logic           regs_qctx_commit_valid,
    input  logic           qctx_regs_commit_ready,
    output mbo_db_commit_t regs_qctx_commit,
    input  logic           qctx_regs_qinfo_valid,
    input  mbo_qinfo_t     qctx_regs_qinfo,

    // Interrupt register window (INTMS, INTMC, MSI-X table, PBA)
    output logic                          regs_intr_bar_valid,
    input  logic                          intr_regs_bar_ready,
    output mbo_bar_req_t                  regs_intr_bar,
    input  logic                          intr_regs_bar_rsp_valid,
    input  logic         [BAR_DATA_W-1:0] intr_regs_bar_rdata,

    // Error records
    output logic         regs_err_valid,
    input  logic         err_regs_ready,
    output mbo_err_rec_t regs_err_record,
    output logic         regs_err_drop
);

  localparam int ENTRIES = 2 * NUM_QUEUES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DB_INDEX_W = 9;
  localparam int INPUT_DEPTH = 2;
  localparam int B_DEPTH = 8;
  localparam int B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int R_DEPTH = 4;
  localparam int R_COUNT_W = $clog2(R_DEPTH + 1);
  localparam int ERR_DEPTH = 4;
  localparam int TABLE_ENTRY_LSB = 4;
  localparam int TABLE_ENTRY_W = 8;

  // Register offsets
  localparam logic [BAR_ADDR_W-1:0] OFFSET_CAP_LO = 14'h0000;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_CAP_HI = 14'h0004;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_VS = 14'h0008;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_INTMS = 14'h000C;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_INTMC = 14'h0010;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_CC = 14'h0014;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_CSTS = 14'h001C;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_AQA = 14'h0024;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_ASQ_LO = 14'h0028;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_ASQ_HI = 14'h002C;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_ACQ_LO = 14'h0030;
  localparam logic [BAR_ADDR_W-1:0] OFFSET_ACQ_HI = 14'h0034;

  // Fixed register values
  localparam logic [15:0] CAP_MQES = 16'hFFFF;
  localparam logic [1:0] CAP_AMS = 2'b01;
  localparam logic [7:0] CAP_TO = 8'd30;
  localparam logic [7:0] CAP_CSS = 8'h01;
  localparam logic [3:0] CAP_MPSMAX = 4'(MPS_MAX);
  localparam logic [31:0] CAP_LO_VALUE = {CAP_TO, 5'd0, CAP_AMS, 1'b1, CAP_MQES};
  localparam logic [31:0] CAP_HI_VALUE = {8'd0, CAP_MPSMAX, 4'd0, 3'd0, CAP_CSS, 1'b0, 4'd0};
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;
  localparam logic [1:0] MSIX_CONTROL_DWORD = 2'd3;
  localparam logic [31:0] MSIX_CONTROL_RESET = 32'h0000_0001;

  // Base address fields kept per function
  localparam int BASE_LSB = 12;
  localparam int BASE_W = HADDR_W - BASE_LSB;
  localparam int QSIZE_W = 12;

  typedef enum logic [3:0] {
    KIND_IGNORE,
    KIND_DOORBELL,
    KIND_INTR,
    KIND_CC,
    KIND_AQA,
    KIND_ASQ_LO,
    KIND_ASQ_HI,
    KIND_ACQ_LO,
    KIND_ACQ_HI
  } kind_e;

  typedef enum logic [1:0] {
    BAR_IDLE,
    BAR_REQUEST,
    BAR_WAIT
  } bar_state_e;

  typedef struct packed {
    logic [FN_W-1:0]       fn;
    logic [BAR_ADDR_W-1:0] addr;
  } addr_beat_t;

  typedef struct packed {
    logic [BAR_DATA_W-1:0] data;
    logic [3:0]            strb;
  } data_beat_t;

  // Pack CC into its register layout
  function automatic logic [31:0] cc_to_word(input mbo_cc_t cc);
    return {8'd0, cc.iocqes, cc.iosqes, cc.shn, cc.ams, cc.mps, cc.css, 3'd0, cc.en};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of the written word are dropped.
  function automatic mbo_cc_t word_to_cc(input logic [31:0] word);
    mbo_cc_t cc;
    cc.en     = word[0];
    cc.css    = word[6:4];
    cc.mps    = word[10:7];
    cc.ams    = word[13:11];
    cc.shn    = word[15:14];
    cc.iosqes = word[19:16];
    cc.iocqes = word[23:20];
    return cc;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Merge written bytes into a register value
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value,
                                              input logic [31:0] new_value, input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Classify a dword address
  function automatic kind_e decode_kind(input logic [BAR_ADDR_W-3:0] dword_index);
    logic [BAR_ADDR_W-1:0] dword;
    dword = {dword_index, 2'b00};
    if (dword >= BAR_ADDR_W'(BAR_MSIX_TABLE_BASE)) begin
      return KIND_INTR;
    end else if (dword >= BAR_ADDR_W'(BAR_DB_BASE)) begin
      return KIND_DOORBELL;
    end
    case (dword)
      OFFSET_INTMS, OFFSET_INTMC: return KIND_INTR;
      OFFSET_CC: return KIND_CC;
      OFFSET_AQA: return KIND_AQA;
      OFFSET_ASQ_LO: return KIND_ASQ_LO;
      OFFSET_ASQ_HI: return KIND_ASQ_HI;
      OFFSET_ACQ_LO: return KIND_ACQ_LO;
      OFFSET_ACQ_HI: return KIND_ACQ_HI;
      default: return KIND_IGNORE;
    endcase
  endfunction

  // Function number of an access
  function automatic logic [FN_W-1:0] function_of(input logic [FN_W-1:0] user);
    return (NUM_FUNCS == 1) ? '0 : user;
  endfunction

  function automatic logic function_ok(input logic [FN_W-1:0] user);
    return (NUM_FUNCS == 1) || ({1'b0, user} < (FN_W + 1)'(NUM_FUNCS));
  endfunction

  // Per-function registers
  mbo_cc_t                                   cc_q                  [NUM_FUNCS];
  logic          [              QSIZE_W-1:0] asqs_q                [NUM_FUNCS];
  logic          [              QSIZE_W-1:0] acqs_q                [NUM_FUNCS];
  logic          [               BASE_W-1:0] asq_q                 [NUM_FUNCS];
  logic          [               BASE_W-1:0] acq_q                 [NUM_FUNCS];

  // AXI input buffers
  logic                                      aw_fifo_valid;
  logic                                      aw_fifo_pop;
  addr_beat_t                                aw_fifo_in;
  addr_beat_t                                aw_fifo_out;
  logic                                      w_fifo_valid;
  data_beat_t                                w_fifo_in;
  data_beat_t                                w_fifo_out;
  logic                                      ar_fifo_valid;
  logic                                      ar_fifo_pop;
  addr_beat_t                                ar_fifo_in;
  addr_beat_t                                ar_fifo_out;
  // verilator lint_off UNUSEDSIGNAL
  // Buffer counts are not needed, and the response buffers' push readiness is read only by
  // the bound checker.
  logic          [$clog2(INPUT_DEPTH+1)-1:0] aw_fifo_count;
  logic          [$clog2(INPUT_DEPTH+1)-1:0] w_fifo_count;
  logic          [$clog2(INPUT_DEPTH+1)-1:0] ar_fifo_count;
  logic                                      b_fifo_ready;
  logic                                      r_fifo_ready;
  logic          [            B_COUNT_W-1:0] b_fifo_count;
  logic          [            R_COUNT_W-1:0] r_fifo_count;
  logic          [  $clog2(ERR_DEPTH+1)-1:0] err_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Write pipeline
  logic                                      err_fifo_ready;
  logic                                      wr_join;
  logic          [            B_COUNT_W-1:0] wr_outstanding;
  logic                                      b_pop;

  logic                                      wr_valid_s1;
  logic          [                 FN_W-1:0] wr_fn_s1;
  logic                                      wr_fn_ok_s1;
  logic                                      wr_resetting_s1;
  logic          [           BAR_ADDR_W-1:0] wr_addr_s1;
  logic          [           BAR_DATA_W-1:0] wr_data_s1;
  logic          [                      3:0] wr_strb_s1;
  logic                                      wr_issued_s1;
  kind_e                                     wr_kind_s1;
  logic                                      wr_misaligned_s1;
  logic                                      wr_blocking_s1;
  logic                                      wr_leave_s1;
  logic                                      wr_pipe_empty;
  logic          [           DB_INDEX_W-1:0] wr_db_queue_s1;
  logic                                      wr_db_is_cq_s1;
  logic                                      wr_db_s1;
  logic                                      wr_db_range_ok_s1;
  logic          [                 GQ_W-1:0] wr_db_gq_s1;
  logic          [                      1:0] wr_resp_s1;
  mbo_err_code_e                             wr_code_s1;
  mbo_cc_t                                   wr_cc_old_s1;
  logic                                      wr_rdy_s1;
  mbo_cc_t                                   wr_cc_merged_s1;
  mbo_cc_t                                   wr_cc_new_s1;
  logic                                      wr_cc_start_s1;
  logic                                      wr_intr_want_s1;

  logic                                      wr_valid_s2;
  logic          [                 FN_W-1:0] wr_fn_s2;
  logic          [                QID_W-1:0] wr_queue_s2;
  logic                                      wr_is_cq_s2;
  logic          [           BAR_DATA_W-1:0] wr_data_s2;
  logic          [           BAR_ADDR_W-1:0] wr_addr_s2;
  logic          [                      3:0] wr_strb_s2;
  logic          [                      1:0] wr_resp_s2;
  mbo_err_code_e                             wr_code_s2;
  logic                                      wr_lookup_s2;
  logic          [              ENTRY_W-1:0] wr_entry_s2;
  logic                                      qinfo_valid_s1;
  mbo_qinfo_t                                qinfo_s1;

  logic                                      wr_valid_s3;
  logic          [                 FN_W-1:0] wr_fn_s3;
  logic          [                QID_W-1:0] wr_queue_s3;
  logic                                      wr_is_cq_s3;
  logic          [           BAR_DATA_W-1:0] wr_data_s3;
  logic          [           BAR_ADDR_W-1:0] wr_addr_s3;
  logic          [                      3:0] wr_strb_s3;
  logic          [                      1:0] wr_resp_s3;
  mbo_err_code_e                             wr_code_s3;
  logic                                      wr_lookup_s3;
  logic          [              ENTRY_W-1:0] wr_entry_s3;
  logic                                      db_exists_s3;
  logic          [               QPTR_W-1:0] db_size_m1_s3;
  mbo_err_code_e                             wr_final_code_s3;

  logic                                      wr_valid_s4;
  logic          [                 FN_W-1:0] wr_fn_s4;
  logic          [                QID_W-1:0] wr_queue_s4;
  logic          [               QPTR_W-1:0] wr_value_s4;
  logic          [                     31:0] wr_info_s4;
  logic          [                     31:0] wr_info_s3;
  logic          [                      1:0] wr_resp_s4;
  mbo_err_code_e                             wr_code_s4;
  logic                                      wr_update_s4;
  logic          [              ENTRY_W-1:0] wr_entry_s4;

  // Error records
  mbo_err_rec_t                              err_record_s4;
  logic                                      err_push_s4;

  // Read pipeline
  logic                                      rd_load;
  logic          [            R_COUNT_W-1:0] rd_outstanding;
  logic                                      r_pop;
  logic                                      rd_valid_s1;
  logic          [                 FN_W-1:0] rd_fn_s1;
  logic                                      rd_fn_ok_s1;
  logic                                      rd_resetting_s1;
  logic                                      rd_constant_s1;
  logic          [           BAR_DATA_W-1:0] rd_reset_intr_data_s1;
  logic          [           BAR_ADDR_W-1:0] rd_addr_s1;
  logic                                      rd_issued_s1;
  kind_e                                     rd_kind_s1;
  logic                                      rd_misaligned_s1;
  logic                                      rd_intr_s1;
  logic                                      rd_intr_want_s1;
  logic                                      rd_leave_s1;
  logic          [           BAR_DATA_W-1:0] rd_reg_data_s1;
  logic          [           BAR_DATA_W-1:0] rd_data_s1;
  logic          [                      1:0] rd_resp_s1;

  // Interrupt window forwarding
  bar_state_e                                bar_state;
  logic                                      bar_owner_read;
  logic                                      bar_prefer_read;
  logic                                      bar_start;
  logic                                      bar_pick_read;
  logic                                      bar_done;
  logic                                      bar_done_write;
  logic                                      bar_done_read;

  // Accept AW, W and AR into small buffers
  assign aw_fifo_in.fn   = s_axil_awuser;
  assign aw_fifo_in.addr = s_axil_awaddr;
  assign w_fifo_in.data  = s_axil_wdata;
  assign w_fifo_in.strb  = s_axil_wstrb;
  assign ar_fifo_in.fn   = s_axil_aruser;
  assign ar_fifo_in.addr = s_axil_araddr;

  mbo_fifo #(
      .WIDTH($bits(addr_beat_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_awvalid),
      .in_ready (s_axil_awready),
      .in_data  (aw_fifo_in),
      .out_valid(aw_fifo_valid),
      .out_ready(aw_fifo_pop),
      .out_data (aw_fifo_out),
      .count    (aw_fifo_count)
  );

  mbo_fifo #(
      .WIDTH($bits(data_beat_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_wvalid),
      .in_ready (s_axil_wready),
      .in_data  (w_fifo_in),
      .out_valid(w_fifo_valid),
      .out_ready(aw_fifo_pop),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  mbo_fifo #(
      .WIDTH($bits(addr_beat_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_arvalid),
      .in_ready (s_axil_arready),
      .in_data  (ar_fifo_in),
      .out_valid(ar_fifo_valid),
      .out_ready(ar_fifo_pop),
      .out_data (ar_fifo_out),
      .count    (ar_fifo_count)
  );

  // Join AW and W with room reserved for the response
  assign wr_join = aw_fifo_valid && w_fifo_valid && (!wr_valid_s1 || wr_leave_s1)
      && (wr_outstanding < B_COUNT_W'(B_DEPTH));
  assign aw_fifo_pop = wr_join;
  assign b_pop = s_axil_bvalid && s_axil_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
    end else if (wr_join != b_pop) begin
      wr_outstanding <= wr_join ? wr_outstanding + 1'b1 : wr_outstanding - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1  <= 1'b0;
      wr_fn_s1     <= '0;
      wr_fn_ok_s1  <= 1'b0;
      wr_addr_s1   <= '0;
      wr_data_s1   <= '0;
      wr_strb_s1   <= '0;
      wr_issued_s1 <= 1'b0;
    end else begin
      if (wr_join) begin
        wr_valid_s1  <= 1'b1;
        wr_fn_s1     <= function_of(aw_fifo_out.fn);
        wr_fn_ok_s1  <= function_ok(aw_fifo_out.fn);
        wr_addr_s1   <= aw_fifo_out.addr;
        wr_data_s1   <= w_fifo_out.data;
        wr_strb_s1   <= w_fifo_out.strb;
        wr_issued_s1 <= 1'b0;
      end else if (wr_leave_s1) begin
        wr_valid_s1  <= 1'b0;
        wr_issued_s1 <= 1'b0;
      end else if (wr_cc_start_s1 || (bar_start && !bar_pick_read)) begin
        wr_issued_s1 <= 1'b1;
      end
    end
  end

  // Look up whether the functions of the accesses are being reset
  always_comb begin
    wr_resetting_s1 = 1'b0;
    rd_resetting_s1 = 1'b0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (wr_fn_s1 == FN_W'(f)) begin
        wr_resetting_s1 = ctrl_all_fn_state[f].resetting;
      end
      if (rd_fn_s1 == FN_W'(f)) begin
        rd_resetting_s1 = ctrl_all_fn_state[f].resetting;
      end
    end
  end

  // Decode the write
  // A write to a function under reset is treated as a write to a reserved offset, so it
  // completes with OKAY and changes nothing. A write already handed on keeps its kind so that
  // it still waits for its own response.
  assign wr_kind_s1 = (wr_resetting_s1 && !wr_issued_s1) ? KIND_IGNORE : decode_kind(
      wr_addr_s1[BAR_ADDR_W-1:2]
  );
  assign wr_misaligned_s1 = wr_addr_s1[1:0] != 2'b00;
  assign wr_db_queue_s1 = wr_addr_s1[BAR_ADDR_W-3:3];
  assign wr_db_is_cq_s1 = wr_addr_s1[2];
  assign wr_db_s1 = (wr_kind_s1 == KIND_DOORBELL) && !wr_misaligned_s1;
  assign wr_db_range_ok_s1 = wr_fn_ok_s1
      && ({1'b0, wr_db_queue_s1} <= (DB_INDEX_W + 1)'(IOQ_PER_FUNC));
  assign wr_db_gq_s1 = GQ_W'(wr_fn_s1 * QUEUES_PER_FUNC) + GQ_W'(wr_db_queue_s1);
  assign wr_blocking_s1 = !wr_misaligned_s1 && wr_fn_ok_s1
      && ((wr_kind_s1 == KIND_CC) || (wr_kind_s1 == KIND_INTR));

  always_comb begin
    wr_resp_s1 = RESP_OKAY;
    wr_code_s1 = ERR_NONE;
    if (wr_misaligned_s1) begin
      wr_resp_s1 = RESP_SLVERR;
    end else if (wr_db_s1) begin
      if (wr_strb_s1 != 4'hF) begin
        wr_resp_s1 = RESP_SLVERR;
        wr_code_s1 = ERR_BAR_ACCESS;
      end else if (!wr_db_range_ok_s1) begin
        wr_code_s1 = ERR_DB_RANGE;
      end
    end
  end

  // Keep CC and forwarded accesses behind older doorbells
  assign wr_pipe_empty = !wr_valid_s2 && !wr_valid_s3 && !wr_valid_s4;

  always_comb begin
    wr_cc_old_s1 = '0;
    wr_rdy_s1    = 1'b0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (wr_fn_s1 == FN_W'(f)) begin
        wr_cc_old_s1 = cc_q[f];
        wr_rdy_s1    = ctrl_regs_csts[f].rdy;
      end
    end
  end

  // Apply the CC field rule
  // While enabled or ready only EN and SHN take the written value.
  always_comb begin
    wr_cc_merged_s1 = word_to_cc(merge_bytes(cc_to_word(wr_cc_old_s1), wr_data_s1, wr_strb_s1));
    wr_cc_new_s1    = wr_cc_merged_s1;
    if (wr_cc_old_s1.en || wr_rdy_s1) begin
      wr_cc_new_s1     = wr_cc_old_s1;
      wr_cc_new_s1.en  = wr_cc_merged_s1.en;
      wr_cc_new_s1.shn = wr_cc_merged_s1.shn;
    end
  end

  assign wr_cc_start_s1 = wr_valid_s1 && wr_blocking_s1 && (wr_kind_s1 == KIND_CC)
      && !wr_issued_s1 && wr_pipe_empty;
  assign wr_intr_want_s1 = wr_valid_s1 && wr_blocking_s1 && (wr_kind_s1 == KIND_INTR)
      && !wr_issued_s1 && wr_pipe_empty;

  always_comb begin
    wr_leave_s1 = wr_valid_s1;
    if (wr_blocking_s1) begin
      if (wr_kind_s1 == KIND_CC) begin
        wr_leave_s1 = wr_valid_s1 && regs_ctrl_cc_evt_valid && ctrl_regs_cc_evt_ready;
      end else begin
        wr_leave_s1 = bar_done_write;
      end
    end
  end

  // Latch the cc event with the admin queue registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl_cc_evt_valid <= 1'b0;
      regs_ctrl_cc_evt       <= '0;
    end else if (wr_cc_start_s1) begin
      regs_ctrl_cc_evt_valid <= 1'b1;
      regs_ctrl_cc_evt.fn    <= wr_fn_s1;
      regs_ctrl_cc_evt.cc    <= wr_cc_new_s1;
      regs_ctrl_cc_evt.asqs  <= '0;
      regs_ctrl_cc_evt.acqs  <= '0;
      regs_ctrl_cc_evt.asq   <= '0;
      regs_ctrl_cc_evt.acq   <= '0;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (wr_fn_s1 == FN_W'(f)) begin
          regs_ctrl_cc_evt.asqs <= asqs_q[f];
          regs_ctrl_cc_evt.acqs <= acqs_q[f];
          regs_ctrl_cc_evt.asq  <= {asq_q[f], BASE_LSB'(0)};
          regs_ctrl_cc_evt.acq  <= {acq_q[f], BASE_LSB'(0)};
        end
      end
    end else if (ctrl_regs_cc_evt_ready) begin
      regs_ctrl_cc_evt_valid <= 1'b0;
    end
  end

  // Write the per-function registers
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_function
    logic        selected;
    // verilator lint_off UNUSEDSIGNAL
    // Reserved and read-zero bits of the merged words are dropped.
    logic [31:0] aqa_word;
    logic [31:0] asq_lo_word;
    logic [31:0] acq_lo_word;
    // verilator lint_on UNUSEDSIGNAL

    assign selected = wr_valid_s1 && !wr_misaligned_s1 && wr_fn_ok_s1 && (wr_fn_s1 == FN_W'(f));
    assign aqa_word = merge_bytes({4'd0, acqs_q[f], 4'd0, asqs_q[f]}, wr_data_s1, wr_strb_s1);
    assign asq_lo_word = merge_bytes(
        {asq_q[f][31-BASE_LSB:0], BASE_LSB'(0)}, wr_data_s1, wr_strb_s1
    );
    assign acq_lo_word = merge_bytes(
        {acq_q[f][31-BASE_LSB:0], BASE_LSB'(0)}, wr_data_s1, wr_strb_s1
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cc_q[f] <= '0;
      end else if (ctrl_all_fn_state[f].resetting) begin
        cc_q[f] <= '0;
      end else if (selected && wr_cc_start_s1) begin
        cc_q[f] <= wr_cc_new_s1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        asqs_q[f] <= '0;
        acqs_q[f] <= '0;
      end else if (ctrl_all_fn_state[f].resetting) begin
        asqs_q[f] <= '0;
        acqs_q[f] <= '0;
      end else if (selected && (wr_kind_s1 == KIND_AQA)) begin
        asqs_q[f] <= aqa_word[QSIZE_W-1:0];
        acqs_q[f] <= aqa_word[16+:QSIZE_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        asq_q[f] <= '0;
      end else if (ctrl_all_fn_state[f].resetting) begin
        asq_q[f] <= '0;
      end else if (selected && (wr_kind_s1 == KIND_ASQ_LO)) begin
        asq_q[f][31-BASE_LSB:0] <= asq_lo_word[31:BASE_LSB];
      end else if (selected && (wr_kind_s1 == KIND_ASQ_HI)) begin
        asq_q[f][BASE_W-1:32-BASE_LSB] <=
            merge_bytes(asq_q[f][BASE_W-1:32-BASE_LSB], wr_data_s1, wr_strb_s1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acq_q[f] <= '0;
      end else if (ctrl_all_fn_state[f].resetting) begin
        acq_q[f] <= '0;
      end else if (selected && (wr_kind_s1 == KIND_ACQ_LO)) begin
        acq_q[f][31-BASE_LSB:0] <= acq_lo_word[31:BASE_LSB];
      end else if (selected && (wr_kind_s1 == KIND_ACQ_HI)) begin
        acq_q[f][BASE_W-1:32-BASE_LSB] <=
            merge_bytes(acq_q[f][BASE_W-1:32-BASE_LSB], wr_data_s1, wr_strb_s1);
      end
    end
  end

  // Publish CC
  always_comb begin
    regs_all_cc = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      regs_all_cc[f] = cc_q[f];
    end
  end

  // Move the write to the doorbell lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2  <= 1'b0;
      wr_lookup_s2 <= 1'b0;
    end else begin
      wr_valid_s2  <= wr_leave_s1;
      wr_lookup_s2 <= wr_leave_s1 && wr_db_s1 && (wr_code_s1 == ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_leave_s1) begin
      wr_fn_s2    <= wr_fn_s1;
      wr_queue_s2 <= QID_W'(wr_db_queue_s1);
      wr_is_cq_s2 <= wr_db_is_cq_s1;
      wr_data_s2  <= wr_data_s1;
      wr_addr_s2  <= wr_addr_s1;
      wr_strb_s2  <= wr_strb_s1;
      wr_resp_s2  <= wr_resp_s1;
      wr_code_s2  <= wr_code_s1;
      wr_entry_s2 <= ENTRY_W'({wr_db_gq_s1, wr_db_is_cq_s1});
    end
  end

  // Register queue sizes from the context store
  // The size write decodes one of every doorbell entry and meets the drain compares, so it starts
  // from a flop here rather than from the context store's output mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qinfo_valid_s1 <= 1'b0;
    end else begin
      qinfo_valid_s1 <= qctx_regs_qinfo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qctx_regs_qinfo_valid) begin
      qinfo_s1 <= qctx_regs_qinfo;
    end
  end

  mbo_regs_db #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_db (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid_s2  (wr_lookup_s2),
      .lookup_entry_s2  (wr_entry_s2),
      .lookup_exists_s3 (db_exists_s3),
      .lookup_size_m1_s3(db_size_m1_s3),
      .update_valid_s4  (wr_update_s4),
      .update_entry_s4  (wr_entry_s4),
      .update_value_s4  (wr_value_s4),
      .qinfo_valid      (qinfo_valid_s1),
      .qinfo            (qinfo_s1),
      .commit_valid     (regs_qctx_commit_valid),
      .commit_ready     (qctx_regs_commit_ready),
      .commit           (regs_qctx_commit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s3  <= 1'b0;
      wr_lookup_s3 <= 1'b0;
    end else begin
      wr_valid_s3  <= wr_valid_s2;
      wr_lookup_s3 <= wr_lookup_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_s2) begin
      wr_fn_s3    <= wr_fn_s2;
      wr_queue_s3 <= wr_queue_s2;
      wr_is_cq_s3 <= wr_is_cq_s2;
      wr_data_s3  <= wr_data_s2;
      wr_addr_s3  <= wr_addr_s2;
      wr_strb_s3  <= wr_strb_s2;
      wr_resp_s3  <= wr_resp_s2;
      wr_code_s3  <= wr_code_s2;
      wr_entry_s3 <= wr_entry_s2;
    end
  end

  // Check existence and value
  always_comb begin
    wr_final_code_s3 = wr_code_s3;
    if (wr_lookup_s3) begin
      if (!db_exists_s3) begin
        wr_final_code_s3 = ERR_DB_DELETED;
      end else if ((wr_data_s3[BAR_DATA_W-1:QPTR_W] != '0)
          || (wr_data_s3[QPTR_W-1:0] > db_size_m1_s3)) begin
        wr_final_code_s3 = ERR_DB_VALUE;
      end
    end
  end

  // Form the record info
  assign wr_info_s3 = (wr_code_s3 == ERR_BAR_ACCESS) ? {12'd0, wr_strb_s3, 2'd0, wr_addr_s3}
      : {wr_is_cq_s3, wr_data_s3[BAR_DATA_W-2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s4  <= 1'b0;
      wr_update_s4 <= 1'b0;
    end else begin
      wr_valid_s4  <= wr_valid_s3;
      wr_update_s4 <= wr_lookup_s3 && (wr_final_code_s3 == ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_s3) begin
      wr_fn_s4    <= wr_fn_s3;
      wr_queue_s4 <= wr_queue_s3;
      wr_value_s4 <= wr_data_s3[QPTR_W-1:0];
      wr_info_s4  <= wr_info_s3;
      wr_resp_s4  <= wr_resp_s3;
      wr_code_s4  <= wr_final_code_s3;
      wr_entry_s4 <= wr_entry_s3;
    end
  end

  // Return write responses in order
  mbo_fifo #(
      .WIDTH(2),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_valid_s4),
      .in_ready (b_fifo_ready),
      .in_data  (wr_resp_s4),
      .out_valid(s_axil_bvalid),
      .out_ready(s_axil_bready),
      .out_data (s_axil_bresp),
      .count    (b_fifo_count)
  );

  // Build the doorbell error record
  always_comb begin
    err_record_s4           = '0;
    err_record_s4.code      = wr_code_s4;
    err_record_s4.fn        = wr_fn_s4;
    err_record_s4.qid       = wr_queue_s4;
    err_record_s4.info      = wr_info_s4;
    err_record_s4.tag_valid = 1'b0;
  end

  assign err_push_s4 = wr_valid_s4 && (wr_code_s4 != ERR_NONE);

  // Queue tagless records locally
  // The write path never waits for the error stream. A record that finds this FIFO full is
  // dropped here and reported on regs_err_drop for the overflow count.
  mbo_fifo #(
      .WIDTH($bits(mbo_err_rec_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_push_s4),
      .in_ready (err_fifo_ready),
      .in_data  (err_record_s4),
      .out_valid(regs_err_valid),
      .out_ready(err_regs_ready),
      .out_data (regs_err_record),
      .count    (err_fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_err_drop <= 1'b0;
    end else begin
      regs_err_drop <= err_push_s4 && !err_fifo_ready;
    end
  end

  // Take reads with room reserved for the response
  assign rd_load = ar_fifo_valid && (!rd_valid_s1 || rd_leave_s1)
      && (rd_outstanding < R_COUNT_W'(R_DEPTH));
  assign ar_fifo_pop = rd_load;
  assign r_pop = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
    end else if (rd_load != r_pop) begin
      rd_outstanding <= rd_load ? rd_outstanding + 1'b1 : rd_outstanding - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1  <= 1'b0;
      rd_fn_s1     <= '0;
      rd_fn_ok_s1  <= 1'b0;
      rd_addr_s1   <= '0;
      rd_issued_s1 <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_valid_s1  <= 1'b1;
        rd_fn_s1     <= function_of(ar_fifo_out.fn);
        rd_fn_ok_s1  <= function_ok(ar_fifo_out.fn);
        rd_addr_s1   <= ar_fifo_out.addr;
        rd_issued_s1 <= 1'b0;
      end else if (rd_leave_s1) begin
        rd_valid_s1  <= 1'b0;
        rd_issued_s1 <= 1'b0;
      end else if (bar_start && bar_pick_read) begin
        rd_issued_s1 <= 1'b1;
      end
    end
  end

  // Select the register value
  assign rd_kind_s1 = decode_kind(rd_addr_s1[BAR_ADDR_W-1:2]);
  assign rd_misaligned_s1 = rd_addr_s1[1:0] != 2'b00;
  assign rd_intr_s1       = (rd_kind_s1 == KIND_INTR) && !rd_misaligned_s1 && rd_fn_ok_s1
      && (!rd_resetting_s1 || rd_issued_s1);
  assign rd_constant_s1 = ({rd_addr_s1[BAR_ADDR_W-1:2], 2'b00} == OFFSET_CAP_LO)
      || ({rd_addr_s1[BAR_ADDR_W-1:2], 2'b00} == OFFSET_CAP_HI)
      || ({rd_addr_s1[BAR_ADDR_W-1:2], 2'b00} == OFFSET_VS);

  // Give the reset value of the interrupt window, with every table entry masked
  always_comb begin
    rd_reset_intr_data_s1 = '0;
    if ((rd_addr_s1 >= BAR_MSIX_TABLE_BASE) && (rd_addr_s1 < BAR_MSIX_PBA_BASE)
        && (rd_addr_s1[TABLE_ENTRY_LSB+:TABLE_ENTRY_W] < TABLE_ENTRY_W'(QUEUES_PER_FUNC))
        && (rd_addr_s1[3:2] == MSIX_CONTROL_DWORD)) begin
      rd_reset_intr_data_s1 = MSIX_CONTROL_RESET;
    end
  end
  assign rd_intr_want_s1 = rd_valid_s1 && rd_intr_s1 && !rd_issued_s1;

  always_comb begin
    mbo_cc_t                 cc;
    mbo_csts_t               csts;
    logic      [QSIZE_W-1:0] asqs;
    logic      [QSIZE_W-1:0] acqs;
    logic      [ BASE_W-1:0] asq;
    logic      [ BASE_W-1:0] acq;
    cc   = '0;
    csts = '0;
    asqs = '0;
    acqs = '0;
    asq  = '0;
    acq  = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (rd_fn_s1 == FN_W'(f)) begin
        cc   = cc_q[f];
        csts = ctrl_regs_csts[f];
        asqs = asqs_q[f];
        acqs = acqs_q[f];
        asq  = asq_q[f];
        acq  = acq_q[f];
      end
    end
    case ({
      rd_addr_s1[BAR_ADDR_W-1:2], 2'b00
    })
      OFFSET_CAP_LO: rd_reg_data_s1 = CAP_LO_VALUE;
      OFFSET_CAP_HI: rd_reg_data_s1 = CAP_HI_VALUE;
      OFFSET_VS:     rd_reg_data_s1 = VS_VALUE;
      OFFSET_CC:     rd_reg_data_s1 = cc_to_word(cc);
      OFFSET_CSTS:   rd_reg_data_s1 = {28'd0, csts.shst, csts.cfs, csts.rdy};
      OFFSET_AQA:    rd_reg_data_s1 = {4'd0, acqs, 4'd0, asqs};
      OFFSET_ASQ_LO: rd_reg_data_s1 = {asq[31-BASE_LSB:0], BASE_LSB'(0)};
      OFFSET_ASQ_HI: rd_reg_data_s1 = asq[BASE_W-1:32-BASE_LSB];
      OFFSET_ACQ_LO: rd_reg_data_s1 = {acq[31-BASE_LSB:0], BASE_LSB'(0)};
      OFFSET_ACQ_HI: rd_reg_data_s1 = acq[BASE_W-1:32-BASE_LSB];
      default:       rd_reg_data_s1 = '0;
    endcase
  end

  always_comb begin
    rd_resp_s1 = RESP_OKAY;
    rd_data_s1 = '0;
    if (rd_misaligned_s1) begin
      rd_resp_s1 = RESP_SLVERR;
    end else if (rd_intr_s1) begin
      rd_data_s1 = intr_regs_bar_rdata;
    end else if (rd_fn_ok_s1 && rd_resetting_s1) begin
      if (rd_kind_s1 == KIND_INTR) begin
        rd_data_s1 = rd_reset_intr_data_s1;
      end else if (rd_constant_s1) begin
        rd_data_s1 = rd_reg_data_s1;
      end
    end else if (rd_fn_ok_s1) begin
      rd_data_s1 = rd_reg_data_s1;
    end
  end

  assign rd_leave_s1 = rd_valid_s1 && (!rd_intr_s1 || bar_done_read);

  mbo_fifo #(
      .WIDTH(BAR_DATA_W + 2),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_leave_s1),
      .in_ready (r_fifo_ready),
      .in_data  ({rd_data_s1, rd_resp_s1}),
      .out_valid(s_axil_rvalid),
      .out_ready(s_axil_rready),
      .out_data ({s_axil_rdata, s_axil_rresp}),
      .count    (r_fifo_count)
  );

  // Forward one interrupt-window access at a time
  // Reads and writes take turns when both wait.
  assign bar_start = (bar_state == BAR_IDLE) && (wr_intr_want_s1 || rd_intr_want_s1);
  assign bar_pick_read = rd_intr_want_s1 && (!wr_intr_want_s1 || bar_prefer_read);
  assign bar_done = intr_regs_bar_rsp_valid
      && ((bar_state == BAR_WAIT) || ((bar_state == BAR_REQUEST) && intr_regs_bar_ready));
  assign bar_done_write = bar_done && !bar_owner_read;
  assign bar_done_read = bar_done && bar_owner_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_state       <= BAR_IDLE;
      bar_owner_read  <= 1'b0;
      bar_prefer_read <= 1'b0;
      regs_intr_bar   <= '0;
    end else begin
      case (bar_state)
        BAR_IDLE: begin
          if (bar_start) begin
            bar_state       <= BAR_REQUEST;
            bar_owner_read  <= bar_pick_read;
            bar_prefer_read <= !bar_pick_read;
            if (bar_pick_read) begin
              regs_intr_bar.write <= 1'b0;
              regs_intr_bar.fn    <= rd_fn_s1;
              regs_intr_bar.addr  <= rd_addr_s1;
              regs_intr_bar.wdata <= '0;
              regs_intr_bar.wstrb <= '0;
            end else begin
              regs_intr_bar.write <= 1'b1;
              regs_intr_bar.fn    <= wr_fn_s1;
              regs_intr_bar.addr  <= wr_addr_s1;
              regs_intr_bar.wdata <= wr_data_s1;
              regs_intr_bar.wstrb <= wr_strb_s1;
            end
          end
        end
        BAR_REQUEST: begin
          if (intr_regs_bar_ready) begin
            bar_state <= intr_regs_bar_rsp_valid ? BAR_IDLE : BAR_WAIT;
          end
        end
        BAR_WAIT: begin
          if (intr_regs_bar_rsp_valid) begin
            bar_state <= BAR_IDLE;
          end
        end
        default: bar_state <= BAR_IDLE;
      endcase
    end
  end

  assign regs_intr_bar_valid = bar_state == BAR_REQUEST;

endmodule
