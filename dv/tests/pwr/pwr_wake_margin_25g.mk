# Power, gateway at 25G: RX start-of-frame wake margin against the gate close, clock phase
# and +-100 ppm; no frame, word or counter lost (vg_pwr_test_wake.svh).
TESTS += pwr_wake_margin_25g
pwr_wake_margin_25g_TOP          = tb_vg_top
pwr_wake_margin_25g_FILES        = $(PWR_WAKE_TB_FILES)
pwr_wake_margin_25g_ARGS         = $(PWR_WAKE_TB_ARGS) -GCFG=0
pwr_wake_margin_25g_PLUSARGS     = +TEST=pwr_wake_margin_25g
pwr_wake_margin_25g_SEEDS        = 1
