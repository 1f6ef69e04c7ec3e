// Interrupt block checker

module mbo_intr_sva
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            regs_intr_bar_valid,
    input logic                            intr_regs_bar_ready,
    input logic                            intr_regs_bar_rsp_valid,
    input logic                            intr_hport_aw_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the shape fields of the message channels are checked.
    input mbo_ax_t                         intr_hport_aw,
    input logic                            intr_hport_w_valid,
    input mbo_w_t                          intr_hport_w,
    input logic                            hport_intr_b_valid,
    input mbo_b_t                          hport_intr_b,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [    MSG_IDS-1:0] id_busy,
    input logic          [MSG_COUNT_W-1:0] reserved,
    input logic          [MSG_COUNT_W-1:0] err_count,
    input logic                            send_valid,
    input logic                            aw_ready,
    input logic                            w_ready,
    input logic                            coalesce_valid_s1,
    input logic                            coalesce_valid_s2,
    input logic          [            8:0] coalesce_vector_s1,
    input logic          [            8:0] coalesce_vector_s2,
    input logic                            due_valid,
    input logic                            due_stopped,
    input logic                            message_start,
    input mbo_fn_state_t                   message_fn_state
);

  logic bar_open;

  // Track the open window access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_open <= 1'b0;
    end else if (regs_intr_bar_valid && intr_regs_bar_ready) begin
      bar_open <= 1'b1;
    end else if (intr_regs_bar_rsp_valid) begin
      bar_open <= 1'b0;
    end
  end

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // One response per window access
  a_bar_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) intr_regs_bar_rsp_valid |-> bar_open)
  else $error("window response without an access");

  a_bar_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) bar_open |-> !intr_regs_bar_ready)
  else $error("window accepts a second access before responding");

  // Messages are single dword writes
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      intr_hport_aw_valid |-> (intr_hport_aw.len == '0)
      && (intr_hport_aw.id >= HID_W'(ID_INTR_BASE)))
  else $error("message AW is not one beat in the MSI-X ID range");

  a_w_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      intr_hport_w_valid |-> intr_hport_w.last && ($countones(
      intr_hport_w.strb
  ) == 4) && ((intr_hport_w.strb & (intr_hport_w.strb >> 1) & (intr_hport_w.strb >> 2) &
               (intr_hport_w.strb >> 3)) != '0))
  else $error("message W is not one dword");

  // Responses only for IDs in use
  a_b_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      hport_intr_b_valid |-> (hport_intr_b.id >= HID_W'(ID_INTR_BASE))
      && id_busy[MSG_ID_W'(hport_intr_b.id - HID_W'(ID_INTR_BASE))])
  else $error("B for an MSI-X ID with no message");

  // Reserved messages always find room
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (MSG_COUNT_W + 1)'(reserved) + (MSG_COUNT_W + 1)'(err_count)
      <= (MSG_COUNT_W + 1)'(MSG_IDS))
  else $error("messages reserved past the ID pool");

  a_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> id_busy != '1)
  else $error("message sent with every ID busy");

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> aw_ready && w_ready)
  else $error("message queue overflow");

  // Coalescing read-modify-writes never overlap on one vector
  a_coalesce_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      coalesce_valid_s1 && coalesce_valid_s2 |-> coalesce_vector_s1 != coalesce_vector_s2)
  else $error("two coalescing operations on one vector");

  a_due_running :
  assert property (@(posedge clk) disable iff (!rst_n) due_valid |-> !due_stopped)
  else $error("vector due for a function being disabled");

  // No message starts once the disable of its function has begun
  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n) message_start |->
      !message_fn_state.disabling && !message_fn_state.resetting)
  else $error("MSI-X message started for a function being disabled");

  /* verilator lint_on SYNCASYNCNET */

endmodule
