// Controller register file

module mbo_regs_file
  import mbo_pkg::*;
  import mbo_regs_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic clk,
    input logic rst_n,

    // Write stage
    input logic                   wr_valid_s1,
    input logic  [      FN_W-1:0] wr_fn_s1,
    input logic                   wr_fn_ok_s1,
    input logic                   wr_misaligned_s1,
    input kind_e                  wr_kind_s1,
    input logic  [BAR_DATA_W-1:0] wr_data_s1,
    input logic  [           3:0] wr_strb_s1,
    input logic                   wr_cc_start_s1,

    // Read stage
    input  logic [      FN_W-1:0] rd_fn_s1,
    input  logic [BAR_ADDR_W-3:0] rd_dword_s1,
    output logic [BAR_DATA_W-1:0] rd_reg_data_s1,

    // Controller
    output logic                        regs_ctrl_cc_evt_valid,
    input  logic                        ctrl_regs_cc_evt_ready,
    output mbo_cc_evt_t                 regs_ctrl_cc_evt,
    input  mbo_csts_t   [MAX_FUNCS-1:0] ctrl_regs_csts,
    output mbo_cc_t     [MAX_FUNCS-1:0] regs_all_cc,

    // Function state
    // verilator lint_off UNUSEDSIGNAL
    // Only the resetting bit of each function is needed here.
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state
    // verilator lint_on UNUSEDSIGNAL
);

  // Per-function registers
  mbo_cc_t               cc_q            [NUM_FUNCS];
  logic    [QSIZE_W-1:0] asqs_q          [NUM_FUNCS];
  logic    [QSIZE_W-1:0] acqs_q          [NUM_FUNCS];
  logic    [ BASE_W-1:0] asq_q           [NUM_FUNCS];
  logic    [ BASE_W-1:0] acq_q           [NUM_FUNCS];

  mbo_cc_t               wr_cc_old_s1;
  logic                  wr_rdy_s1;
  mbo_cc_t               wr_cc_merged_s1;
  mbo_cc_t               wr_cc_new_s1;

  // Look up the function's CC and ready bit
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

  // Select the register value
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
      rd_dword_s1, 2'b00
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

endmodule
