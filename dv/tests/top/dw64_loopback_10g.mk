# Top level, vg_tsn_mac with the gateway parameters and a 64-bit host bus: loopback at 10G (vg_test_loopback.svh).
TESTS += dw64_loopback_10g
dw64_loopback_10g_TOP      = tb_vg_top
dw64_loopback_10g_FILES    = $(VG_TOP_TB_FILES)
dw64_loopback_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=2 -GHOST_DW=64
dw64_loopback_10g_PLUSARGS = +TEST=loopback_10g 
dw64_loopback_10g_SEEDS    = 1
dw64_loopback_10g_COST     = 10
