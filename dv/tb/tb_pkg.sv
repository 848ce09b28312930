// Error tally shared by the harness and the bound checkers

package tb_pkg;

  int unsigned checker_errors = 0;

endpackage
