# Stream filtering, sensor port at 10G, link partner: identification and filters as in
# psfp_sid_25g with the sensor's table sizes (dv/tests/psfp/vg_psfp_test_sid.svh).
TESTS += psfp_sensor_sid_10g
psfp_sensor_sid_10g_TOP      = tb_vg_top
psfp_sensor_sid_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_sid_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_sid_10g_PLUSARGS = +TEST=psfp_sensor_sid_10g +SPEED_10G
psfp_sensor_sid_10g_SEEDS    = 1 2
psfp_sensor_sid_10g_COST     = 50
