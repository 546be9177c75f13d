# Power, gateway at 10G: RX bursts at line rate after a long idle with the RX MAC gated (vg_pwr_test_gate.svh, WAKE_RX).
TESTS += pwr_wake_rx_10g
pwr_wake_rx_10g_TOP          = tb_vg_top
pwr_wake_rx_10g_FILES        = $(PWR_TB_FILES)
pwr_wake_rx_10g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_wake_rx_10g_PLUSARGS     = +TEST=pwr_wake_rx_10g
pwr_wake_rx_10g_SEEDS        = 1
pwr_wake_rx_10g_COST = 4
