// Controller checker

module mbo_ctrl_sva
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fwc_req_ready,
    input logic                          fwc_rsp_valid,
    input logic                          fwc_rsp_ready,
    input mbo_fwc_rsp_t                  fwc_rsp,
    input mbo_csts_t     [MAX_FUNCS-1:0] ctrl_regs_csts,
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic                          ctrl_all_cfg_wr_valid,
    input logic                          ctrl_qctx_op_valid,
    input logic                          qctx_ctrl_op_ready,
    input mbo_qop_t                      ctrl_qctx_op,
    input logic                          qctx_ctrl_op_done_valid,
    input logic                          ctrl_err_valid,
    input logic                          err_ctrl_ready,
    input mbo_err_rec_t                  ctrl_err_record,
    input logic                          op_issue,
    input logic                          op_waiting,
    input logic          [          1:0] port_owner,
    input logic          [MAX_FUNCS-1:0] cfg_flr_done
);

  localparam logic [1:0] PORT_FREE = 2'd0;

  // Output handshakes
  mbo_vr_sva #(
      .WIDTH($bits(mbo_fwc_rsp_t))
  ) u_fwc_rsp_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fwc_rsp_valid),
      .ready(fwc_rsp_ready),
      .data (fwc_rsp)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_qop_t))
  ) u_op_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ctrl_qctx_op_valid),
      .ready(qctx_ctrl_op_ready),
      .data (ctrl_qctx_op)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_err_rec_t))
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ctrl_err_valid),
      .ready(err_ctrl_ready),
      .data (ctrl_err_record)
  );

  // One queue op at a time, issued by the port owner
  a_op_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_issue |-> !ctrl_qctx_op_valid && !op_waiting && (port_owner != PORT_FREE))
  else $error("queue op issued while another is in flight or without the port");

  a_op_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      qctx_ctrl_op_done_valid |-> op_waiting || (ctrl_qctx_op_valid && qctx_ctrl_op_ready))
  else $error("queue op completion without an op in flight");

  // One firmware request at a time
  a_fwc_single :
  assert property (@(posedge clk) disable iff (!rst_n) fwc_rsp_valid |-> !fwc_req_ready)
  else $error("firmware request accepted while a response waits");

  // Configuration writes are single-cycle pulses
  a_cfg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_all_cfg_wr_valid |=> !ctrl_all_cfg_wr_valid)
  else $error("configuration write held for two cycles");

  a_event_tagless :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_err_valid |-> !ctrl_err_record.tag_valid)
  else $error("controller record carries a tag");

  // Function state is consistent with CSTS
  for (genvar f = 0; f < MAX_FUNCS; f++) begin : g_function
    if (f < NUM_FUNCS) begin : g_used
      a_ready_rdy :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctrl_all_fn_state[f].ready |-> ctrl_regs_csts[f].rdy)
      else $error("function %0d ready without CSTS.RDY", f);

      a_ready_not_disabling :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(ctrl_all_fn_state[f].ready && ctrl_all_fn_state[f].disabling))
      else $error("function %0d both ready and disabling", f);

      a_resetting_disabling :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctrl_all_fn_state[f].resetting |-> ctrl_all_fn_state[f].disabling)
      else $error("function %0d resetting without disabling", f);

      a_epoch_step :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          ctrl_all_fn_state[f].disabling
      ) |-> ctrl_all_fn_state[f].epoch == $past(
          ctrl_all_fn_state[f].epoch
      ) + 1'b1)
      else $error("function %0d started a disable without advancing its epoch by one", f);

      a_flr_done_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_flr_done[f] |=> !cfg_flr_done[f])
      else $error("function %0d held cfg_flr_done for two cycles", f);

      a_flr_done_after_reset :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_flr_done[f] |-> $past(
          ctrl_all_fn_state[f].resetting
      ) && !ctrl_all_fn_state[f].resetting && !ctrl_regs_csts[f].rdy)
      else $error("function %0d signalled a reset end without a reset", f);

      a_shst_value :
      assert property (@(posedge clk) disable iff (!rst_n) ctrl_regs_csts[f].shst != 2'd3)
      else $error("function %0d reports a reserved SHST value", f);
    end else begin : g_unused
      a_unused_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ctrl_regs_csts[f] == '0) && (ctrl_all_fn_state[f] == '0) && !cfg_flr_done[f])
      else $error("state of function %0d outside the build is not zero", f);
    end
  end

endmodule
