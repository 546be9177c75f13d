# Top level, sensor-port wrapper at 10G: the 8-entry gate control list's banks over a datapath soft reset after one and after two list switches; the list written before the reset reads back and runs (vg_test_gcl_bank_rst.svh).
TESTS += sensor_gcl_bank_soft_rst_10g
sensor_gcl_bank_soft_rst_10g_TOP      = tb_vg_top
sensor_gcl_bank_soft_rst_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_gcl_bank_soft_rst_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_gcl_bank_soft_rst_10g_PLUSARGS = +TEST=gcl_bank_soft_rst_10g
sensor_gcl_bank_soft_rst_10g_SEEDS    = 1 2
sensor_gcl_bank_soft_rst_10g_COST     = 20
