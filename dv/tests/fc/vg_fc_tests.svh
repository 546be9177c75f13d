// The flow-control top-level tests: one class per included file, and make_fc_test(), which maps the
// +TEST= name to a test object (null for a name of another group). Included by the one test package
// of tb_vg_top (dv/tests/top/vg_top_tests_pkg.sv) after the groups it builds on; every group shares
// that bench (dv/tests/README.rst, "Top-level benches").
`include "vg_fc_model.svh"
`include "vg_pause_checker.svh"
`include "vg_fc_gen_checker.svh"
`include "vg_fc_partner.svh"
`include "vg_fc_test_base.svh"
`include "vg_fc_test_rx_pause.svh"
`include "vg_fc_test_malformed.svh"
`include "vg_fc_test_xoff.svh"
`include "vg_fc_test_loopback.svh"
`include "vg_fc_test_reg_request.svh"
`include "vg_fc_test_pmac_ctl.svh"
`include "vg_fc_test_granted.svh"
`include "vg_fc_test_tx_space.svh"
`include "vg_fc_test_stats_rate.svh"
`include "vg_fc_test_grant_ret.svh"

function automatic vg_test_base make_fc_test(string name, vg_env env);
  vg_fc_test_rx_pause    t_rx;
  vg_fc_test_malformed   t_mal;
  vg_fc_test_xoff        t_xoff;
  vg_fc_test_loopback    t_lb;
  vg_fc_test_reg_request t_req;
  vg_fc_test_pmac_ctl    t_pmac;
  vg_fc_test_granted     t_gr;
  vg_fc_test_tx_space    t_sp;
  vg_fc_test_stats_rate  t_sr;
  vg_fc_test_grant_ret   t_gret;
  case (name)
    "stats_pfc_rate_25g": begin
      t_sr = new(env, name);
      return t_sr;
    end
    "fc_grant_ret_25g": begin
      t_gret = new(env, name);
      return t_gret;
    end
    "fc_tx_space_25g": begin
      t_sp = new(env, name);
      return t_sp;
    end
    "fc_rx_pause_25g": begin
      t_rx = new(env, name, 1'b1, 1'b0);
      return t_rx;
    end
    "fc_rx_pfc_25g": begin
      t_rx = new(env, name, 1'b1, 1'b1);
      return t_rx;
    end
    "fc_rx_pause_10g", "fc_sensor_rx_pfc_10g": begin
      t_rx = new(env, name, 1'b0, name == "fc_sensor_rx_pfc_10g");
      return t_rx;
    end
    "fc_rx_malformed_25g": begin
      t_mal = new(env, name);
      return t_mal;
    end
    "fc_tx_xoff_25g", "fc_sensor_tx_xoff_10g": begin
      t_xoff = new(env, name, name == "fc_tx_xoff_25g");
      return t_xoff;
    end
    "fc_loopback_pfc_25g", "fc_sensor_loopback_pfc_10g": begin
      t_lb = new(env, name, name == "fc_loopback_pfc_25g");
      return t_lb;
    end
    "fc_reg_request_25g": begin
      t_req = new(env, name);
      return t_req;
    end
    "fc_rx_pmac_ctl_25g": begin
      t_pmac = new(env, name);
      return t_pmac;
    end
    "fc_granted_25g", "fc_granted_10g", "fc_sensor_granted_10g": begin
      t_gr = new(env, name, name == "fc_granted_25g");
      return t_gr;
    end
    default: return null;
  endcase
endfunction
