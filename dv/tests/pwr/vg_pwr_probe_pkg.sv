// Holders of the virtual interfaces of the power tests' probes, in a package of their own so
// that the bound probe modules (vg_pwr_test_wake_bind.sv, vg_pwr_test_rev_q_bind.sv,
// vg_pwr_test_rev_q_gcl_bind.sv), which every build of tb_vg_top compiles, name no test
// package. Each holder is set by its bound module at time 0; the tests read it
// (vg_top_tests_pkg imports this package).
package vg_pwr_probe_pkg;
  timeunit 1ps; timeprecision 1fs;
  `include "vg_pwr_test_wake_probe.svh"
  `include "vg_pwr_test_rev_q_probe.svh"
  `include "vg_pwr_test_rev_q_gcl_probe.svh"
endpackage
