package rpe_mutant_pkg;
  function automatic int unsigned plusarg_row();
    int unsigned value;
    value = 0;
    void'($value$plusargs("rpe_mutant=%d", value));
    return value;
  endfunction

  int unsigned row = plusarg_row();
endpackage
