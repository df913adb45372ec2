// Checker failure count

package dfc_check_pkg;

  // Every bound checker adds its failures here, so a testbench verdict can
  // count the checkers of instances it cannot name
  int unsigned failures = 0;

  function automatic void count_failure();
    failures++;
  endfunction

endpackage
