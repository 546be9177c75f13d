# Top level, sensor-port wrapper at 10G, BASE-R FEC on with PRX_FEC_LOCK.N_GOOD 1: FEC lock
# from the power-on boundary and after 6 slips, the FEC decoder's checker on
# (vg_test_fec_ngood.svh).
TESTS += sensor_fec_lock_ngood1_10g
sensor_fec_lock_ngood1_10g_TOP      = tb_vg_top
sensor_fec_lock_ngood1_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_fec_lock_ngood1_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_fec_lock_ngood1_10g_PLUSARGS = +TEST=fec_lock_ngood1_10g
sensor_fec_lock_ngood1_10g_SEEDS    = 1
sensor_fec_lock_ngood1_10g_COST     = 96
