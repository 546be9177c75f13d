# Top level, gateway at 25G: schedule switches whose ConfigChangeTime falls in the first 20 ns or the last 3 ns of a cycle of the running list, 8- and 12-entry lists of 3 to 6 ns entries, cycles 128, 129 and 1000 ns; entry index, status and GCL_LATE after each switch (vg_test_gcl_switch.svh).
TESTS += gcl_switch_early_25g
gcl_switch_early_25g_TOP      = tb_vg_top
gcl_switch_early_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_switch_early_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_switch_early_25g_PLUSARGS = +TEST=gcl_switch_early_25g
gcl_switch_early_25g_SEEDS    = 1
gcl_switch_early_25g_COST     = 156
