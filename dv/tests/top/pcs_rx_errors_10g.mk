# Top level, gateway at 10G: block lock and BER monitor against sync-header errors from a link partner (vg_test_pcs_rx_errors.svh).
TESTS += pcs_rx_errors_10g
pcs_rx_errors_10g_TOP      = tb_vg_top
pcs_rx_errors_10g_FILES    = $(VG_TOP_TB_FILES)
pcs_rx_errors_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
pcs_rx_errors_10g_PLUSARGS = +TEST=pcs_rx_errors_10g
pcs_rx_errors_10g_SEEDS    = 1
pcs_rx_errors_10g_COST     = 28
