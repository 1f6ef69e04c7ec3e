// Bench delay line

package tb_mbo_delay_pkg;

  // Hold items in order until the cycle each one is due
  class delay_line #(
      type T = int
  );
    local int due  [$];
    local T   items[$];

    function void push(input int at, input T item);
      due.push_back(at);
      items.push_back(item);
    endfunction

    function bit ready(input int now);
      return due.size() != 0 && due[0] <= now;
    endfunction

    function T front();
      return items[0];
    endfunction

    // Take the oldest item if it is due
    function bit pop(input int now, output T item);
      if (!ready(now)) return 1'b0;
      void'(due.pop_front());
      item = items.pop_front();
      return 1'b1;
    endfunction
  endclass

endpackage
