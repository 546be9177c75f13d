# Top level, sensor-port wrapper at 10G: PTP time steps (+3000 / -7000 ns) landing from 30 ns before to 30 ns after a list switch's ConfigChangeTime (the schedule runs again with the new list, no change left pending), and ConfigChangeError by the state at the request (vg_test_gcl_switch_step.svh).
TESTS += sensor_gcl_switch_step_10g
sensor_gcl_switch_step_10g_TOP      = tb_vg_top
sensor_gcl_switch_step_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_switch_step_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_switch_step_10g_PLUSARGS = +TEST=gcl_switch_step_10g
sensor_gcl_switch_step_10g_SEEDS    = 1
sensor_gcl_switch_step_10g_COST     = 55
