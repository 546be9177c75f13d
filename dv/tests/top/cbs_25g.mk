# Top level, gateway at 25G: four credit-based shapers charging line bits, size phases 64, 128, 1518, 9216 and a mix with higher-priority interference, bursts, gate closing (vg_test_cbs.svh).
TESTS += cbs_25g
cbs_25g_TOP      = tb_vg_top
cbs_25g_FILES    = $(VG_TOP_TB_FILES)
cbs_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
cbs_25g_PLUSARGS = +TEST=cbs_25g
cbs_25g_SEEDS    = 1
cbs_25g_COST     = 119
