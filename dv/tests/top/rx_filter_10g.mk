# Top level, gateway at 10G: RX path from a link-partner stream, filters, class map, bad frames, counters (vg_test_rx_filter.svh).
TESTS += rx_filter_10g
rx_filter_10g_TOP      = tb_vg_top
rx_filter_10g_FILES    = $(VG_TOP_TB_FILES)
rx_filter_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
rx_filter_10g_PLUSARGS = +TEST=rx_filter_10g
rx_filter_10g_SEEDS    = 1 2
rx_filter_10g_COST     = 8
