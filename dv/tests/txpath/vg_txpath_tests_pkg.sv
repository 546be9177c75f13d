// TX-path tests of vg_tsn_mac, one class per included file, on the top-level test base
// (vg_test_base.svh of the top-level tests), and make_test() that maps the +TEST= name to a test
// object.
package vg_txpath_tests_pkg;
  timeunit 1ps; timeprecision 1fs;
  import vg_dv_pkg::*;
  `include "vg_test_base.svh"
  `include "vg_txp_exp.svh"
  `include "vg_txp_model.svh"
  `include "vg_txp_host_mon.svh"
  `include "vg_txp_sof_probe.svh"
  `include "vg_txp_line_sb.svh"
  `include "vg_txp_base.svh"
  `include "vg_test_tx_linerate.svh"
  `include "vg_test_tx_ct_latency.svh"
  `include "vg_test_tx_ct_latency_cg.svh"
  `include "vg_test_tx_priority.svh"
  `include "vg_test_tx_abort_oversize.svh"
  `include "vg_test_tx_backpressure.svh"
  `include "vg_test_tx_reset_traffic.svh"
  `include "vg_test_tx_reset_async.svh"
  `include "vg_test_tx_sensor.svh"
  `include "vg_test_tx_map_change.svh"
  `include "vg_test_tx_linerate_sched.svh"

  function automatic vg_txp_base make_test(string name, vg_env env, int tx_bytes);
    vg_test_tx_linerate       t_lr;
    vg_test_tx_ct_latency     t_ct;
    vg_test_tx_priority       t_pr;
    vg_test_tx_abort_oversize t_ab;
    vg_test_tx_backpressure   t_bp;
    vg_test_tx_reset_traffic  t_rs;
    vg_test_tx_sensor         t_sn;
    vg_test_tx_map_change     t_mc;
    vg_test_tx_linerate_sched t_ls;
    vg_test_tx_ct_latency_cg  t_cg;
    vg_test_tx_reset_async    t_ra;
    case (name)
      "tx_ct_latency_cg_25g": begin
        t_cg = new(env, tx_bytes);
        return t_cg;
      end
      "tx_reset_async": begin
        t_ra = new(env, tx_bytes);
        return t_ra;
      end
      "tx_linerate_25g": begin
        t_lr = new(env, tx_bytes);
        return t_lr;
      end
      "tx_linerate_sched_25g": begin
        t_ls = new(env, tx_bytes);
        return t_ls;
      end
      "tx_ct_latency": begin
        t_ct = new(env, tx_bytes);
        return t_ct;
      end
      "tx_priority": begin
        t_pr = new(env, tx_bytes);
        return t_pr;
      end
      "tx_abort_oversize": begin
        t_ab = new(env, tx_bytes);
        return t_ab;
      end
      "tx_backpressure": begin
        t_bp = new(env, tx_bytes);
        return t_bp;
      end
      "tx_reset_traffic": begin
        t_rs = new(env, tx_bytes);
        return t_rs;
      end
      "tx_sensor_10g": begin
        t_sn = new(env, tx_bytes);
        return t_sn;
      end
      "tx_map_change": begin
        t_mc = new(env, tx_bytes);
        return t_mc;
      end
      default: return null;
    endcase
  endfunction
endpackage
