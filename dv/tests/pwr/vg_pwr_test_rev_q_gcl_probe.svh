// Holder of the list-write probe's virtual interface (vg_pwr_test_rev_q_gcl_if.sv), set by the
// bound holder module (vg_pwr_test_rev_q_gcl_bind.sv) at time 0.
class vg_pwr_rev_gcl_probe;
  static virtual vg_pwr_rev_gcl_if vif;
endclass
