// Error tally shared by the harness and the bound checkers

package tb_pkg;

  int unsigned checker_errors = 0;

  // Set while a host action holds AXI4-Lite requests through a reset, which the interface allows
  bit host_requests_in_reset = 0;

endpackage
