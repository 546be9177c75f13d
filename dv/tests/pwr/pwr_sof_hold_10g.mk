# Power, gateway at 10G (hold 84): the RX start-of-frame hold against the wait of every start word from
# its wake pulse to the RX MAC, with the rate-adapter FIFO at its highest level (+100/-100 ppm)
# and at 0 and -100/+100 ppm; slack at least one cycle (vg_pwr_test_sof_hold.svh). One seed.
TESTS += pwr_sof_hold_10g
pwr_sof_hold_10g_TOP          = tb_vg_top
pwr_sof_hold_10g_FILES        = $(PWR_WAKE_TB_FILES)
pwr_sof_hold_10g_ARGS         = $(PWR_WAKE_TB_ARGS) -GCFG=0
pwr_sof_hold_10g_PLUSARGS     = +TEST=pwr_sof_hold_10g
pwr_sof_hold_10g_SEEDS        = 1
