// The power tests of the amended rules of the power page (doc/testplan.rst, "Power"): one class per
// included file, and make_pwr_rev_test(), which maps the +TEST= name to a test object (null for a
// name of another group). Included by the one test package of tb_vg_top
// (dv/tests/top/vg_top_tests_pkg.sv) after the groups it builds on; every group shares that bench
// (dv/tests/README.rst, "Top-level benches").
`include "vg_pwr_test_rev_base.svh"
`include "vg_pwr_test_rev_hold.svh"
`include "vg_pwr_test_rev_rx1.svh"
`include "vg_pwr_test_rev_wake_sweep.svh"
`include "vg_pwr_test_rev_fault.svh"
`include "vg_pwr_test_rev_fc.svh"
`include "vg_pwr_test_rev_merge_rx.svh"
`include "vg_pwr_test_rev_mm_rst.svh"
`include "vg_pwr_test_rev_cg_mask.svh"
`include "vg_pwr_test_rev_tvalid_q.svh"
`include "vg_pwr_test_rev_gcl_wr.svh"

function automatic vg_test_base make_pwr_rev_test(string name, vg_env env);
  vg_pwr_test_rev_hold       t_h;
  vg_pwr_test_rev_rx1        t_r;
  vg_pwr_test_rev_wake_sweep t_w;
  vg_pwr_test_rev_fault      t_f;
  vg_pwr_test_rev_fc         t_c;
  vg_pwr_test_rev_merge_rx   t_m;
  vg_pwr_test_rev_mm_rst     t_mr;
  vg_pwr_test_rev_cg_mask    t_k;
  vg_pwr_test_rev_tvalid_q   t_v;
  vg_pwr_test_rev_gcl_wr     t_g;
  case (name)
    "pwr_rev_mm_rst_25g": begin
      t_mr = new(name, env, 1'b1);
      return t_mr;
    end
    "pwr_rev_hold_25g": begin
      t_h = new(name, env, 1'b1);
      return t_h;
    end
    "pwr_rev_rx1_25g": begin
      t_r = new(name, env, 1'b1);
      return t_r;
    end
    "pwr_rev_rx1_10g": begin
      t_r = new(name, env, 1'b0);
      return t_r;
    end
    "pwr_rev_wake_sweep_25g": begin
      t_w = new(name, env, 1'b1);
      return t_w;
    end
    "pwr_rev_fault_25g": begin
      t_f = new(name, env, 1'b1);
      return t_f;
    end
    "pwr_rev_fc_25g": begin
      t_c = new(name, env, 1'b1);
      return t_c;
    end
    "pwr_rev_merge_rx_25g": begin
      t_m = new(name, env, 1'b1);
      return t_m;
    end
    "pwr_rev_cg_mask_25g": begin
      t_k = new(name, env, 1'b1);
      return t_k;
    end
    "pwr_rev_tvalid_q_25g": begin
      t_v = new(name, env, 1'b1);
      return t_v;
    end
    "pwr_rev_gcl_wr_25g": begin
      t_g = new(name, env, 1'b1);
      return t_g;
    end
    default: return null;
  endcase
endfunction
