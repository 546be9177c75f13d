# Top level, gateway at 25G, BASE-R FEC on with PRX_FEC_LOCK.N_GOOD 1: FEC lock from the
# power-on boundary and after 12 slips, the FEC decoder's checker on (vg_test_fec_ngood.svh).
TESTS += fec_lock_ngood1_25g
fec_lock_ngood1_25g_TOP      = tb_vg_top
fec_lock_ngood1_25g_FILES    = $(VG_TOP_TB_FILES)
fec_lock_ngood1_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
fec_lock_ngood1_25g_PLUSARGS = +TEST=fec_lock_ngood1_25g
fec_lock_ngood1_25g_SEEDS    = 1
fec_lock_ngood1_25g_COST     = 153
