// Beat offer tracker

class mbo_offer_tracker;
  bit waiting;
  bit [63:0] offer_cycle;

  // Hold the cycle a beat was first offered until it is taken or withdrawn
  function void update(bit valid, bit taken, bit [63:0] cycle);
    if (valid && !waiting) offer_cycle = cycle;
    waiting = valid && !taken;
  endfunction

  function void reset();
    waiting = 0;
  endfunction
endclass
