# Top level, sensor-port wrapper: the PTP clock steps of ptp_step_25g (vg_test_ptp_step.svh).
TESTS += sensor_ptp_step_10g
sensor_ptp_step_10g_TOP      = tb_vg_top
sensor_ptp_step_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_step_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_step_10g_PLUSARGS = +TEST=ptp_step_10g
sensor_ptp_step_10g_SEEDS    = 1
sensor_ptp_step_10g_COST     = 7
