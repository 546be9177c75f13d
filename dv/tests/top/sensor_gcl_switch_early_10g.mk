# Top level, sensor-port wrapper at 10G: schedule switches whose ConfigChangeTime falls in the first 20 ns or the last 3 ns of a cycle of the running list, 8-entry lists of 3 to 6 ns entries, cycles 128, 129 and 1000 ns, and at 12 ns with software reads of the operational bank; entry index, status and GCL_LATE after each switch (vg_test_gcl_switch.svh).
TESTS += sensor_gcl_switch_early_10g
sensor_gcl_switch_early_10g_TOP      = tb_vg_top
sensor_gcl_switch_early_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_switch_early_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_switch_early_10g_PLUSARGS = +TEST=gcl_switch_early_10g
sensor_gcl_switch_early_10g_SEEDS    = 1
sensor_gcl_switch_early_10g_COST     = 110
