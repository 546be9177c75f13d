# Power, gateway at 10G: RX start-of-frame wake margin against the gate close, clock phase
# and +-100 ppm; no frame, word or counter lost (vg_pwr_test_wake.svh).
TESTS += pwr_wake_margin_10g
pwr_wake_margin_10g_TOP          = tb_vg_top
pwr_wake_margin_10g_FILES        = $(PWR_WAKE_TB_FILES)
pwr_wake_margin_10g_ARGS         = $(PWR_WAKE_TB_ARGS) -GCFG=0
pwr_wake_margin_10g_PLUSARGS     = +TEST=pwr_wake_margin_10g
pwr_wake_margin_10g_SEEDS        = 1
