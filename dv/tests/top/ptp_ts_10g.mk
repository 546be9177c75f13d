# Top level, gateway at 10G: TX and RX timestamps at every gearbox phase and SerDes bit offset,
# PMA clocks 100 ppm slower than the core clock (vg_test_ptp_ts.svh). One long sweep, one seed.
TESTS += ptp_ts_10g
ptp_ts_10g_TOP      = tb_vg_top
ptp_ts_10g_FILES    = $(VG_TOP_TB_FILES)
ptp_ts_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_ts_10g_PLUSARGS = +TEST=ptp_ts_10g +PMA_PPM=-100
ptp_ts_10g_SEEDS    = 1
ptp_ts_10g_COST     = 79
