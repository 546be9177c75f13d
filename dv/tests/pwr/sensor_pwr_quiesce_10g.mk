# Power, sensor port at 10G: quiesce under traffic, accept time, resume (vg_pwr_test_quiesce.svh, QUIESCE).
TESTS += sensor_pwr_quiesce_10g
sensor_pwr_quiesce_10g_TOP          = tb_vg_top
sensor_pwr_quiesce_10g_FILES        = $(PWR_TB_FILES)
sensor_pwr_quiesce_10g_ARGS         = $(PWR_TB_ARGS) -GCFG=1
sensor_pwr_quiesce_10g_PLUSARGS     = +TEST=pwr_quiesce_10g
sensor_pwr_quiesce_10g_SEEDS        = 1
sensor_pwr_quiesce_10g_COST = 3
