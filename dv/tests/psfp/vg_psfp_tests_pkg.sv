// Test package of the stream filtering and policing top-level tests. It carries the package
// name that tb_vg_top imports, so the top-level testbench (dv/tests/top/tb_vg_top.sv) is
// compiled unchanged with this file in place of dv/tests/top/vg_top_tests_pkg.sv (see
// dv/tests/psfp/common.mk); make_test() maps the +TEST= name to a test object. The RX-path
// test base (link partner) is the base of these tests. One class per included file.
// The file name differs from the package name on purpose (see above).
// verilator lint_off DECLFILENAME
package vg_top_tests_pkg;
  timeunit 1ps; timeprecision 1fs;
  import vg_dv_pkg::*;
  `include "vg_cfg_gateway.vh"
  `include "vg_cfg_sensor.vh"
  `include "vg_test_base.svh"
  `include "vg_rxp_framer.svh"
  `include "vg_rxp_partner.svh"
  `include "vg_rxp_test_base.svh"
  `include "vg_psfp_rxm_monitor.svh"
  typedef class vg_psfp_regs;
  `include "vg_psfp_test_base.svh"
  `include "vg_psfp_regs.svh"
  `include "vg_psfp_test_sid.svh"
  `include "vg_psfp_test_gate.svh"
  `include "vg_psfp_test_ipv.svh"
  `include "vg_psfp_test_sdu.svh"
  `include "vg_psfp_test_meter.svh"
  `include "vg_psfp_test_meter_rate.svh"
  `include "vg_psfp_test_linerate.svh"
  `include "vg_psfp_test_rewrite.svh"
  `include "vg_psfp_test_reset.svh"
  `include "vg_psfp_test_gate_reset.svh"
  `include "vg_psfp_test_gate_switch.svh"
  `include "vg_psfp_test_gate_switch_cut.svh"

  function automatic vg_test_base make_test(string name, vg_env env);
    vg_psfp_test_sid         t_sid;
    vg_psfp_test_gate        t_gate;
    vg_psfp_test_ipv         t_ipv;
    vg_psfp_test_sdu         t_sdu;
    vg_psfp_test_meter       t_meter;
    vg_psfp_test_meter_rate  t_rate;
    vg_psfp_test_linerate    t_line;
    vg_psfp_test_rewrite     t_rw;
    vg_psfp_test_reset       t_rst;
    vg_psfp_test_gate_reset  t_grst;
    vg_psfp_test_gate_switch t_gsw;
    vg_psfp_test_gate_switch_cut t_gsc;
    if (name inside {"psfp_sid_25g", "psfp_sensor_sid_10g"}) begin
      t_sid = new(name, env);
      return t_sid;
    end
    if (name inside {"psfp_gate_25g", "psfp_sensor_gate_10g"}) begin
      t_gate = new(name, env);
      return t_gate;
    end
    if (name == "psfp_ipv_25g") begin
      t_ipv = new(name, env);
      return t_ipv;
    end
    if (name inside {"psfp_sdu_25g", "psfp_sensor_sdu_10g"}) begin
      t_sdu = new(name, env);
      return t_sdu;
    end
    if (name inside {"psfp_meter_25g", "psfp_sensor_meter_10g"}) begin
      t_meter = new(name, env);
      return t_meter;
    end
    if (name == "psfp_meter_rate_25g") begin
      t_rate = new(name, env);
      return t_rate;
    end
    if (name == "psfp_linerate_25g") begin
      t_line = new(name, env);
      return t_line;
    end
    if (name == "psfp_rewrite_25g") begin
      t_rw = new(name, env);
      return t_rw;
    end
    if (name inside {"psfp_reset_25g", "psfp_sensor_reset_10g"}) begin
      t_rst = new(name, env);
      return t_rst;
    end
    if (name inside {"psfp_gate_reset_25g", "psfp_sensor_gate_reset_10g"}) begin
      t_grst = new(name, env);
      return t_grst;
    end
    if (name inside {"psfp_gate_switch_early_25g", "psfp_sensor_gate_switch_early_10g"}) begin
      t_gsw = new(name, env);
      return t_gsw;
    end
    if (name inside {"psfp_gate_switch_cut_25g", "psfp_sensor_gate_switch_cut_10g"}) begin
      t_gsc = new(name, env);
      return t_gsc;
    end
    return null;
  endfunction
endpackage
