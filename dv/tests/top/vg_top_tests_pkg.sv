// The one test package of tb_vg_top: the top-level tests of vg_tsn_mac (one class per included
// file, make_top_test()) and the test groups that run on the same bench, each a list of its
// classes and its own make_<group>_test() in dv/tests/<group>/vg_<group>_tests.svh, included in
// the order in which they build on each other. make_test() maps the +TEST= name to a test object
// through the groups in turn. Every test of every group runs on one build of tb_vg_top per
// configuration (dv/tests/README.rst, "Top-level benches").
package vg_top_tests_pkg;
  timeunit 1ps; timeprecision 1fs;
  import vg_dv_pkg::*;
  import vg_pwr_probe_pkg::*;
  import vg_pre_probe_pkg::*;
  `include "vg_test_base.svh"
  `include "vg_test_apb_regs.svh"
  `include "vg_test_reset_init.svh"
  `include "vg_test_loopback.svh"
  `include "vg_test_frame_sets.svh"
  `include "vg_test_rx_filter.svh"
  `include "vg_test_pcs_rx_errors.svh"
  `include "vg_test_ptp_base.svh"
  `include "vg_test_ptp_ts.svh"
  `include "vg_test_ptp_ts_ret.svh"
  `include "vg_test_ptp_clock.svh"
  `include "vg_test_ptp_onestep.svh"
  `include "vg_test_ptp_cpl.svh"
  `include "vg_test_gcl.svh"
  `include "vg_test_cbs.svh"
  `include "vg_test_cbs_credit.svh"
  `include "vg_test_gcl_preempt.svh"
  `include "vg_test_gcl_gb_gated.svh"
  `include "vg_test_gcl_preempt_gb.svh"
  `include "vg_test_gcl_switch.svh"
  `include "vg_test_gcl_switch_step.svh"
  `include "vg_test_cbs_lo_rewrite.svh"
  `include "vg_test_stats_top.svh"
  `include "vg_test_fec.svh"
  `include "vg_test_stats_reset.svh"
  `include "vg_test_ptp_step.svh"
  `include "vg_test_reset_values.svh"
  `include "vg_test_fec_ngood.svh"
  `include "vg_test_ptp_1s_reset.svh"
  `include "vg_test_ptp_1s_fec.svh"
  `include "vg_test_gcl_bank_rst.svh"

  function automatic vg_test_base make_top_test(string name, vg_env env);
    vg_test_apb_regs   t_apb;
    vg_test_reset_init t_rst;
    vg_test_loopback   t_lb;
    vg_test_frame_sets t_fs;
    vg_test_rx_filter  t_rf;
    vg_test_pcs_rx_errors t_pe;
    vg_test_ptp_ts     t_pts;
    vg_test_ptp_ts_ret t_ptr;
    vg_test_ptp_clock  t_pclk;
    vg_test_ptp_onestep t_p1s;
    vg_test_ptp_cpl    t_pcpl;
    vg_test_gcl        t_gcl;
    vg_test_cbs        t_cbs;
    vg_test_cbs_credit t_cbsc;
    vg_test_gcl_preempt t_gpre;
    vg_test_gcl_gb_gated t_ggb;
    vg_test_gcl_preempt_gb t_gpgb;
    vg_test_gcl_switch t_gsw;
    vg_test_gcl_switch_step t_gss;
    vg_test_cbs_lo_rewrite t_clo;
    vg_test_stats_top  t_stats;
    vg_test_fec        t_fec;
    vg_test_stats_reset t_srst;
    vg_test_ptp_step   t_pstep;
    vg_test_reset_values t_rval;
    vg_test_fec_ngood  t_fng;
    vg_test_ptp_1s_reset t_p1r;
    vg_test_ptp_1s_fec t_p1f;
    vg_test_gcl_bank_rst t_gbr;
    case (name)
      "apb_regs": begin t_apb = new(env); return t_apb; end
      "reset_random_init": begin t_rst = new(env); return t_rst; end
      "loopback_10g": begin t_lb = new(env, 1'b0, 1'b0); return t_lb; end
      "loopback_25g": begin t_lb = new(env, 1'b1, 1'b0); return t_lb; end
      "loopback_linerate": begin t_lb = new(env, 1'b1, 1'b1); return t_lb; end
      "frame_sets_10g": begin t_fs = new(env); return t_fs; end
      "rx_filter_10g": begin t_rf = new(env); return t_rf; end
      "pcs_rx_errors_10g": begin t_pe = new(env); return t_pe; end
      "ptp_ts_25g": begin t_pts = new(name, env, 1'b1); return t_pts; end
      "ptp_ts_10g": begin t_pts = new(name, env, 1'b0); return t_pts; end
      "ptp_ts_ret_25g", "ptp_ts_ret_pma_fast_25g": begin
        t_ptr = new(name, env, 1'b1);
        return t_ptr;
      end
      "ptp_ts_ret_10g", "ptp_ts_ret_pma_fast_10g": begin
        t_ptr = new(name, env, 1'b0);
        return t_ptr;
      end
      "ptp_clock_25g": begin t_pclk = new(name, env, 1'b1); return t_pclk; end
      "ptp_clock_10g": begin t_pclk = new(name, env, 1'b0); return t_pclk; end
      "ptp_onestep_25g": begin t_p1s = new(name, env, 1'b1); return t_p1s; end
      "ptp_onestep_10g": begin t_p1s = new(name, env, 1'b0); return t_p1s; end
      "ptp_cpl_25g": begin t_pcpl = new(name, env, 1'b1); return t_pcpl; end
      "ptp_cpl_10g": begin t_pcpl = new(name, env, 1'b0); return t_pcpl; end
      "gcl_sched_25g": begin t_gcl = new(name, env, 1'b1); return t_gcl; end
      "gcl_sched_10g": begin t_gcl = new(name, env, 1'b0); return t_gcl; end
      "cbs_25g": begin t_cbs = new(name, env, 1'b1); return t_cbs; end
      "cbs_10g": begin t_cbs = new(name, env, 1'b0); return t_cbs; end
      "cbs_credit_25g": begin t_cbsc = new(name, env, 1'b1); return t_cbsc; end
      "gcl_preempt_25g": begin t_gpre = new(name, env, 1'b1); return t_gpre; end
      "gcl_preempt_10g": begin t_gpre = new(name, env, 1'b0); return t_gpre; end
      "gcl_gb_gated_25g": begin t_ggb = new(name, env, 1'b1); return t_ggb; end
      "gcl_gb_gated_10g": begin t_ggb = new(name, env, 1'b0); return t_ggb; end
      "gcl_preempt_gb_25g": begin t_gpgb = new(name, env, 1'b1); return t_gpgb; end
      "gcl_preempt_gb_10g": begin t_gpgb = new(name, env, 1'b0); return t_gpgb; end
      "gcl_switch_early_25g": begin t_gsw = new(name, env, 1'b1); return t_gsw; end
      "gcl_switch_early_10g": begin t_gsw = new(name, env, 1'b0); return t_gsw; end
      "gcl_switch_step_25g": begin t_gss = new(name, env, 1'b1); return t_gss; end
      "gcl_switch_step_10g": begin t_gss = new(name, env, 1'b0); return t_gss; end
      "cbs_lo_rewrite_25g": begin t_clo = new(name, env, 1'b1); return t_clo; end
      "cbs_lo_rewrite_10g": begin t_clo = new(name, env, 1'b0); return t_clo; end
      "stats_top_10g": begin t_stats = new(name, env, 1'b0); return t_stats; end
      "stats_top_25g": begin t_stats = new(name, env, 1'b1); return t_stats; end
      "fec_loopback_25g": begin
        t_fec = new(name, env, 1'b1, vg_test_fec::M_LOOPBACK);
        return t_fec;
      end
      "fec_loopback_10g": begin
        t_fec = new(name, env, 1'b0, vg_test_fec::M_LOOPBACK);
        return t_fec;
      end
      "fec_linerate_25g": begin
        t_fec = new(name, env, 1'b1, vg_test_fec::M_LINERATE);
        return t_fec;
      end
      "fec_uncorr_25g": begin t_fec = new(name, env, 1'b1, vg_test_fec::M_UNCORR); return t_fec; end
      "fec_uncorr_10g": begin t_fec = new(name, env, 1'b0, vg_test_fec::M_UNCORR); return t_fec; end
      "fec_lock_25g": begin t_fec = new(name, env, 1'b1, vg_test_fec::M_LOCK); return t_fec; end
      "fec_lock_10g": begin t_fec = new(name, env, 1'b0, vg_test_fec::M_LOCK); return t_fec; end
      "fec_reset_25g": begin t_fec = new(name, env, 1'b1, vg_test_fec::M_RESET); return t_fec; end
      "fec_reset_10g": begin t_fec = new(name, env, 1'b0, vg_test_fec::M_RESET); return t_fec; end
      "fec_ptp_ts_25g": begin t_pts = new(name, env, 1'b1); t_pts.fec = 1'b1; return t_pts; end
      "fec_ptp_ts_10g": begin t_pts = new(name, env, 1'b0); t_pts.fec = 1'b1; return t_pts; end
      "stats_reset_10g": begin t_srst = new(name, env, 1'b0); return t_srst; end
      "stats_reset_25g": begin t_srst = new(name, env, 1'b1); return t_srst; end
      "ptp_step_25g": begin t_pstep = new(name, env, 1'b1); return t_pstep; end
      "ptp_step_10g": begin t_pstep = new(name, env, 1'b0); return t_pstep; end
      "reset_values": begin t_rval = new(name, env); return t_rval; end
      "fec_lock_ngood1_25g": begin t_fng = new(name, env, 1'b1); return t_fng; end
      "fec_lock_ngood1_10g": begin t_fng = new(name, env, 1'b0); return t_fng; end
      "ptp_onestep_reset_10g": begin t_p1r = new(name, env, 1'b0); return t_p1r; end
      "ptp_onestep_fec_25g": begin t_p1f = new(name, env, 1'b1); return t_p1f; end
      "ptp_onestep_fec_10g": begin t_p1f = new(name, env, 1'b0); return t_p1f; end
      "gcl_bank_soft_rst_25g": begin t_gbr = new(name, env, 1'b1); return t_gbr; end
      "gcl_bank_soft_rst_10g": begin t_gbr = new(name, env, 1'b0); return t_gbr; end
      default: return null;
    endcase
  endfunction

  // The groups that share the bench (their folders are on the include path of VG_TOP_TB_ARGS).
  `include "vg_rxpath_tests.svh"
  `include "vg_fc_tests.svh"
  `include "vg_preempt_tests.svh"
  `include "vg_pwr_tests.svh"
  `include "vg_pwr_rev_tests.svh"

  // The test of a +TEST= name, from the first group that knows it; null for an unknown name.
  function automatic vg_test_base make_test(string name, vg_env env);
    vg_test_base t;
    t = make_top_test(name, env);
    if (t == null) t = make_rxpath_test(name, env);
    if (t == null) t = make_fc_test(name, env);
    if (t == null) t = make_preempt_test(name, env);
    if (t == null) t = make_pwr_test(name, env);
    if (t == null) t = make_pwr_rev_test(name, env);
    return t;
  endfunction
endpackage
