# Top level, sensor-port wrapper at 10G: every STATS counter after random TX and RX traffic with errors (vg_test_stats_top.svh).
TESTS += sensor_stats_top_10g
sensor_stats_top_10g_TOP      = tb_vg_top
sensor_stats_top_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_stats_top_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_stats_top_10g_PLUSARGS = +TEST=stats_top_10g
sensor_stats_top_10g_SEEDS    = 1
sensor_stats_top_10g_COST     = 6
