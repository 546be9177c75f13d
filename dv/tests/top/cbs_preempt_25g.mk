# Top level, gateway at 25G: credit-based shapers charging line bits per mPacket with the shaped
# classes preempted by express interference, size phases 1518, 9216 and a mix (vg_test_cbs.svh).
TESTS += cbs_preempt_25g
cbs_preempt_25g_TOP      = tb_vg_top
cbs_preempt_25g_FILES    = $(VG_TOP_TB_FILES)
cbs_preempt_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
cbs_preempt_25g_PLUSARGS = +TEST=cbs_25g +CBS_PREEMPT
cbs_preempt_25g_SEEDS    = 1
cbs_preempt_25g_COST     = 200
