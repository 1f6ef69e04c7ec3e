// Register block checker

module mbo_regs_sva
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS    = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter int B_DEPTH      = 8,
    parameter int R_DEPTH      = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic           [           1:0] s_axil_bresp,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic           [BAR_DATA_W-1:0] s_axil_rdata,
    input logic           [           1:0] s_axil_rresp,
    input logic                            regs_ctrl_cc_evt_valid,
    input logic                            ctrl_regs_cc_evt_ready,
    input mbo_cc_evt_t                     regs_ctrl_cc_evt,
    input logic                            regs_qctx_commit_valid,
    input logic                            qctx_regs_commit_ready,
    input mbo_db_commit_t                  regs_qctx_commit,
    input logic                            regs_intr_bar_valid,
    input logic                            intr_regs_bar_ready,
    input mbo_bar_req_t                    regs_intr_bar,
    input logic                            intr_regs_bar_rsp_valid,
    input logic                            regs_err_valid,
    input logic                            err_regs_ready,
    input mbo_err_rec_t                    regs_err_record,
    input logic           [           1:0] bar_state,
    input logic                            wr_valid_s4,
    input logic                            b_fifo_ready,
    input logic                            rd_leave_s1,
    input logic                            r_fifo_ready,
    input logic           [           3:0] wr_outstanding,
    input logic           [           2:0] rd_outstanding
);

  localparam int NUM_QUEUES = NUM_FUNCS * (IOQ_PER_FUNC + 1);
  localparam logic [1:0] BAR_IDLE = 2'd0;

  // Output handshakes
  mbo_vr_sva #(
      .WIDTH(2)
  ) u_b_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  mbo_vr_sva #(
      .WIDTH(BAR_DATA_W + 2)
  ) u_r_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data ({s_axil_rdata, s_axil_rresp})
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_cc_evt_t))
  ) u_cc_evt_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_ctrl_cc_evt_valid),
      .ready(ctrl_regs_cc_evt_ready),
      .data (regs_ctrl_cc_evt)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_db_commit_t))
  ) u_commit_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_qctx_commit_valid),
      .ready(qctx_regs_commit_ready),
      .data (regs_qctx_commit)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_bar_req_t))
  ) u_bar_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_intr_bar_valid),
      .ready(intr_regs_bar_ready),
      .data (regs_intr_bar)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_err_rec_t))
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_err_valid),
      .ready(err_regs_ready),
      .data (regs_err_record)
  );

  // Response buffers never overflow
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_s4 |-> b_fifo_ready)
  else $error("write response pushed into a full buffer");

  a_r_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_leave_s1 |-> r_fifo_ready)
  else $error("read response pushed into a full buffer");

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= 4'(B_DEPTH))
  else $error("more writes in flight than response slots");

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= 3'(R_DEPTH))
  else $error("more reads in flight than response slots");

  // Interrupt window protocol
  a_bar_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      intr_regs_bar_rsp_valid |-> bar_state != BAR_IDLE)
  else $error("interrupt window response without a request");

  // Commit and record contents
  a_commit_gq :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_qctx_commit_valid |-> {1'b0, regs_qctx_commit.gq} < (GQ_W + 1)'(NUM_QUEUES))
  else $error("commit for queue %0d outside the build", regs_qctx_commit.gq);

  a_err_tagless :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_err_valid |-> !regs_err_record.tag_valid)
  else $error("register block record carries a tag");

  a_cc_evt_fn :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ctrl_cc_evt_valid |-> {1'b0, regs_ctrl_cc_evt.fn} < (FN_W + 1)'(NUM_FUNCS))
  else $error("cc event for function %0d outside the build", regs_ctrl_cc_evt.fn);

endmodule
