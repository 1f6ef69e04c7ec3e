// Gate-level reset check

`timescale 1ps / 1ps

module gl_reset_tb;

  localparam int PERIOD_PS = 1739;
  localparam int RESET_CYCLES = 20;
  localparam int CHECK_CYCLES = 200;
  localparam int FUNCS = 32;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer unknown = 0;
  integer checked = 0;
  reg started_unknown = 1'b0;

  wire [255:0] m_axi_wdata;
  wire [255:0] h2d_tdata;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire cmd_valid;
  wire h2d_tvalid;
  wire d2h_tready;
  wire mbx_valid;
  wire cpl_req_ready;
  wire fwc_req_ready;
  wire fwc_rsp_valid;
  wire err_valid;
  wire [FUNCS-1:0] cfg_flr_done;

  always #(PERIOD_PS / 2) clk = ~clk;

  // Hold every request low and every ready high
  mbo_nvme_pf dut (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(1'b1),
    .m_axi_awid(),
    .m_axi_awaddr(),
    .m_axi_awlen(),
    .m_axi_awsize(),
    .m_axi_awburst(),
    .m_axi_awuser(),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(1'b1),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(),
    .m_axi_wlast(),
    .m_axi_bvalid(1'b0),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid('0),
    .m_axi_bresp('0),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(1'b1),
    .m_axi_arid(),
    .m_axi_araddr(),
    .m_axi_arlen(),
    .m_axi_arsize(),
    .m_axi_arburst(),
    .m_axi_aruser(),
    .m_axi_rvalid(1'b0),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid('0),
    .m_axi_rdata('0),
    .m_axi_rresp('0),
    .m_axi_rlast(1'b0),
    .s_axil_awvalid(1'b0),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr('0),
    .s_axil_awuser('0),
    .s_axil_wvalid(1'b0),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata('0),
    .s_axil_wstrb('0),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(1'b1),
    .s_axil_bresp(),
    .s_axil_arvalid(1'b0),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr('0),
    .s_axil_aruser('0),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(1'b1),
    .s_axil_rdata(),
    .s_axil_rresp(),
    .cmd_valid(cmd_valid),
    .cmd_ready(1'b1),
    .cmd(),
    .h2d_tvalid(h2d_tvalid),
    .h2d_tready(1'b1),
    .h2d_tdata(h2d_tdata),
    .h2d_tkeep(),
    .h2d_tlast(),
    .h2d_tid(),
    .h2d_tuser(),
    .d2h_tvalid(1'b0),
    .d2h_tready(d2h_tready),
    .d2h_tdata('0),
    .d2h_tlast(1'b0),
    .d2h_tid('0),
    .mbx_valid(mbx_valid),
    .mbx_ready(1'b1),
    .mbx(),
    .cpl_req_valid(1'b0),
    .cpl_req_ready(cpl_req_ready),
    .cpl_req('0),
    .fwc_req_valid(1'b0),
    .fwc_req_ready(fwc_req_ready),
    .fwc_req('0),
    .fwc_rsp_valid(fwc_rsp_valid),
    .fwc_rsp_ready(1'b1),
    .fwc_rsp(),
    .err_valid(err_valid),
    .err_ready(1'b1),
    .err_record(),
    .cfg_bus_master_en('0),
    .cfg_msix_en('0),
    .cfg_msix_fn_mask('0),
    .cfg_flr_req('0),
    .cfg_flr_done(cfg_flr_done)
  );

  // Count control outputs that are not 0 or 1
  task automatic check_outputs;
    reg [17:0] single;
    integer bit_index;
    begin
      single = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                cmd_valid, h2d_tvalid, d2h_tready, mbx_valid, cpl_req_ready, fwc_req_ready,
                fwc_rsp_valid, err_valid};
      checked = checked + 1;
      if (^{single, cfg_flr_done} === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 5) begin
          $display("gl_reset: unknown control output at %0t ps: valid and ready %b, FLR done %b",
                   $time, single, cfg_flr_done);
        end
      end
    end
  endtask

  // Reset from unknown flops, then watch the idle outputs
  initial begin
    $display("gl_reset: reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_outputs();

    // Confirm the start from unknown state on the data outputs, which have no reset
    started_unknown = (^{m_axi_wdata, h2d_tdata} === 1'bx);
    $display("gl_reset: data outputs in reset %s", started_unknown ? "unknown" : "known");
    rst_n = 1'b1;
    $display("gl_reset: reset released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs();
    end
    if (!started_unknown) begin
      $display("gl_reset: FAIL, the netlist did not start from unknown state");
    end else if (unknown != 0 || checked != CHECK_CYCLES + 1) begin
      $display("gl_reset: FAIL, %0d of %0d samples with an unknown control output", unknown,
               checked);
    end else begin
      $display("gl_reset: PASS, every control output known in %0d samples", checked);
    end
    $finish;
  end

endmodule
