// Holder of the link-failure discard probe's virtual interface (vg_pre_disc_if.sv), set by the
// bound holder module (vg_pre_disc_bind.sv) at time 0.
class vg_pre_disc_probe;
  static virtual vg_pre_disc_if vif;
endclass
