# Top level, gateway at 25G: back-to-back 64..9216-octet frames, average IPG and throughput on the wire (vg_test_loopback.svh).
TESTS += loopback_linerate
loopback_linerate_TOP      = tb_vg_top
loopback_linerate_FILES    = $(VG_TOP_TB_FILES)
loopback_linerate_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
loopback_linerate_PLUSARGS = +TEST=loopback_linerate +N_FRAMES=300
loopback_linerate_SEEDS    = 1
loopback_linerate_COST     = 11
