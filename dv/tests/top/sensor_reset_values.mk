# Top level, sensor-port wrapper: the reset values of reset_values (vg_test_reset_values.svh).
TESTS += sensor_reset_values
sensor_reset_values_TOP      = tb_vg_top
sensor_reset_values_FILES    = $(VG_TOP_TB_FILES)
sensor_reset_values_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_reset_values_PLUSARGS = +TEST=reset_values
sensor_reset_values_SEEDS    = 1 2 3 4
sensor_reset_values_COST     = 1
