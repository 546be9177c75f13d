# Top level, sensor-port wrapper at 10G: every mPacket of a preemptable class inside its gate's window, with and without a Set-And-Hold-MAC entry before the close (vg_test_gcl_preempt_gb.svh).
TESTS += sensor_gcl_preempt_gb_10g
sensor_gcl_preempt_gb_10g_TOP      = tb_vg_top
sensor_gcl_preempt_gb_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_preempt_gb_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_preempt_gb_10g_PLUSARGS = +TEST=gcl_preempt_gb_10g
sensor_gcl_preempt_gb_10g_SEEDS    = 1
sensor_gcl_preempt_gb_10g_COST     = 20
