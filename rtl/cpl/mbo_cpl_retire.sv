// Completion engine retire

module mbo_cpl_retire
  import mbo_pkg::*;
  import mbo_cpl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Function state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,

    // Finished CQE writes and dropped list entries
    input  logic                      cq_retire_valid,
    output logic                      retire_cq_ready,
    input  logic                      cq_retire_error,
    input  logic                      cq_retire_absent,
    input  logic                      cq_retire_stale,
    input  logic          [TAG_W-1:0] cq_retire_tag,
    input  logic          [QID_W-1:0] cq_retire_qid,
    input  mbo_cqe_done_t             cq_retire_cqe,

    // Completions without a CQ or with a stale epoch
    input  logic            head_retire_absent_valid,
    output logic            retire_head_absent_ready,
    input  mbo_cpl_retire_t head_retire_absent,
    input  logic            head_retire_stale_valid,
    output logic            retire_head_stale_ready,
    input  mbo_cpl_retire_t head_retire_stale,

    // Completions of tags that were not owned
    input  logic            claim_retire_early_valid,
    output logic            retire_claim_early_ready,
    input  mbo_cpl_retire_t claim_retire_early,

    // Tag free
    output logic                      cpl_parse_free_valid,
    input  logic                      parse_cpl_free_ready,
    output logic          [TAG_W-1:0] cpl_parse_free_tag,
    output logic                      cpl_arb_tag_free_valid,
    output mbo_tag_free_t             cpl_arb_tag_free,

    // Interrupt block
    output logic          cpl_intr_cqe_valid,
    input  logic          intr_cpl_cqe_ready,
    output mbo_cqe_done_t cpl_intr_cqe,

    // Error records
    output logic         cpl_err_valid,
    input  logic         err_cpl_ready,
    output mbo_err_rec_t cpl_err_record
);

  mbo_cpl_retire_t retire_q;
  logic            retire_valid_q;
  logic            free_todo;
  logic            intr_todo;
  logic            err_todo;
  logic            free_fire;
  logic            intr_fire;
  logic            intr_skip;
  logic            err_fire;
  logic            retire_load;
  mbo_cpl_retire_t retire_next;
  logic            retire_next_valid;

  assign free_fire = cpl_parse_free_valid && parse_cpl_free_ready;
  assign intr_fire = cpl_intr_cqe_valid && intr_cpl_cqe_ready;
  assign err_fire = cpl_err_valid && err_cpl_ready;

  // Hand no CQE to the interrupt block while its function is disabling
  assign intr_skip = ctrl_all_fn_state[retire_q.cqe.fn].disabling;

  assign retire_load = !retire_valid_q || ((!free_todo || free_fire) &&
      (!intr_todo || intr_fire || intr_skip) && (!err_todo || err_fire));

  // Take CQE retires first, they hold host write IDs
  always_comb begin
    retire_next_valid        = 1'b1;
    retire_cq_ready          = 1'b0;
    retire_head_absent_ready = 1'b0;
    retire_head_stale_ready  = 1'b0;
    retire_claim_early_ready = 1'b0;
    retire_next              = claim_retire_early;
    if (cq_retire_valid) begin
      retire_cq_ready = retire_load;
      retire_next = '{
          kind:
          cq_retire_stale
          ?
          RETIRE_STALE
          : (
          cq_retire_absent ? RETIRE_ABSENT : (cq_retire_error ? RETIRE_CQE_ERR : RETIRE_CQE)
          ),
          tag: cq_retire_tag,
          qid: cq_retire_qid,
          cqe: cq_retire_cqe
      };
    end else if (head_retire_absent_valid) begin
      retire_head_absent_ready = retire_load;
      retire_next              = head_retire_absent;
    end else if (head_retire_stale_valid) begin
      retire_head_stale_ready = retire_load;
      retire_next             = head_retire_stale;
    end else if (claim_retire_early_valid) begin
      retire_claim_early_ready = retire_load;
    end else begin
      retire_next_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_q       <= '0;
      free_todo      <= 1'b0;
      intr_todo      <= 1'b0;
      err_todo       <= 1'b0;
    end else if (retire_load) begin
      retire_valid_q <= retire_next_valid;
      retire_q <= retire_next;
      free_todo <= retire_next_valid && retire_next.kind != RETIRE_TAG;
      intr_todo      <= retire_next_valid &&
          (retire_next.kind == RETIRE_CQE || retire_next.kind == RETIRE_CQE_ERR);
      err_todo <= retire_next_valid && retire_next.kind != RETIRE_CQE;
    end else begin
      if (free_fire) begin
        free_todo <= 1'b0;
      end
      if (intr_fire) begin
        intr_todo <= 1'b0;
      end
      if (err_fire) begin
        err_todo <= 1'b0;
      end
    end
  end

  assign cpl_parse_free_valid   = retire_valid_q && free_todo;
  assign cpl_parse_free_tag     = retire_q.tag;
  assign cpl_arb_tag_free_valid = free_fire;
  assign cpl_arb_tag_free       = '{tag: retire_q.tag, fn: retire_q.cqe.fn};

  assign cpl_intr_cqe_valid     = retire_valid_q && intr_todo && !intr_skip;
  assign cpl_intr_cqe           = retire_q.cqe;

  // Build the error record of the retire
  always_comb begin
    cpl_err_valid = retire_valid_q && err_todo;
    cpl_err_record = '0;
    cpl_err_record.fn = retire_q.cqe.fn;
    cpl_err_record.qid = retire_q.qid;
    cpl_err_record.info = 32'(retire_q.tag);
    case (retire_q.kind)
      RETIRE_TAG: begin
        cpl_err_record.code = ERR_CPL_TAG;
        cpl_err_record.fn   = '0;
        cpl_err_record.qid  = '0;
      end
      RETIRE_STALE: begin
        cpl_err_record.code = ERR_CPL_STALE;
        cpl_err_record.tag  = retire_q.tag;
      end
      RETIRE_ABSENT: begin
        cpl_err_record.code = ERR_CPL_CQ_ABSENT;
        cpl_err_record.tag  = retire_q.tag;
      end
      default: begin
        cpl_err_record.code      = ERR_CQE_WRITE;
        cpl_err_record.tag       = retire_q.tag;
        cpl_err_record.tag_valid = 1'b1;
      end
    endcase
  end

endmodule
