# Top level, gateway at 25G with the PMA clocks a random -100..100 ppm off the core clock (vg_test_loopback.svh).
TESTS += loopback_25g_ppm
loopback_25g_ppm_TOP      = tb_vg_top
loopback_25g_ppm_FILES    = $(VG_TOP_TB_FILES)
loopback_25g_ppm_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
loopback_25g_ppm_PLUSARGS = +TEST=loopback_25g +PMA_PPM_RANDOM
loopback_25g_ppm_SEEDS    = 1 2
loopback_25g_ppm_COST     = 9
