// Model waits

// A wait written inside an object's method is polled at every scheduler step, while one
// inside a static task is checked only when its signal or event changes, so objects wait
// through these tasks. The environment registers itself here when it is built, and a trigger
// on the null handle before that is skipped.
class mbo_wait;
  static mbo_env env;

  // Fired with the wake of any CQ
  static event cq_wake;

  static task cycle();
    @(posedge env.vif.clk);
  endtask

  static task cycles(int unsigned count);
    repeat (count) @(posedge env.vif.clk);
  endtask

  static task cq();
    @(cq_wake);
  endtask
endclass
