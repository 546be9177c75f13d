// Holder of the quiesce wake-sweep probe's virtual interface (vg_pwr_test_rev_q_if.sv), set by
// the bound holder module (vg_pwr_test_rev_q_bind.sv) at time 0.
class vg_pwr_rev_q_probe;
  static virtual vg_pwr_rev_q_if vif;
endclass
