# Statistics, gateway at 25G: every counter pipe at its worst legal event rate, back-to-back
# received and sent PFC frames of every class, TX pipe B reads, a snapshot and a clear during the
# bursts (vg_fc_test_stats_rate.svh).
TESTS += stats_pfc_rate_25g
stats_pfc_rate_25g_TOP      = tb_vg_top
stats_pfc_rate_25g_FILES    = $(FC_TB_FILES)
stats_pfc_rate_25g_ARGS     = $(FC_TB_ARGS) -GCFG=0
stats_pfc_rate_25g_PLUSARGS = +TEST=stats_pfc_rate_25g
stats_pfc_rate_25g_SEEDS    = 1
stats_pfc_rate_25g_COST     = 14
