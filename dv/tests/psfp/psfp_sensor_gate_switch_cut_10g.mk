# Stream gates, sensor port at 10G, link partner: the cut-entry switch sweep of
# psfp_gate_switch_cut_25g on the sensor's two gates (last entry cut to 1 to 60 ns, the page's
# prefetch time 47 ns; ConfigChangeTime 1 to 45 ns after that cycle start), both gates at once
# and gate 1 alone (dv/tests/psfp/vg_psfp_test_gate_switch_cut.svh).
TESTS += psfp_sensor_gate_switch_cut_10g
psfp_sensor_gate_switch_cut_10g_TOP      = tb_vg_top
psfp_sensor_gate_switch_cut_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_gate_switch_cut_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_gate_switch_cut_10g_PLUSARGS = +TEST=psfp_sensor_gate_switch_cut_10g +SPEED_10G
psfp_sensor_gate_switch_cut_10g_SEEDS    = 1
psfp_sensor_gate_switch_cut_10g_COST     = 22
