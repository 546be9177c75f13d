# Power, gateway at 25G: MERGE_EN set, receive-only traffic leaves the TX-side gates closed
# (vg_pwr_test_rev_merge_rx.svh).
TESTS += pwr_rev_merge_rx_25g
pwr_rev_merge_rx_25g_TOP          = tb_vg_top
pwr_rev_merge_rx_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_merge_rx_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_merge_rx_25g_PLUSARGS     = +TEST=pwr_rev_merge_rx_25g
pwr_rev_merge_rx_25g_SEEDS        = 1 2
pwr_rev_merge_rx_25g_COST         = 20
