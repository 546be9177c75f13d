// Test package of the power tests (doc/testplan.rst, "Power"). It carries the package name that
// tb_vg_top imports, so the top-level testbench (dv/tests/top/tb_vg_top.sv) is compiled
// unchanged with this file in place of dv/tests/top/vg_top_tests_pkg.sv (pwr_common.mk);
// make_test() maps the +TEST= name to a test object. The power model and gating monitor are
// in vg_dv_pkg (dv/model/vg_pwr_model.svh, dv/scoreboard/vg_pwr_checker.svh).
// The file name differs from the package name on purpose (see above).
// verilator lint_off DECLFILENAME
package vg_top_tests_pkg;
  timeunit 1ps; timeprecision 1fs;
  import vg_dv_pkg::*;
  `include "vg_test_base.svh"
  `include "vg_pwr_test_base.svh"
  `include "vg_pwr_test_gate.svh"
  `include "vg_pwr_test_quiesce.svh"
  `include "vg_pwr_test_wake_loss.svh"
`ifdef VG_PWR_WAKE_PROBE
  // Wake tests: their probe (vg_pwr_test_wake_if.sv, vg_pwr_test_wake_bind.sv) is compiled only
  // by their fragments, which define VG_PWR_WAKE_PROBE.
  `include "vg_pwr_test_wake_probe.svh"
  `include "vg_pwr_test_wake_mon.svh"
  `include "vg_pwr_test_wake.svh"
  `include "vg_pwr_test_sof_hold.svh"
`endif
`ifdef VG_PWR_MIX
  // Mixed test with preemption and flow control: it runs on the flow-control test base and its
  // link partner files (dv/tests/fc, dv/tests/rxpath), compiled only by its fragments, which
  // define VG_PWR_MIX and add those folders to the include path.
  `include "vg_fc_model.svh"
  `include "vg_pause_checker.svh"
  `include "vg_fc_gen_checker.svh"
  `include "vg_rxp_framer.svh"
  `include "vg_rxp_partner.svh"
  `include "vg_rxp_test_base.svh"
  `include "vg_fc_partner.svh"
  `include "vg_fc_test_base.svh"
  `include "vg_fc_test_loopback.svh"
  `include "vg_pwr_test_mix.svh"
`endif

  function automatic vg_test_base make_test(string name, vg_env env);
    vg_pwr_test_gate    t_g;
    vg_pwr_test_quiesce t_q;
    vg_pwr_test_wake_loss t_l;
`ifdef VG_PWR_WAKE_PROBE
    vg_pwr_test_wake    t_w;
    vg_pwr_test_sof_hold t_sh;
    case (name)
      "pwr_wake_margin_25g": begin
        t_w = new(name, env, 1'b1);
        return t_w;
      end
      "pwr_wake_margin_10g": begin
        t_w = new(name, env, 1'b0);
        return t_w;
      end
      "pwr_sof_hold_25g", "pwr_sof_hold_10g": begin
        t_sh = new(name, env, name == "pwr_sof_hold_25g");
        return t_sh;
      end
      default: ;
    endcase
`endif
`ifdef VG_PWR_MIX
    case (name)
      "pwr_mix_25g": begin
        vg_pwr_test_mix t_m = new(env, name, 1'b1);
        return t_m;
      end
      "pwr_mix_10g": begin
        vg_pwr_test_mix t_m = new(env, name, 1'b0);
        return t_m;
      end
      default: ;
    endcase
`endif
    case (name)
      "pwr_gate_idle_25g": begin
        t_g = new(name, env, 1'b1, vg_pwr_test_gate::IDLE);
        return t_g;
      end
      "pwr_gate_idle_10g": begin
        t_g = new(name, env, 1'b0, vg_pwr_test_gate::IDLE);
        return t_g;
      end
      "pwr_gate_random_25g": begin
        t_g = new(name, env, 1'b1, vg_pwr_test_gate::RANDOM);
        return t_g;
      end
      "pwr_wake_rx_25g": begin
        t_g = new(name, env, 1'b1, vg_pwr_test_gate::WAKE_RX);
        return t_g;
      end
      "pwr_wake_rx_10g": begin
        t_g = new(name, env, 1'b0, vg_pwr_test_gate::WAKE_RX);
        return t_g;
      end
      "pwr_wake_loss_25g": begin
        t_l = new(name, env, 1'b1);
        return t_l;
      end
      "pwr_dft_25g": begin
        t_g = new(name, env, 1'b1, vg_pwr_test_gate::DFT);
        return t_g;
      end
      "pwr_quiesce_25g": begin
        t_q = new(name, env, 1'b1, vg_pwr_test_quiesce::QUIESCE);
        return t_q;
      end
      "pwr_quiesce_10g": begin
        t_q = new(name, env, 1'b0, vg_pwr_test_quiesce::QUIESCE);
        return t_q;
      end
      "pwr_quiesce_deny_25g": begin
        t_q = new(name, env, 1'b1, vg_pwr_test_quiesce::DENY);
        return t_q;
      end
      "pwr_quiesce_race_25g": begin
        t_q = new(name, env, 1'b1, vg_pwr_test_quiesce::RACE);
        return t_q;
      end
      default: return null;
    endcase
  endfunction
endpackage
