# Top level, gateway at 25G: TX and RX timestamps at every gearbox phase and SerDes bit offset,
# PMA clocks 100 ppm off the core clock (vg_test_ptp_ts.svh). One long sweep, one seed.
TESTS += ptp_ts_25g
ptp_ts_25g_TOP      = tb_vg_top
ptp_ts_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_ts_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_ts_25g_PLUSARGS = +TEST=ptp_ts_25g +PMA_PPM=100
ptp_ts_25g_SEEDS    = 1
ptp_ts_25g_COST     = 63
