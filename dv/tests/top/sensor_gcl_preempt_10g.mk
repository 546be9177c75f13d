# Top level, sensor-port wrapper at 10G: gate close and GCL switch while a preemptable fragment is in flight (vg_test_gcl_preempt.svh).
TESTS += sensor_gcl_preempt_10g
sensor_gcl_preempt_10g_TOP      = tb_vg_top
sensor_gcl_preempt_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_preempt_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_preempt_10g_PLUSARGS = +TEST=gcl_preempt_10g
sensor_gcl_preempt_10g_SEEDS    = 1
sensor_gcl_preempt_10g_COST     = 24
