# Top level, sensor-port wrapper at 10G: two-step completions at line rate, completion-stream overflow (vg_test_ptp_cpl.svh).
TESTS += sensor_ptp_cpl_10g
sensor_ptp_cpl_10g_TOP      = tb_vg_top
sensor_ptp_cpl_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_cpl_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_cpl_10g_PLUSARGS = +TEST=ptp_cpl_10g
sensor_ptp_cpl_10g_SEEDS    = 1
sensor_ptp_cpl_10g_COST     = 7
