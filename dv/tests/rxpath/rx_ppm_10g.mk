# RX path, gateway at 10G, link partner +100 then -100 ppm off the core clock: long back-to-back
# run with sequence ordered sets in the gaps, no frame damaged, idle deletion and insertion
# (dv/tests/rxpath/vg_rxp_test_ppm.svh).
TESTS += rx_ppm_10g
rx_ppm_10g_TOP      = tb_vg_top
rx_ppm_10g_FILES    = $(RXP_TB_FILES)
rx_ppm_10g_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_ppm_10g_PLUSARGS = +TEST=rx_ppm +SPEED_10G
rx_ppm_10g_SEEDS    = 1
rx_ppm_10g_COST     = 95
