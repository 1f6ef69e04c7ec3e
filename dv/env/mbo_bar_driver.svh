// BAR0 AXI4-Lite driver

class mbo_bar_op;
  bit is_write;
  int fn;
  bit [BAR_ADDR_W-1:0] addr;
  bit [31:0] data;
  bit [3:0] strb;
  bit [1:0] resp;
  bit [63:0] aw_cycle;
  bit [63:0] w_cycle;
  bit aw_done;
  bit w_done;
  bit done;
  bit [63:0] done_cycle;
endclass

class mbo_bar_driver;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned b_bp_pct = 0;
  int unsigned r_bp_pct = 0;
  int unsigned aw_w_skew_max = 0;

  // Channel queues, every operation in issue order
  mbo_bar_op aw_pending[$];
  mbo_bar_op w_pending[$];
  mbo_bar_op b_pending[$];
  mbo_bar_op ar_pending[$];
  mbo_bar_op r_pending[$];

  // Next outputs
  mbo_bar_op aw_current;
  mbo_bar_op w_current;
  mbo_bar_op ar_current;
  bit b_ready;
  bit r_ready;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
  endfunction

  // Queue a write, address and data channels each issue in order
  function mbo_bar_op post_write(int fn, bit [BAR_ADDR_W-1:0] addr, bit [31:0] data,
                                 bit [3:0] strb = 4'hF);
    mbo_bar_op op = new;
    int skew = aw_w_skew_max == 0 ? 0 :
        int'($urandom_range(0, 2 * aw_w_skew_max)) - int'(aw_w_skew_max);
    op.is_write = 1;
    op.fn = fn;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.aw_cycle = env.cycle + 64'(skew < 0 ? -longint'(skew) : 0);
    op.w_cycle = env.cycle + 64'(skew > 0 ? longint'(skew) : 0);
    aw_pending.push_back(op);
    w_pending.push_back(op);
    b_pending.push_back(op);
    return op;
  endfunction

  function void post_write32(int fn, bit [BAR_ADDR_W-1:0] addr, bit [31:0] data);
    void'(post_write(fn, addr, data));
  endfunction

  function mbo_bar_op post_read(int fn, bit [BAR_ADDR_W-1:0] addr);
    mbo_bar_op op = new;
    op.fn = fn;
    op.addr = addr;
    ar_pending.push_back(op);
    r_pending.push_back(op);
    return op;
  endfunction

  task wait_op(mbo_bar_op op);
    while (!op.done) mbo_wait::cycle();
  endtask

  task write(int fn, bit [BAR_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb,
             output bit [1:0] resp);
    mbo_bar_op op = post_write(fn, addr, data, strb);
    wait_op(op);
    resp = op.resp;
  endtask

  task write32(int fn, bit [BAR_ADDR_W-1:0] addr, bit [31:0] data, output bit [1:0] resp);
    write(fn, addr, data, 4'hF, resp);
  endtask

  task read32(int fn, bit [BAR_ADDR_W-1:0] addr, output bit [31:0] data, output bit [1:0] resp);
    mbo_bar_op op = post_read(fn, addr);
    wait_op(op);
    data = op.data;
    resp = op.resp;
  endtask

  task wait_posted();
    while (b_pending.size() != 0) mbo_wait::cycle();
  endtask

  function bit idle();
    return b_pending.size() == 0 && r_pending.size() == 0;
  endfunction

  // Per-cycle update before the edge
  function void sample();
    if (aw_current != null && vif.s_axil_awready) begin
      aw_current.aw_done = 1;
      void'(aw_pending.pop_front());
    end
    if (w_current != null && vif.s_axil_wready) begin
      w_current.w_done = 1;
      void'(w_pending.pop_front());
    end
    if (ar_current != null && vif.s_axil_arready) void'(ar_pending.pop_front());

    if (vif.s_axil_bvalid && b_ready) begin
      if (b_pending.size() == 0 || !b_pending[0].aw_done || !b_pending[0].w_done) begin
        env.fail("BAR write response without an outstanding write");
      end else begin
        mbo_bar_op op = b_pending.pop_front();
        op.resp = vif.s_axil_bresp;
        op.done = 1;
        op.done_cycle = env.cycle;
      end
    end
    if (vif.s_axil_rvalid && r_ready) begin
      if (r_pending.size() == 0 || r_pending[0] == ar_current ||
          (ar_pending.size() != 0 && r_pending[0] == ar_pending[0])) begin
        env.fail("BAR read response without an outstanding read");
      end else begin
        mbo_bar_op op = r_pending.pop_front();
        op.data = vif.s_axil_rdata;
        op.resp = vif.s_axil_rresp;
        op.done = 1;
        op.done_cycle = env.cycle;
      end
    end

    aw_current = aw_pending.size() != 0 && aw_pending[0].aw_cycle <= env.cycle ? aw_pending[0] : null;
    w_current = w_pending.size() != 0 && w_pending[0].w_cycle <= env.cycle ? w_pending[0] : null;
    ar_current = ar_pending.size() != 0 ? ar_pending[0] : null;
    b_ready = !mbo_chance(b_bp_pct);
    r_ready = !mbo_chance(r_bp_pct);
  endfunction

  // Outputs after the edge
  function void drive();
    vif.s_axil_awvalid <= aw_current != null;
    if (aw_current != null) begin
      vif.s_axil_awaddr <= aw_current.addr;
      vif.s_axil_awuser <= FN_W'(aw_current.fn);
    end
    vif.s_axil_wvalid <= w_current != null;
    if (w_current != null) begin
      vif.s_axil_wdata <= w_current.data;
      vif.s_axil_wstrb <= w_current.strb;
    end
    vif.s_axil_arvalid <= ar_current != null;
    if (ar_current != null) begin
      vif.s_axil_araddr <= ar_current.addr;
      vif.s_axil_aruser <= FN_W'(ar_current.fn);
    end
    vif.s_axil_bready <= b_ready;
    vif.s_axil_rready <= r_ready;
  endfunction

  function void reset();
    aw_pending.delete();
    w_pending.delete();
    b_pending.delete();
    ar_pending.delete();
    r_pending.delete();
    aw_current = null;
    w_current = null;
    ar_current = null;
  endfunction
endclass
