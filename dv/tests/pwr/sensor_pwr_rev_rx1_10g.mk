# Power, sensor port at 10G: one 64-octet received frame, every gate off within 64 core cycles of idle (vg_pwr_test_rev_rx1.svh).
TESTS += sensor_pwr_rev_rx1_10g
sensor_pwr_rev_rx1_10g_TOP          = tb_vg_top
sensor_pwr_rev_rx1_10g_FILES        = $(PWR_REV_TB_FILES)
sensor_pwr_rev_rx1_10g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=1
sensor_pwr_rev_rx1_10g_PLUSARGS     = +TEST=pwr_rev_rx1_10g
sensor_pwr_rev_rx1_10g_SEEDS        = 1 2
sensor_pwr_rev_rx1_10g_COST         = 60
