# Top level, gateway at 25G: gate control list schedules, switches and guard band against the schedule checker (vg_test_gcl.svh).
TESTS += gcl_sched_25g
gcl_sched_25g_TOP      = tb_vg_top
gcl_sched_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_sched_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_sched_25g_PLUSARGS = +TEST=gcl_sched_25g
gcl_sched_25g_SEEDS    = 1 2
gcl_sched_25g_COST     = 74
