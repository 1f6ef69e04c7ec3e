// Mover bench helpers

package tb_mbo_mover_pkg;

  function automatic int unsigned pick(input int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(input int percent);
    return int'(pick(100)) < percent;
  endfunction

  // Map a stream byte to its host address through PRP1 and PRP2
  function automatic longint unsigned prp_address(input longint unsigned prp1,
                                                  input longint unsigned prp2,
                                                  input int unsigned mps, input int unsigned s);
    longint unsigned page;
    longint unsigned first_bytes;
    page        = 64'd4096 << mps;
    first_bytes = page - (prp1 % page);
    if (longint'(s) < first_bytes) return prp1 + longint'(s);
    return prp2 + (longint'(s) - first_bytes);
  endfunction

endpackage
