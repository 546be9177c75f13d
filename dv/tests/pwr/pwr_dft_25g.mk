# Power, gateway at 25G: dft_cg_test_en forces every gate open (vg_pwr_test_gate.svh, DFT).
TESTS += pwr_dft_25g
pwr_dft_25g_TOP          = tb_vg_top
pwr_dft_25g_FILES        = $(PWR_TB_FILES)
pwr_dft_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_dft_25g_PLUSARGS     = +TEST=pwr_dft_25g
pwr_dft_25g_SEEDS        = 1
pwr_dft_25g_COST = 2
