# Power, gateway at 25G: gate control list writes and read-back through the selector window
# with TSEL closing between accesses, at PWR_CG_HOLD 0 and during DRAIN
# (vg_pwr_test_rev_gcl_wr.svh).
TESTS += pwr_rev_gcl_wr_25g
pwr_rev_gcl_wr_25g_TOP          = tb_vg_top
pwr_rev_gcl_wr_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_gcl_wr_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_gcl_wr_25g_PLUSARGS     = +TEST=pwr_rev_gcl_wr_25g
pwr_rev_gcl_wr_25g_SEEDS        = 1 2
pwr_rev_gcl_wr_25g_COST         = 20
