// Model waits

// A wait written inside an object's method is polled at every scheduler step, while one
// inside a static task is checked only when its signal or event changes, so objects wait
// through these tasks.
class mbo_wait;
  // Fired with the wake of any CQ
  static event cq_wake;

  static task cycle();
    @(posedge mbo_clock_vif.clk);
  endtask

  static task cycles(int unsigned count);
    repeat (count) @(posedge mbo_clock_vif.clk);
  endtask

  static task cq();
    @(cq_wake);
  endtask
endclass
