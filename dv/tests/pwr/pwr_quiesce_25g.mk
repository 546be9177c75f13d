# Power, gateway at 25G: quiesce under traffic, accept time, resume (vg_pwr_test_quiesce.svh, QUIESCE).
TESTS += pwr_quiesce_25g
pwr_quiesce_25g_TOP          = tb_vg_top
pwr_quiesce_25g_FILES        = $(PWR_TB_FILES)
pwr_quiesce_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_quiesce_25g_PLUSARGS     = +TEST=pwr_quiesce_25g
pwr_quiesce_25g_SEEDS        = 1 2
pwr_quiesce_25g_COST = 4
