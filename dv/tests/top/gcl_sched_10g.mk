# Top level, gateway at 10G: gate control list schedules, switches and guard band against the schedule checker (vg_test_gcl.svh).
TESTS += gcl_sched_10g
gcl_sched_10g_TOP      = tb_vg_top
gcl_sched_10g_FILES    = $(VG_TOP_TB_FILES)
gcl_sched_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_sched_10g_PLUSARGS = +TEST=gcl_sched_10g
gcl_sched_10g_SEEDS    = 1
gcl_sched_10g_COST     = 49
