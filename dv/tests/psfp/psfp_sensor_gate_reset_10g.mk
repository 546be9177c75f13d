# Stream filtering, sensor port at 10G, link partner: the soft reset with a running stream gate
# list of psfp_gate_reset_25g (dv/tests/psfp/vg_psfp_test_gate_reset.svh).
TESTS += psfp_sensor_gate_reset_10g
psfp_sensor_gate_reset_10g_TOP      = tb_vg_top
psfp_sensor_gate_reset_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_gate_reset_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_gate_reset_10g_PLUSARGS = +TEST=psfp_sensor_gate_reset_10g +SPEED_10G
psfp_sensor_gate_reset_10g_SEEDS    = 1 2
psfp_sensor_gate_reset_10g_COST     = 9
