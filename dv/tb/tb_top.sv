// Maribo-NVMe top-level testbench

`timescale 1ps / 1ps

module tb_top;

  import mbo_tb_pkg::*;

  import "DPI-C" function void mbo_tb_set_error_limit(int limit);
  import "DPI-C" function int mbo_tb_error_count();

  logic clk;
  mbo_tb_if bus (.clk(clk));

  string test_name = "smoke";
  int unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  mbo_env env;

`ifndef MBO_TB_NO_DUT
`ifdef MBO_SRIOV
  mbo_nvme_sriov dut (
`else
  mbo_nvme_pf dut (
`endif
    .clk(clk),
    .rst_n(bus.rst_n),
    .m_axi_awvalid(bus.m_axi_awvalid),
    .m_axi_awready(bus.m_axi_awready),
    .m_axi_awid(bus.m_axi_awid),
    .m_axi_awaddr(bus.m_axi_awaddr),
    .m_axi_awlen(bus.m_axi_awlen),
    .m_axi_awsize(bus.m_axi_awsize),
    .m_axi_awburst(bus.m_axi_awburst),
    .m_axi_awuser(bus.m_axi_awuser),
    .m_axi_wvalid(bus.m_axi_wvalid),
    .m_axi_wready(bus.m_axi_wready),
    .m_axi_wdata(bus.m_axi_wdata),
    .m_axi_wstrb(bus.m_axi_wstrb),
    .m_axi_wlast(bus.m_axi_wlast),
    .m_axi_bvalid(bus.m_axi_bvalid),
    .m_axi_bready(bus.m_axi_bready),
    .m_axi_bid(bus.m_axi_bid),
    .m_axi_bresp(bus.m_axi_bresp),
    .m_axi_arvalid(bus.m_axi_arvalid),
    .m_axi_arready(bus.m_axi_arready),
    .m_axi_arid(bus.m_axi_arid),
    .m_axi_araddr(bus.m_axi_araddr),
    .m_axi_arlen(bus.m_axi_arlen),
    .m_axi_arsize(bus.m_axi_arsize),
    .m_axi_arburst(bus.m_axi_arburst),
    .m_axi_aruser(bus.m_axi_aruser),
    .m_axi_rvalid(bus.m_axi_rvalid),
    .m_axi_rready(bus.m_axi_rready),
    .m_axi_rid(bus.m_axi_rid),
    .m_axi_rdata(bus.m_axi_rdata),
    .m_axi_rresp(bus.m_axi_rresp),
    .m_axi_rlast(bus.m_axi_rlast),
    .s_axil_awvalid(bus.s_axil_awvalid),
    .s_axil_awready(bus.s_axil_awready),
    .s_axil_awaddr(bus.s_axil_awaddr),
    .s_axil_awuser(bus.s_axil_awuser),
    .s_axil_wvalid(bus.s_axil_wvalid),
    .s_axil_wready(bus.s_axil_wready),
    .s_axil_wdata(bus.s_axil_wdata),
    .s_axil_wstrb(bus.s_axil_wstrb),
    .s_axil_bvalid(bus.s_axil_bvalid),
    .s_axil_bready(bus.s_axil_bready),
    .s_axil_bresp(bus.s_axil_bresp),
    .s_axil_arvalid(bus.s_axil_arvalid),
    .s_axil_arready(bus.s_axil_arready),
    .s_axil_araddr(bus.s_axil_araddr),
    .s_axil_aruser(bus.s_axil_aruser),
    .s_axil_rvalid(bus.s_axil_rvalid),
    .s_axil_rready(bus.s_axil_rready),
    .s_axil_rdata(bus.s_axil_rdata),
    .s_axil_rresp(bus.s_axil_rresp),
    .cmd_valid(bus.cmd_valid),
    .cmd_ready(bus.cmd_ready),
    .cmd(bus.cmd),
    .h2d_tvalid(bus.h2d_tvalid),
    .h2d_tready(bus.h2d_tready),
    .h2d_tdata(bus.h2d_tdata),
    .h2d_tkeep(bus.h2d_tkeep),
    .h2d_tlast(bus.h2d_tlast),
    .h2d_tid(bus.h2d_tid),
    .h2d_tuser(bus.h2d_tuser),
    .d2h_tvalid(bus.d2h_tvalid),
    .d2h_tready(bus.d2h_tready),
    .d2h_tdata(bus.d2h_tdata),
    .d2h_tlast(bus.d2h_tlast),
    .d2h_tid(bus.d2h_tid),
    .mbx_valid(bus.mbx_valid),
    .mbx_ready(bus.mbx_ready),
    .mbx(bus.mbx),
    .cpl_req_valid(bus.cpl_req_valid),
    .cpl_req_ready(bus.cpl_req_ready),
    .cpl_req(bus.cpl_req),
    .fwc_req_valid(bus.fwc_req_valid),
    .fwc_req_ready(bus.fwc_req_ready),
    .fwc_req(bus.fwc_req),
    .fwc_rsp_valid(bus.fwc_rsp_valid),
    .fwc_rsp_ready(bus.fwc_rsp_ready),
    .fwc_rsp(bus.fwc_rsp),
    .err_valid(bus.err_valid),
    .err_ready(bus.err_ready),
    .err_record(bus.err_record),
    .cfg_bus_master_en(bus.cfg_bus_master_en),
    .cfg_msix_en(bus.cfg_msix_en),
    .cfg_msix_fn_mask(bus.cfg_msix_fn_mask),
    .cfg_flr_req(bus.cfg_flr_req),
    .cfg_flr_done(bus.cfg_flr_done)
  );

  // Probe the entries the parser takes from the fetcher
  // A flattened netlist keeps no unit hierarchy to probe, so its build ties the probe off.
`ifndef MBO_GL_NETLIST
  assign bus.parse_take = dut.u_nvme.fetch_parse_sqe_valid && dut.u_nvme.parse_fetch_sqe_ready;
  assign bus.parse_take_admin = dut.u_nvme.fetch_parse_sqe.qid == '0;

  // Measure the write path while a test holds its window open
`ifdef MBO_PERF_PROBE
  mbo_perf_probe u_perf_probe (
      .clk   (clk),
      .window(bus.probe_window)
  );
`endif
`else
  assign bus.parse_take = 1'b0;
  assign bus.parse_take_admin = 1'b0;
`endif
`else
  assign bus.parse_take = 1'b0;
  assign bus.parse_take_admin = 1'b0;
`endif

  // Clock, 1739 ps
  always begin
    #(TB_PERIOD_PS / 2) clk = 1'b1;
    #(TB_PERIOD_PS - TB_PERIOD_PS / 2) clk = 1'b0;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (env != null && env.cycle + 1 >= max_cycles && env.cycle + 1 >= env.cycle_limit) begin
      $display("FAIL %s (watchdog after %0d cycles)", test_name, env.cycle + 1);
      $fatal(1, "cycle limit reached");
    end
  end

  // Finish the run with its verdict
  task automatic finish_test();
    int unsigned total = env.errors + int'(mbo_tb_error_count());
    $display("%s: %0d errors, %0d cycles, %0d commands and %0d admin commands served",
             test_name, total, env.cycle, env.be.completions, env.fw.admin_done);
    if (total == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s", test_name);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    // Count assertion failures to the end instead of stopping at the first one.
    mbo_tb_set_error_limit(200);
    clk = 1'b0;
    bus.rst_n = 1'b0;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    process::self().srandom(seed);
    $display("tb_top: test %s, seed %0d, cycle limit %0d", test_name, seed, max_cycles);

    env = new(bus);
    env.start();

    // Release reset away from the clock edge
    repeat (20) @(posedge clk);
    #(TB_DRIVE_PS);
    bus.rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "smoke": mbo_smoke::run(env);
      "env_selftest": mbo_env_selftest::run(env);
      default: begin
`ifdef MBO_HAVE_TESTS
        mbo_tests::run(test_name, env);
`else
        env.fail($sformatf("unknown test %s", test_name));
`endif
      end
    endcase
    finish_test();
  end

endmodule
