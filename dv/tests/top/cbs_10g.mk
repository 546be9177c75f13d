# Top level, gateway at 10G: four credit-based shapers charging line bits, size phases 64, 128,
# 1518, 9216 and a mix with higher-priority interference, bursts, gate closing (vg_test_cbs.svh).
TESTS += cbs_10g
cbs_10g_TOP      = tb_vg_top
cbs_10g_FILES    = $(VG_TOP_TB_FILES)
cbs_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
cbs_10g_PLUSARGS = +TEST=cbs_10g
cbs_10g_SEEDS    = 1
cbs_10g_COST     = 200
