# TX path, gateway at 25G: aborts and oversize frames, store-and-forward and cut-through
# (vg_test_tx_abort_oversize.svh).
TESTS += tx_abort_oversize
tx_abort_oversize_TOP      = tb_vg_txpath
tx_abort_oversize_FILES    = $(VG_TXP_TB_FILES)
tx_abort_oversize_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_abort_oversize_PLUSARGS = +TEST=tx_abort_oversize 
tx_abort_oversize_SEEDS    = 1 2 3
tx_abort_oversize_COST     = 7
