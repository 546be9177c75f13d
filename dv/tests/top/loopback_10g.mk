# Top level, gateway at 10G: host TX to PCS, SerDes loopback, host RX; random frames of all classes (vg_test_loopback.svh).
TESTS += loopback_10g
loopback_10g_TOP      = tb_vg_top
loopback_10g_FILES    = $(VG_TOP_TB_FILES)
loopback_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
loopback_10g_PLUSARGS = +TEST=loopback_10g 
loopback_10g_SEEDS    = 1 2 3
loopback_10g_COST     = 12
