// Completion port driver

class mbo_cpl_port;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned gap_pct = 0;

  mbo_cpl_req_t pending[$];
  bit presenting;
  mbo_cpl_req_t current;
  longint unsigned sent;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
  endfunction

  function void send(mbo_cpl_req_t request);
    pending.push_back(request);
  endfunction

  function bit idle();
    return pending.size() == 0 && !presenting;
  endfunction

  // Per-cycle update before the edge
  function void sample();
    if (presenting && vif.cpl_req_ready) begin
      presenting = 0;
      sent++;
      env.be.completion_sent(current);
    end
    if (!presenting && pending.size() != 0 && !mbo_chance(gap_pct)) begin
      current = pending.pop_front();
      presenting = 1;
    end
  endfunction

  // Outputs after the edge
  function void drive();
    vif.cpl_req_valid <= presenting;
    vif.cpl_req <= current;
  endfunction

  function void reset();
    pending.delete();
    presenting = 0;
  endfunction
endclass
