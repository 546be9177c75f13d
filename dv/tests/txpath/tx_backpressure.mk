# TX path, gateway at 25G: buffer-full back-pressure, queue limits, random host stalls
# (vg_test_tx_backpressure.svh).
TESTS += tx_backpressure
tx_backpressure_TOP      = tb_vg_txpath
tx_backpressure_FILES    = $(VG_TXP_TB_FILES)
tx_backpressure_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_backpressure_PLUSARGS = +TEST=tx_backpressure 
tx_backpressure_SEEDS    = 1 2 3
tx_backpressure_COST     = 9
