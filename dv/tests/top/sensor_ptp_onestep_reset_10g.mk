# Top level, sensor-port wrapper at 10G: the one-step timestamps after resets of
# ptp_onestep_reset_10g (vg_test_ptp_1s_reset.svh).
TESTS += sensor_ptp_onestep_reset_10g
sensor_ptp_onestep_reset_10g_TOP      = tb_vg_top
sensor_ptp_onestep_reset_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_onestep_reset_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_onestep_reset_10g_PLUSARGS = +TEST=ptp_onestep_reset_10g
sensor_ptp_onestep_reset_10g_SEEDS    = 1 2
sensor_ptp_onestep_reset_10g_COST     = 12
