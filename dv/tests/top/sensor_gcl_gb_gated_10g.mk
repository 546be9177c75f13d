# Top level, sensor-port wrapper at 10G: guard band of a frame that reaches the gated selector while its clock is stopped, swept in 9 ns steps around the latest start that fits (vg_test_gcl_gb_gated.svh).
TESTS += sensor_gcl_gb_gated_10g
sensor_gcl_gb_gated_10g_TOP      = tb_vg_top
sensor_gcl_gb_gated_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_gb_gated_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_gb_gated_10g_PLUSARGS = +TEST=gcl_gb_gated_10g
sensor_gcl_gb_gated_10g_SEEDS    = 1
sensor_gcl_gb_gated_10g_COST     = 16
