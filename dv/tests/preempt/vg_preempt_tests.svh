// The frame preemption tests (IEEE 802.3 Clause 99) at the top level: one class per included file,
// and make_preempt_test(), which maps the +TEST= name to a test object (null for a name of another
// group). Included by the one test package of tb_vg_top (dv/tests/top/vg_top_tests_pkg.sv) after
// the groups it builds on; every group shares that bench (dv/tests/README.rst, "Top-level
// benches").
`include "vg_pre_sof_probe.svh"
`include "vg_pre_test_base.svh"
`include "vg_pre_test_latency.svh"
`include "vg_pre_test_mix.svh"
`include "vg_pre_test_verify.svh"
`include "vg_pre_test_rx.svh"
`include "vg_pre_test_rx_link.svh"
`include "vg_pre_test_rx_cmd.svh"
`include "vg_pre_test_latency_mode.svh"
`include "vg_pre_test_vr_wait.svh"
`include "vg_pre_link_sb.svh"
`include "vg_pre_test_link.svh"
`include "vg_pre_test_link_rand.svh"
`include "vg_pre_test_link_disc.svh"
`include "vg_pre_test_linerate.svh"
`include "vg_pre_test_sw_hold.svh"
`include "vg_pre_test_verify_ret.svh"

function automatic vg_test_base make_preempt_test(string name, vg_env env);
  vg_pre_test_latency t_lat;
  vg_pre_test_mix     t_mix;
  vg_pre_test_verify  t_ver;
  vg_pre_test_rx      t_rx;
  vg_pre_test_rx_link t_rxl;
  vg_pre_test_rx_cmd  t_rxc;
  vg_pre_test_latency_mode t_lm;
  vg_pre_test_vr_wait t_vr;
  vg_pre_test_link    t_lk;
  vg_pre_test_link_rand t_lkr;
  vg_pre_test_link_disc t_lkd;
  vg_pre_test_linerate t_lr;
  vg_pre_test_sw_hold t_hold;
  vg_pre_test_verify_ret t_vret;
  case (name)
    "preempt_latency_25g": begin
      t_lat = new(env);
      return t_lat;
    end
    "preempt_mix_25g": begin
      t_mix = new(env, 1'b1, 1'b0);
      return t_mix;
    end
    "preempt_mix_10g": begin
      t_mix = new(env, 1'b0, 1'b0);
      return t_mix;
    end
    "sensor_preempt_10g": begin
      t_mix = new(env, 1'b0, 1'b1);
      return t_mix;
    end
    "preempt_verify_10g": begin
      t_ver = new(env);
      return t_ver;
    end
    "preempt_rx_errors_25g": begin
      t_rx = new(env);
      return t_rx;
    end
    "preempt_rx_hiber_frag_25g": begin
      t_rx = new(env, name);
      return t_rx;
    end
    "preempt_rx_link_25g", "sensor_preempt_rx_link_10g": begin
      t_rxl = new(env, name, name == "preempt_rx_link_25g");
      return t_rxl;
    end
    "preempt_rx_cmd_25g", "sensor_preempt_rx_cmd_10g": begin
      t_rxc = new(env, name, name == "preempt_rx_cmd_25g");
      return t_rxc;
    end
    "sensor_preempt_rx_errors_10g": begin
      t_rx = new(env, name, 1'b0);
      return t_rx;
    end
    "preempt_latency_ct_25g": begin
      t_lm = new(env, name, 1'b1, 0);
      return t_lm;
    end
    "preempt_latency_afs1_25g", "preempt_latency_afs2_25g", "preempt_latency_afs3_25g": begin
      t_lm = new(env, name, 1'b0, name.substr(19, 19).atoi());
      return t_lm;
    end
    "preempt_vr_wait_25g": begin
      t_vr = new(env);
      return t_vr;
    end
    "preempt_link_25g", "preempt_link_10g": begin
      t_lk = new(env, name, name == "preempt_link_25g");
      return t_lk;
    end
    "preempt_link_rand_25g", "sensor_preempt_link_rand_10g": begin
      t_lkr = new(env, name, name == "preempt_link_rand_25g");
      return t_lkr;
    end
    "sensor_preempt_link_disc_10g", "preempt_link_disc_10g", "preempt_link_disc_25g": begin
      t_lkd = new(env, name, name == "preempt_link_disc_25g",
                  name == "sensor_preempt_link_disc_10g");
      return t_lkd;
    end
    "preempt_linerate_25g": begin
      t_lr = new(env);
      return t_lr;
    end
    "preempt_sw_hold_25g": begin
      t_hold = new(env, 1'b1, 1'b0);
      return t_hold;
    end
    "sensor_preempt_sw_hold_10g": begin
      t_hold = new(env, 1'b0, 1'b1);
      return t_hold;
    end
    "preempt_verify_ret_10g": begin
      t_vret = new(name, env);
      return t_vret;
    end
    default: return null;
  endcase
endfunction
