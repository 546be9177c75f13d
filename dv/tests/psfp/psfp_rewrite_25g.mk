# Stream filtering, gateway at 25G, link partner: identification entry and filter rewritten
# under back-to-back traffic; old or new entry per frame, never a mixture
# (dv/tests/psfp/vg_psfp_test_rewrite.svh).
TESTS += psfp_rewrite_25g
psfp_rewrite_25g_TOP      = tb_vg_top
psfp_rewrite_25g_FILES    = $(PSFP_TB_FILES)
psfp_rewrite_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_rewrite_25g_PLUSARGS = +TEST=psfp_rewrite_25g
psfp_rewrite_25g_SEEDS    = 1 2
psfp_rewrite_25g_COST     = 45
