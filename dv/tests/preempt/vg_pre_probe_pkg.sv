// Holders of the virtual interfaces of the frame preemption tests' probes, in a package of
// their own so that the bound probe module (vg_pre_disc_bind.sv), which every build of
// tb_vg_top compiles, names no test package. The holder is set by its bound module at time 0;
// the tests read it (vg_top_tests_pkg imports this package).
package vg_pre_probe_pkg;
  timeunit 1ps; timeprecision 1fs;
  `include "vg_pre_disc_probe.svh"
endpackage
