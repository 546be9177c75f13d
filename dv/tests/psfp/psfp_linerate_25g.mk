# Stream filtering at line rate, gateway at 25G, link partner: every table full, back-to-back
# 64-octet frames, a decision for every frame and no drop added; METRIC psfp_linerate_util and
# psfp_linerate_decisions (dv/tests/psfp/vg_psfp_test_linerate.svh).
TESTS += psfp_linerate_25g
psfp_linerate_25g_TOP      = tb_vg_top
psfp_linerate_25g_FILES    = $(PSFP_TB_FILES)
psfp_linerate_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_linerate_25g_PLUSARGS = +TEST=psfp_linerate_25g
psfp_linerate_25g_SEEDS    = 1
psfp_linerate_25g_COST     = 30
