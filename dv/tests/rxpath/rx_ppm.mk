# RX path, gateway at 25G, link partner +100 then -100 ppm off the core clock: long back-to-back
# run with sequence ordered sets in the gaps, no frame damaged, idle deletion and insertion
# (dv/tests/rxpath/vg_rxp_test_ppm.svh).
TESTS += rx_ppm
rx_ppm_TOP      = tb_vg_top
rx_ppm_FILES    = $(RXP_TB_FILES)
rx_ppm_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_ppm_PLUSARGS = +TEST=rx_ppm
rx_ppm_SEEDS    = 1
rx_ppm_COST     = 122
