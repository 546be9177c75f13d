# Top level, gateway at 25G: loopback with random frames of all classes (vg_test_loopback.svh).
TESTS += loopback_25g
loopback_25g_TOP      = tb_vg_top
loopback_25g_FILES    = $(VG_TOP_TB_FILES)
loopback_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
loopback_25g_PLUSARGS = +TEST=loopback_25g 
loopback_25g_SEEDS    = 1 2
loopback_25g_COST     = 9
