// Submission fetcher

module mbo_sq_fetch
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC
) (
  input  logic         clk,
  input  logic         rst_n,

  // Claims from the queue context store
  input  logic         qctx_fetch_claim_valid,
  input  mbo_claim_t   qctx_fetch_claim,
  output logic         fetch_arb_slot_free,
  output logic         fetch_qctx_retire_valid,
  input  logic         qctx_fetch_retire_ready,
  output mbo_retire_t  fetch_qctx_retire,

  // Host port reads
  output logic         fetch_hport_ar_valid,
  input  logic         hport_fetch_ar_ready,
  output mbo_ax_t      fetch_hport_ar,
  input  logic         hport_fetch_r_valid,
  input  mbo_r_t       hport_fetch_r,

  // Entries to the parser
  output logic         fetch_parse_sqe_valid,
  input  logic         parse_fetch_sqe_ready,
  output mbo_sqe_t     fetch_parse_sqe,

  // Error records
  output logic         fetch_err_valid,
  input  logic         err_fetch_ready,
  output mbo_err_rec_t fetch_err_record
);

endmodule
