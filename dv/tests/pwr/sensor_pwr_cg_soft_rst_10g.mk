# Power, sensor port at 10G: close time of every clock gate after a soft reset of an idle port,
# PWR_CG_EN 0x1FF, hold 16, at most 64 core cycles (vg_pwr_test_cg_soft_rst.svh).
TESTS += sensor_pwr_cg_soft_rst_10g
sensor_pwr_cg_soft_rst_10g_TOP      = tb_vg_top
sensor_pwr_cg_soft_rst_10g_FILES    = $(PWR_TB_FILES)
sensor_pwr_cg_soft_rst_10g_ARGS     = $(PWR_TB_ARGS) -GCFG=1
sensor_pwr_cg_soft_rst_10g_PLUSARGS = +TEST=pwr_cg_soft_rst_10g
sensor_pwr_cg_soft_rst_10g_SEEDS    = 1
sensor_pwr_cg_soft_rst_10g_COST     = 2
