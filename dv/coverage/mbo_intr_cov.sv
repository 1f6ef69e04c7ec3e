// MSI-X masking cover points

module mbo_intr_cov
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS       = PF_FUNCS,
    parameter int QUEUES_PER_FUNC = PF_IOQ_PER_FUNC + 1,
    parameter int LOCAL_MASKED    = 32,
    parameter int NUM_VECTORS     = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    input logic [      NUM_VECTORS-1:0] pending,
    input logic [      NUM_VECTORS-1:0] vector_mask,
    input logic [      NUM_VECTORS-1:0] eligible_next,
    input logic [     LOCAL_MASKED-1:0] local_mask_first,
    input logic [        MAX_FUNCS-1:0] cfg_msix_en,
    input logic [        MAX_FUNCS-1:0] cfg_msix_fn_mask,
    input logic                         scan_send
);

  logic [NUM_VECTORS-1:0] fn_masked;
  logic [NUM_VECTORS-1:0] fn_disabled;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign fn_masked[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC]   = {QUEUES_PER_FUNC{cfg_msix_fn_mask[f]}};
    assign fn_disabled[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC] = {QUEUES_PER_FUNC{!cfg_msix_en[f]}};
  end

  // Pending vectors held by each mask
  c_pending_vector_mask: cover property (@(posedge clk) disable iff (!rst_n)
    (pending & vector_mask) != '0);
  c_pending_function_mask: cover property (@(posedge clk) disable iff (!rst_n)
    (pending & fn_masked & ~vector_mask) != '0);
  c_pending_intms: cover property (@(posedge clk) disable iff (!rst_n)
    (pending[LOCAL_MASKED-1:0] & local_mask_first & ~vector_mask[LOCAL_MASKED-1:0]) != '0);
  c_pending_msix_off: cover property (@(posedge clk) disable iff (!rst_n)
    (pending & fn_disabled) != '0);

  // A held vector sent once its masks clear
  c_unmask_eligible: cover property (@(posedge clk) disable iff (!rst_n)
    (pending & ~eligible_next) != '0 ##1 (pending & eligible_next) != '0);
  c_message_start: cover property (@(posedge clk) disable iff (!rst_n)
    scan_send);

  // Two vectors pending at once
  c_two_pending: cover property (@(posedge clk) disable iff (!rst_n)
    !$onehot0(pending));

endmodule
