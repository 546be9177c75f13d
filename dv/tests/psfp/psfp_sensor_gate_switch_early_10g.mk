# Stream gates, sensor port at 10G, link partner: the switch sweep of psfp_gate_switch_early_25g
# (ConfigChangeTime 0 to 20 ns after a cycle start and 1 to 20 ns before a cycle end, requests
# aimed at 0 to 12 ns after an entry start) on the sensor's two gates, both with lists of 8
# entries (dv/tests/psfp/vg_psfp_test_gate_switch.svh).
TESTS += psfp_sensor_gate_switch_early_10g
psfp_sensor_gate_switch_early_10g_TOP      = tb_vg_top
psfp_sensor_gate_switch_early_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_gate_switch_early_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_gate_switch_early_10g_PLUSARGS = +TEST=psfp_sensor_gate_switch_early_10g +SPEED_10G
psfp_sensor_gate_switch_early_10g_SEEDS    = 1
psfp_sensor_gate_switch_early_10g_COST     = 40
