# Power, gateway at 25G: class above XOFF with AUTO_EN clear (TXFR closed; a held host RX frame is
# presented, so deny with BOUND only) and set (deny FC_ACTIVE) (vg_pwr_test_rev_fc.svh).
TESTS += pwr_rev_fc_25g
pwr_rev_fc_25g_TOP          = tb_vg_top
pwr_rev_fc_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_fc_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_fc_25g_PLUSARGS     = +TEST=pwr_rev_fc_25g
pwr_rev_fc_25g_SEEDS        = 1 2
pwr_rev_fc_25g_COST         = 20
