// Register block definitions

package mbo_regs_pkg;
  import mbo_pkg::*;

  localparam int DB_INDEX_W = 9;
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

endpackage
