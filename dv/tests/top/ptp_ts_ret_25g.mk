# Top level, gateway at 25G: TX timestamps with the pcs_tx phase-record return at its busiest
# (back-to-back 64-octet frames, all two-step), every TX gearbox phase, PMA clocks -100 ppm off
# the core clock (PCS TX FIFO at its highest level); the record checker
# vg_pcs_tx_tsdly_sva bounds every return by its slot (vg_test_ptp_ts_ret.svh). One seed.
TESTS += ptp_ts_ret_25g
ptp_ts_ret_25g_TOP      = tb_vg_top
ptp_ts_ret_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_ts_ret_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_ts_ret_25g_PLUSARGS = +TEST=ptp_ts_ret_25g +PMA_PPM=-100
ptp_ts_ret_25g_SEEDS    = 1
