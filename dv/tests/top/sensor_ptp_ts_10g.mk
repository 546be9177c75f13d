# Top level, sensor-port wrapper at 10G: TX and RX timestamps at every gearbox phase and SerDes
# bit offset, PMA clocks 100 ppm off the core clock (vg_test_ptp_ts.svh). One seed.
TESTS += sensor_ptp_ts_10g
sensor_ptp_ts_10g_TOP      = tb_vg_top
sensor_ptp_ts_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_ts_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_ts_10g_PLUSARGS = +TEST=ptp_ts_10g +PMA_PPM=100
sensor_ptp_ts_10g_SEEDS    = 1
sensor_ptp_ts_10g_COST     = 70
