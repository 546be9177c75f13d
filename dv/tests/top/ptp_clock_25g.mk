# Top level, gateway: the PTP clock (increment, trim, set, step with carry and
# borrow, atomic read, PPS, capture with every edge setting and overrun) (vg_test_ptp_clock.svh).
TESTS += ptp_clock_25g
ptp_clock_25g_TOP      = tb_vg_top
ptp_clock_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_clock_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_clock_25g_PLUSARGS = +TEST=ptp_clock_25g
ptp_clock_25g_SEEDS    = 1 2
ptp_clock_25g_COST     = 10
