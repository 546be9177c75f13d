# Top level, sensor-port wrapper at 10G: 8-entry gate control list, switches and guard band (vg_test_gcl.svh).
TESTS += sensor_gcl_sched_10g
sensor_gcl_sched_10g_TOP      = tb_vg_top
sensor_gcl_sched_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_sched_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_sched_10g_PLUSARGS = +TEST=gcl_sched_10g
sensor_gcl_sched_10g_SEEDS    = 1 2
sensor_gcl_sched_10g_COST     = 16
