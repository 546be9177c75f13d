# Top level, gateway at 25G: the gate control list's banks over a datapath soft reset after one and after two list switches; the list written before the reset reads back and runs (vg_test_gcl_bank_rst.svh).
TESTS += gcl_bank_soft_rst_25g
gcl_bank_soft_rst_25g_TOP      = tb_vg_top
gcl_bank_soft_rst_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_bank_soft_rst_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_bank_soft_rst_25g_PLUSARGS = +TEST=gcl_bank_soft_rst_25g
gcl_bank_soft_rst_25g_SEEDS    = 1 2
gcl_bank_soft_rst_25g_COST     = 61
