# Top level, gateway at 25G: gate close and GCL switch while a preemptable fragment is in flight (vg_test_gcl_preempt.svh).
TESTS += gcl_preempt_25g
gcl_preempt_25g_TOP      = tb_vg_top
gcl_preempt_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_preempt_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_preempt_25g_PLUSARGS = +TEST=gcl_preempt_25g
gcl_preempt_25g_SEEDS    = 1 2
gcl_preempt_25g_COST     = 42
