// Host memory access record and observer

class mbo_mem_access;
  bit is_write;
  bit [HID_W-1:0] id;
  bit [FN_W-1:0] fn;
  longint unsigned addr;
  longint unsigned base;
  int unsigned len;
  bit [63:0] cycle;
  bit [63:0] issue_cycle;
  bit [63:0] aw_cycle;
  bit [63:0] w_cycle;
  bit [1:0] resp;
  byte unsigned data[];
  bit strb[];
endclass

class mbo_mem_observer;
  virtual function void access(mbo_mem_access a);
  endfunction

  // Called when the first R beat of a read is accepted
  virtual function void read_started(mbo_mem_access a);
  endfunction

  // Called when the last R beat of a read is accepted
  virtual function void read_done(mbo_mem_access a);
  endfunction
endclass

class mbo_mem_tracer extends mbo_mem_observer;
  virtual function void access(mbo_mem_access a);
    $display("[cycle %0d] host %s id %0d fn %0d addr %h len %0d resp %0d", a.cycle,
             a.is_write ? "write" : "read", a.id, a.fn, a.addr, a.len, a.resp);
  endfunction
endclass
