// The RX-path top-level tests: one class per included file, and make_rxpath_test(), which maps the
// +TEST= name to a test object (null for a name of another group). Included by the one test package
// of tb_vg_top (dv/tests/top/vg_top_tests_pkg.sv) after the groups it builds on; every group shares
// that bench (dv/tests/README.rst, "Top-level benches").
`include "vg_rxp_framer.svh"
`include "vg_rxp_partner.svh"
`include "vg_rxp_test_base.svh"
`include "vg_rxp_test_filter.svh"
`include "vg_rxp_test_linerate.svh"
`include "vg_rxp_test_ppm.svh"
`include "vg_rxp_test_backpressure.svh"
`include "vg_rxp_test_errors.svh"
`include "vg_rxp_test_sensor.svh"
`include "vg_rxp_test_soft_reset_host.svh"

function automatic vg_test_base make_rxpath_test(string name, vg_env env);
  vg_rxp_test_filter          t_filter;
  vg_rxp_test_linerate        t_linerate;
  vg_rxp_test_ppm             t_ppm;
  vg_rxp_test_backpressure    t_bp;
  vg_rxp_test_errors          t_err;
  vg_rxp_test_sensor          t_sensor;
  vg_rxp_test_soft_reset_host t_srh;
  case (name)
    "rx_filter": begin
      t_filter = new(env);
      return t_filter;
    end
    "rx_linerate_25g": begin
      t_linerate = new(env);
      return t_linerate;
    end
    "rx_ppm": begin
      t_ppm = new(env);
      return t_ppm;
    end
    "rx_backpressure": begin
      t_bp = new(env);
      return t_bp;
    end
    "rx_errors": begin
      t_err = new(env);
      return t_err;
    end
    "rx_sensor_10g": begin
      t_sensor = new(env);
      return t_sensor;
    end
    "rx_soft_reset_host": begin
      t_srh = new(env);
      return t_srh;
    end
    default: return null;
  endcase
endfunction
