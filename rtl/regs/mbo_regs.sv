// Register and doorbell block

module mbo_regs
  import mbo_pkg::*;
  import mbo_regs_pkg::*;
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

  localparam int INPUT_DEPTH = 2;
  localparam int B_DEPTH = 8;
  localparam int B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int R_DEPTH = 4;
  localparam int R_COUNT_W = $clog2(R_DEPTH + 1);

  typedef struct packed {
    logic [FN_W-1:0]       fn;
    logic [BAR_ADDR_W-1:0] addr;
  } addr_beat_t;

  typedef struct packed {
    logic [BAR_DATA_W-1:0] data;
    logic [3:0]            strb;
  } data_beat_t;

  // Function number of an access
  function automatic logic [FN_W-1:0] function_of(input logic [FN_W-1:0] user);
    return (NUM_FUNCS == 1) ? '0 : user;
  endfunction

  function automatic logic function_ok(input logic [FN_W-1:0] user);
    return (NUM_FUNCS == 1) || ({1'b0, user} < (FN_W + 1)'(NUM_FUNCS));
  endfunction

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
  // verilator lint_on UNUSEDSIGNAL

  // Write pipeline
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
  logic                                      wr_cc_start_s1;
  logic                                      wr_intr_want_s1;
  logic                                      wr_lookup_s1;

  logic                                      wr_valid_s4;
  logic          [                      1:0] wr_resp_s4;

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
  logic                                      bar_start;
  logic                                      bar_pick_read;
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

  // Keep the per-function registers
  mbo_regs_file #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_file (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_valid_s1           (wr_valid_s1),
      .wr_fn_s1              (wr_fn_s1),
      .wr_fn_ok_s1           (wr_fn_ok_s1),
      .wr_misaligned_s1      (wr_misaligned_s1),
      .wr_kind_s1            (wr_kind_s1),
      .wr_data_s1            (wr_data_s1),
      .wr_strb_s1            (wr_strb_s1),
      .wr_cc_start_s1        (wr_cc_start_s1),
      .rd_fn_s1              (rd_fn_s1),
      .rd_dword_s1           (rd_addr_s1[BAR_ADDR_W-1:2]),
      .rd_reg_data_s1        (rd_reg_data_s1),
      .regs_ctrl_cc_evt_valid(regs_ctrl_cc_evt_valid),
      .ctrl_regs_cc_evt_ready(ctrl_regs_cc_evt_ready),
      .regs_ctrl_cc_evt      (regs_ctrl_cc_evt),
      .ctrl_regs_csts        (ctrl_regs_csts),
      .regs_all_cc           (regs_all_cc),
      .ctrl_all_fn_state     (ctrl_all_fn_state)
  );

  // Check doorbells and build error records
  assign wr_lookup_s1 = wr_db_s1 && (wr_code_s1 == ERR_NONE);

  mbo_regs_doorbell #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_doorbell (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_leave_s1           (wr_leave_s1),
      .wr_lookup_s1          (wr_lookup_s1),
      .wr_fn_s1              (wr_fn_s1),
      .wr_queue_s1           (QID_W'(wr_db_queue_s1)),
      .wr_db_is_cq_s1        (wr_db_is_cq_s1),
      .wr_db_gq_s1           (wr_db_gq_s1),
      .wr_addr_s1            (wr_addr_s1),
      .wr_data_s1            (wr_data_s1),
      .wr_strb_s1            (wr_strb_s1),
      .wr_resp_s1            (wr_resp_s1),
      .wr_code_s1            (wr_code_s1),
      .wr_pipe_empty         (wr_pipe_empty),
      .wr_valid_s4           (wr_valid_s4),
      .wr_resp_s4            (wr_resp_s4),
      .regs_qctx_commit_valid(regs_qctx_commit_valid),
      .qctx_regs_commit_ready(qctx_regs_commit_ready),
      .regs_qctx_commit      (regs_qctx_commit),
      .qctx_regs_qinfo_valid (qctx_regs_qinfo_valid),
      .qctx_regs_qinfo       (qctx_regs_qinfo),
      .regs_err_valid        (regs_err_valid),
      .err_regs_ready        (err_regs_ready),
      .regs_err_record       (regs_err_record),
      .regs_err_drop         (regs_err_drop)
  );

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

  // Decode the read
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

  // Forward interrupt-window accesses
  mbo_regs_window u_window (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .wr_intr_want_s1        (wr_intr_want_s1),
      .wr_fn_s1               (wr_fn_s1),
      .wr_addr_s1             (wr_addr_s1),
      .wr_data_s1             (wr_data_s1),
      .wr_strb_s1             (wr_strb_s1),
      .rd_intr_want_s1        (rd_intr_want_s1),
      .rd_fn_s1               (rd_fn_s1),
      .rd_addr_s1             (rd_addr_s1),
      .bar_start              (bar_start),
      .bar_pick_read          (bar_pick_read),
      .bar_done_write         (bar_done_write),
      .bar_done_read          (bar_done_read),
      .regs_intr_bar_valid    (regs_intr_bar_valid),
      .intr_regs_bar_ready    (intr_regs_bar_ready),
      .regs_intr_bar          (regs_intr_bar),
      .intr_regs_bar_rsp_valid(intr_regs_bar_rsp_valid)
  );

endmodule
