# Top level, sensor-port wrapper at 10G: loopback with random frames of both classes (vg_test_loopback.svh).
TESTS += sensor_loopback_10g
sensor_loopback_10g_TOP      = tb_vg_top
sensor_loopback_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_loopback_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1 
sensor_loopback_10g_PLUSARGS = +TEST=loopback_10g 
sensor_loopback_10g_SEEDS    = 1 2
sensor_loopback_10g_COST     = 5
