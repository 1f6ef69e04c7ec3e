// Testbench environment

class mbo_fn_region;
  longint unsigned lo;
  longint unsigned hi;
  int fn;
endclass

// AxUSER of every host access against the function that owns the address
class mbo_fn_map extends mbo_mem_observer;
  mbo_env env;
  mbo_fn_region regions[$];
  bit strict = 0;
  longint unsigned checked;

  function new(mbo_env env);
    this.env = env;
  endfunction

  function void add(longint unsigned lo, longint unsigned hi, int fn);
    mbo_fn_region region = new;
    region.lo = lo;
    region.hi = hi;
    region.fn = fn;
    regions.push_back(region);
  endfunction

  virtual function void access(mbo_mem_access a);
    longint unsigned addr = a.is_write ? a.addr : a.base;
    foreach (regions[i]) begin
      if (addr >= regions[i].lo && addr < regions[i].hi) begin
        checked++;
        if (int'(a.fn) != regions[i].fn)
          env.fail($sformatf("host %s id %0d at %h carries function %0d, owner is function %0d",
                             a.is_write ? "write" : "read", a.id, addr, a.fn, regions[i].fn));
        return;
      end
    end
    if (strict)
      env.fail($sformatf("host %s id %0d at %h (function %0d) is in no function's region",
                         a.is_write ? "write" : "read", a.id, addr, a.fn));
  endfunction
endclass

class mbo_env;
  virtual mbo_tb_if vif;

  mbo_host_mem mem;
  mbo_bar_driver bar;
  mbo_backend be;
  mbo_firmware fw;
  mbo_msix_rx msix;
  mbo_cpl_port cpl_port;
  mbo_d2h_port d2h_port;
  mbo_fn_map fn_map;

  // PCIe function configuration
  bit [MAX_FUNCS-1:0] bus_master_en = '1;
  bit [MAX_FUNCS-1:0] msix_en = '1;
  bit [MAX_FUNCS-1:0] msix_fn_mask = '0;
  bit [MAX_FUNCS-1:0] flr_req = '0;
  bit [MAX_FUNCS-1:0] flr_done_seen = '0;

  // Cycles whose drive last cleared and last set each function's bus master enable
  bit [MAX_FUNCS-1:0] bus_master_driven = '1;
  bit [63:0] bme_clear_cycle[MAX_FUNCS];
  bit [63:0] bme_set_cycle[MAX_FUNCS];

  int unsigned errors;
  int unsigned max_printed = 50;
  bit [63:0] cycle;

  // A test that needs more cycles than the watchdog's default raises it here
  longint unsigned cycle_limit;

  // Wakes waits that have no event of their own, such as time-outs and host halts
  int unsigned tick_cycles = 16;
  event tick;

  function new(virtual mbo_tb_if vif);
    this.vif = vif;
    mbo_wait::env = this;
    mem = new(this, vif);
    bar = new(this, vif);
    be = new(this, vif);
    fw = new(this, vif);
    cpl_port = new(this, vif);
    d2h_port = new(this, vif);
    msix = new(this);
    mem.add_observer(msix);
    fn_map = new(this);
    mem.add_observer(fn_map);
    void'($value$plusargs("MAX_PRINTED=%d", max_printed));
    if ($test$plusargs("MEM_TRACE")) begin
      mbo_mem_tracer tracer = new;
      mem.add_observer(tracer);
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_printed) $display("ERROR [cycle %0d] %s", cycle, msg);
    if (errors == max_printed) $display("ERROR further errors are counted, not printed");
  endfunction

  function void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  task start();
    fork
      run_cycles();
      fw.run();
    join_none
  endtask

  // Models sample before the edge and drive after it
  task run_cycles();
    drive_idle();
    forever begin
      mbo_wait::cycle();
      cycle++;
      if (cycle % 64'(tick_cycles) == 0) ->tick;
      #(TB_DRIVE_PS);
      mem.drive();
      bar.drive();
      be.drive();
      fw.drive();
      cpl_port.drive();
      d2h_port.drive();
      if (bus_master_driven != bus_master_en) begin
        for (int f = 0; f < MAX_FUNCS; f++) begin
          if (bus_master_driven[f] && !bus_master_en[f]) bme_clear_cycle[f] = cycle;
          if (!bus_master_driven[f] && bus_master_en[f]) bme_set_cycle[f] = cycle;
        end
        bus_master_driven = bus_master_en;
      end
      vif.cfg_bus_master_en <= bus_master_en;
      vif.cfg_msix_en <= msix_en;
      vif.cfg_msix_fn_mask <= msix_fn_mask;
      vif.cfg_flr_req <= flr_req;
      #(TB_SAMPLE_PS - TB_DRIVE_PS);
      if (vif.rst_n === 1'b1) begin
        mem.sample();
        bar.sample();
        be.sample();
        fw.sample();
        cpl_port.sample();
        d2h_port.sample();
        flr_done_seen |= vif.cfg_flr_done;
      end
    end
  endtask

  function void drive_idle();
    vif.m_axi_arready = 0;
    vif.m_axi_awready = 0;
    vif.m_axi_wready = 0;
    vif.m_axi_rvalid = 0;
    vif.m_axi_rid = 0;
    vif.m_axi_rdata = 0;
    vif.m_axi_rresp = 0;
    vif.m_axi_rlast = 0;
    vif.m_axi_bvalid = 0;
    vif.m_axi_bid = 0;
    vif.m_axi_bresp = 0;
    vif.s_axil_awvalid = 0;
    vif.s_axil_awaddr = 0;
    vif.s_axil_awuser = 0;
    vif.s_axil_wvalid = 0;
    vif.s_axil_wdata = 0;
    vif.s_axil_wstrb = 0;
    vif.s_axil_bready = 0;
    vif.s_axil_arvalid = 0;
    vif.s_axil_araddr = 0;
    vif.s_axil_aruser = 0;
    vif.s_axil_rready = 0;
    vif.cmd_ready = 0;
    vif.h2d_tready = 0;
    vif.d2h_tvalid = 0;
    vif.d2h_tdata = 0;
    vif.d2h_tlast = 0;
    vif.d2h_tid = 0;
    vif.mbx_ready = 0;
    vif.cpl_req_valid = 0;
    vif.cpl_req = 0;
    vif.fwc_req_valid = 0;
    vif.fwc_req = 0;
    vif.fwc_rsp_ready = 0;
    vif.err_ready = 0;
    vif.cfg_bus_master_en = 0;
    vif.cfg_msix_en = 0;
    vif.cfg_msix_fn_mask = 0;
    vif.cfg_flr_req = 0;
  endfunction

  task wait_cycles(int unsigned count);
    mbo_wait::cycles(count);
  endtask

  // Wait until every model has finished its work, or fail after the limit
  task wait_idle(int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!(be.idle() && fw.idle() && bar.idle() && cpl_port.idle() && d2h_port.idle()) &&
           waited < limit) begin
      mbo_wait::cycle();
      waited++;
    end
    if (waited >= limit) fail($sformatf("models still busy after %0d cycles", limit));
  endtask

  // Device reset; host memory content survives, traffic in flight is dropped
  task reset(int unsigned cycles = 20);
    mbo_wait::cycle();
    #(TB_DRIVE_PS);
    vif.rst_n = 1'b0;
    mem.reset();
    bar.reset();
    be.reset();
    fw.reset();
    cpl_port.reset();
    d2h_port.reset();
    mbo_wait::cycles(cycles);
    #(TB_DRIVE_PS);
    vif.rst_n = 1'b1;
  endtask
endclass
