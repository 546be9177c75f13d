# Stream filtering, gateway at 25G, link partner: soft reset and external resets under traffic;
# tables kept or reset, states and counters cleared, traffic after
# (dv/tests/psfp/vg_psfp_test_reset.svh).
TESTS += psfp_reset_25g
psfp_reset_25g_TOP      = tb_vg_top
psfp_reset_25g_FILES    = $(PSFP_TB_FILES)
psfp_reset_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_reset_25g_PLUSARGS = +TEST=psfp_reset_25g
psfp_reset_25g_SEEDS    = 1
psfp_reset_25g_COST     = 30
