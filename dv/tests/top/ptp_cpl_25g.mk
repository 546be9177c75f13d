# Top level, gateway at 25G: two-step completions at line rate, completion-stream overflow (vg_test_ptp_cpl.svh).
TESTS += ptp_cpl_25g
ptp_cpl_25g_TOP      = tb_vg_top
ptp_cpl_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_cpl_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_cpl_25g_PLUSARGS = +TEST=ptp_cpl_25g
ptp_cpl_25g_SEEDS    = 1 2
ptp_cpl_25g_COST     = 9
