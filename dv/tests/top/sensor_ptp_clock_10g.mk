# Top level, sensor-port wrapper: the PTP clock (increment, trim, set, step with carry and
# borrow, atomic read, PPS, capture with every edge setting and overrun) (vg_test_ptp_clock.svh).
TESTS += sensor_ptp_clock_10g
sensor_ptp_clock_10g_TOP      = tb_vg_top
sensor_ptp_clock_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_clock_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_clock_10g_PLUSARGS = +TEST=ptp_clock_10g
sensor_ptp_clock_10g_SEEDS    = 1 2
sensor_ptp_clock_10g_COST     = 6
