// MSI-X message receiver

class mbo_msix_msg;
  longint unsigned addr;
  bit [31:0] data;
  bit [FN_W-1:0] fn;
  bit [63:0] cycle;
  bit [63:0] issue_cycle;
  bit [63:0] aw_cycle;
endclass

class mbo_msix_rx extends mbo_mem_observer;
  mbo_env env;
  longint unsigned lo = 64'hFEE0_0000;
  longint unsigned hi = 64'hFEF0_0000;
  mbo_msix_msg msgs[$];

  function new(mbo_env env);
    this.env = env;
  endfunction

  virtual function void access(mbo_mem_access a);
    int first = -1;
    int count = 0;
    mbo_msix_msg msg;
    if (!a.is_write || a.base + 64'(a.len) <= lo || a.base >= hi) return;

    // A message is exactly one aligned dword
    foreach (a.strb[i]) begin
      if (a.strb[i]) begin
        if (first < 0) first = i;
        count++;
      end
    end
    if (count != 4 || first % 4 != 0 || !a.strb[first+3] || a.len != 32) begin
      env.fail($sformatf("MSI-X window write at %h with %0d bytes strobed", a.addr, count));
      return;
    end
    msg = new;
    msg.addr = a.base + 64'(first);
    msg.data = {a.data[first+3], a.data[first+2], a.data[first+1], a.data[first]};
    msg.fn = a.fn;
    msg.cycle = a.cycle;
    msg.issue_cycle = a.issue_cycle;
    msg.aw_cycle = a.aw_cycle;
    msgs.push_back(msg);
  endfunction
endclass
