# Flow meters, sensor port at 10G, link partner: the phases of psfp_meter_25g with rates scaled
# to the line (dv/tests/psfp/vg_psfp_test_meter.svh).
TESTS += psfp_sensor_meter_10g
psfp_sensor_meter_10g_TOP      = tb_vg_top
psfp_sensor_meter_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_meter_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_meter_10g_PLUSARGS = +TEST=psfp_sensor_meter_10g +SPEED_10G
psfp_sensor_meter_10g_SEEDS    = 1
psfp_sensor_meter_10g_COST     = 95
