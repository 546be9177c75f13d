# Power, gateway at 25G: datapath soft resets with a verify event pending in pwr's merge-event
# input register; the merge-event properties of vg_pwr_hs_sva around them
# (vg_pwr_test_rev_mm_rst.svh). One seed (a sweep).
TESTS += pwr_rev_mm_rst_25g
pwr_rev_mm_rst_25g_TOP          = tb_vg_top
pwr_rev_mm_rst_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_mm_rst_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_mm_rst_25g_PLUSARGS     = +TEST=pwr_rev_mm_rst_25g
pwr_rev_mm_rst_25g_SEEDS        = 1
