# Top level, gateway at 10G: every STATS counter after random TX and RX traffic with errors (vg_test_stats_top.svh).
TESTS += stats_top_10g
stats_top_10g_TOP      = tb_vg_top
stats_top_10g_FILES    = $(VG_TOP_TB_FILES)
stats_top_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
stats_top_10g_PLUSARGS = +TEST=stats_top_10g
stats_top_10g_SEEDS    = 1
stats_top_10g_COST     = 7
