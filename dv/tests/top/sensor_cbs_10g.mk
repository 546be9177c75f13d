# Top level, sensor-port wrapper at 10G: one credit-based shaper charging line bits, size phases 64, 128, 508, 1518 and a mix with higher-priority interference, bursts, gate closing (vg_test_cbs.svh).
TESTS += sensor_cbs_10g
sensor_cbs_10g_TOP      = tb_vg_top
sensor_cbs_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_cbs_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_cbs_10g_PLUSARGS = +TEST=cbs_10g
sensor_cbs_10g_SEEDS    = 1
sensor_cbs_10g_COST     = 76
