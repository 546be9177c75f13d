# Power, gateway at 25G: close time of every clock gate after a soft reset of an idle port,
# PWR_CG_EN 0x1FF, hold 16, at most 64 core cycles (vg_pwr_test_cg_soft_rst.svh).
TESTS += pwr_cg_soft_rst_25g
pwr_cg_soft_rst_25g_TOP      = tb_vg_top
pwr_cg_soft_rst_25g_FILES    = $(PWR_TB_FILES)
pwr_cg_soft_rst_25g_ARGS     = $(PWR_TB_ARGS) -GCFG=0
pwr_cg_soft_rst_25g_PLUSARGS = +TEST=pwr_cg_soft_rst_25g
pwr_cg_soft_rst_25g_SEEDS    = 1
pwr_cg_soft_rst_25g_COST     = 2
