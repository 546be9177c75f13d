# Top level, gateway at 10G with the PMA clocks a random -100..100 ppm off the core clock (vg_test_loopback.svh).
TESTS += loopback_10g_ppm
loopback_10g_ppm_TOP      = tb_vg_top
loopback_10g_ppm_FILES    = $(VG_TOP_TB_FILES)
loopback_10g_ppm_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
loopback_10g_ppm_PLUSARGS = +TEST=loopback_10g +PMA_PPM_RANDOM
loopback_10g_ppm_SEEDS    = 1 2
loopback_10g_ppm_COST     = 12
