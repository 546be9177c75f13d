// Holder of the wake probe's virtual interface (vg_pwr_test_wake_if.sv), set by the bound
// holder module (vg_pwr_test_wake_bind.sv) at time 0.
class vg_pwr_wake_probe;
  static virtual vg_pwr_wake_if vif;
endclass
