// Dispatch steps of a queue head

module mbo_cmd_parse_head
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head entry and its epoch check
    // The queue checks the entry's epoch, and the release only carries it.
    input  logic        head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  parse_disp_t head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        head_old,
    output logic        head_pop,

    // Error record
    output logic         err_request,
    input  logic         err_grant,
    output mbo_err_rec_t err_record,

    // Walker registration
    output logic         reg_request,
    output logic         reg_want,
    input  logic         reg_select,
    input  logic         walk_ready,
    input  logic         slot_ready,
    output logic         reg_offered,
    output mbo_prp_reg_t reg_payload,

    // Release
    output logic       rel_request,
    input  logic       rel_grant,
    output parse_rel_t rel,

    // Tag closed before release
    output logic          free_request,
    input  logic          free_grant,
    output mbo_tag_free_t free
);

  logic head_stale;
  logic head_valid_cmd;
  logic need_free;
  logic need_err;
  logic need_reg;
  logic need_rel;
  logic need_hold;
  logic err_done;
  logic reg_done;
  logic rel_done;
  logic err_fire;
  logic reg_fire;
  logic reg_clear;
  logic rel_fire;
  logic free_fire;

  // Steps the head entry needs
  // A tagged head whose function began a disable after its allocation is closed here and never
  // released. A registration already offered to the walker is finished first, because the
  // offer cannot be withdrawn.
  assign head_stale = head_old && !reg_offered;
  assign head_valid_cmd = !head.discard && (head.code == ERR_NONE);
  assign need_free = head_stale;
  assign need_err = !head_old && (head.discard || (!head.admin && (head.code != ERR_NONE)));
  assign need_reg = !head_stale && head_valid_cmd && head.has_data;
  assign need_hold = head_valid_cmd && head.list;
  assign need_rel = !head_old && !head.discard && (head.admin || head_valid_cmd) && !need_hold;

  // Error record
  always_comb begin
    err_record = '0;
    err_record.code = head.discard ? ERR_ENTRY_DISCARDED : head.code;
    err_record.fn = head.fn;
    err_record.qid = head.qid;
    err_record.tag = head.discard ? '0 : head.tag;
    err_record.tag_valid = !head.discard;
    err_record.info = {8'h00, head.sqe[SQE_OPCODE_LSB+:OPCODE_W], head.sqe[SQE_CID_LSB+:SQE_CID_W]};
  end

  assign err_request = head_valid && need_err && !err_done;
  assign err_fire    = err_request && err_grant;

  // Register with the walker
  always_comb begin
    reg_payload        = '0;
    reg_payload.tag    = head.tag;
    reg_payload.fn     = head.fn;
    reg_payload.prp1   = head.sqe[SQE_PRP1_LSB+:HADDR_W];
    reg_payload.prp2   = head.sqe[SQE_PRP2_LSB+:HADDR_W];
    reg_payload.length = head.length;
    reg_payload.mps    = head.mps;
    reg_payload.list   = need_hold;
  end

  assign reg_want    = head_valid && head_valid_cmd && head.has_data && !reg_done
      && (!need_hold || slot_ready);
  assign reg_request = reg_want && !head_stale;
  assign reg_fire    = reg_request && reg_select && walk_ready;
  assign reg_clear   = !need_reg || reg_done || reg_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_offered <= 1'b0;
    end else begin
      reg_offered <= reg_request && reg_select && !walk_ready;
    end
  end

  // Release once registered
  always_comb begin
    rel        = '0;
    rel.sqe    = head.sqe;
    rel.tag    = head.tag;
    rel.fn     = head.fn;
    rel.qid    = head.qid;
    rel.epoch  = head.epoch;
    rel.length = head.length;
    rel.check  = head.code;
    rel.admin  = head.admin;
    rel.h2d    = head_valid_cmd && head.h2d && head.has_data;
  end

  assign rel_request = head_valid && need_rel && !rel_done && reg_clear;
  assign rel_fire = rel_request && rel_grant;

  // Close the tag of a stale head
  assign free_request = head_valid && need_free;
  assign free_fire = free_request && free_grant;
  assign free = '{tag: head.tag, fn: head.fn};

  // Retire the head when every step is done
  // An old head that finishes an offered registration stays for its close, unless it is a list
  // command, which the walker now holds and cancels.
  assign head_pop = head_valid && (need_free ? free_fire
      : ((!need_err || err_done || err_fire) && reg_clear
      && (!need_rel || rel_done || rel_fire) && (!head_old || need_hold)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_done <= 1'b0;
      reg_done <= 1'b0;
      rel_done <= 1'b0;
    end else if (head_pop) begin
      err_done <= 1'b0;
      reg_done <= 1'b0;
      rel_done <= 1'b0;
    end else begin
      if (err_fire) begin
        err_done <= 1'b1;
      end
      if (reg_fire) begin
        reg_done <= 1'b1;
      end
      if (rel_fire) begin
        rel_done <= 1'b1;
      end
    end
  end

endmodule
