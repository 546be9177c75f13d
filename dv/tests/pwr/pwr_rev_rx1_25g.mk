# Power, gateway at 25G: one 64-octet received frame, every gate off within 64 core cycles of idle
# (vg_pwr_test_rev_rx1.svh).
TESTS += pwr_rev_rx1_25g
pwr_rev_rx1_25g_TOP          = tb_vg_top
pwr_rev_rx1_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_rx1_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_rx1_25g_PLUSARGS     = +TEST=pwr_rev_rx1_25g
pwr_rev_rx1_25g_SEEDS        = 1 2
pwr_rev_rx1_25g_COST         = 20
