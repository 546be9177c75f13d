# Top level, gateway at 25G: PTP time steps (+3000 / -7000 ns) landing from 30 ns before to 30 ns after a list switch's ConfigChangeTime (the schedule runs again with the new list, no change left pending), and ConfigChangeError by the state at the request (vg_test_gcl_switch_step.svh).
TESTS += gcl_switch_step_25g
gcl_switch_step_25g_TOP      = tb_vg_top
gcl_switch_step_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_switch_step_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_switch_step_25g_PLUSARGS = +TEST=gcl_switch_step_25g
gcl_switch_step_25g_SEEDS    = 1
gcl_switch_step_25g_COST     = 74
