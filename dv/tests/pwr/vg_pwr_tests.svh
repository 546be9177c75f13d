// The power tests (doc/testplan.rst, "Power"): one class per included file, and make_pwr_test(),
// which maps the +TEST= name to a test object (null for a name of another group). Included by the
// one test package of tb_vg_top (dv/tests/top/vg_top_tests_pkg.sv) after the groups it builds on;
// every group shares that bench (dv/tests/README.rst, "Top-level benches").
`include "vg_pwr_test_base.svh"
`include "vg_pwr_test_gate.svh"
`include "vg_pwr_test_quiesce.svh"
`include "vg_pwr_test_wake_loss.svh"
// Wake tests: their probe (vg_pwr_test_wake_if.sv, vg_pwr_test_wake_bind.sv) is bound in every
// build of tb_vg_top; it only observes.
`include "vg_pwr_test_wake_mon.svh"
`include "vg_pwr_test_wake.svh"
`include "vg_pwr_test_sof_hold.svh"
// Mixed test with preemption and flow control: it runs on the flow-control test base and its
// link partner (dv/tests/fc, dv/tests/rxpath, included before this group).
`include "vg_pwr_test_mix.svh"
`include "vg_pwr_test_cg_soft_rst.svh"

function automatic vg_test_base make_pwr_test(string name, vg_env env);
  vg_pwr_test_gate    t_g;
  vg_pwr_test_quiesce t_q;
  vg_pwr_test_wake_loss t_l;
  vg_pwr_test_wake    t_w;
  vg_pwr_test_sof_hold t_sh;
  case (name)
    "pwr_cg_soft_rst_25g", "pwr_cg_soft_rst_10g": begin
      vg_pwr_test_cg_soft_rst t_cs = new(name, env, name == "pwr_cg_soft_rst_25g");
      return t_cs;
    end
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
