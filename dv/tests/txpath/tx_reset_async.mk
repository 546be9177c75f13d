# TX path, gateway at 25G: every reset asserted at a random point inside a clock cycle under host
# traffic and a register write; the host-side outputs and the register bridge's request change
# only at their clock's edges (bound edge checker) (vg_test_tx_reset_async.svh).
TESTS += tx_reset_async
tx_reset_async_TOP      = tb_vg_txpath
tx_reset_async_FILES    = $(VG_TXP_TB_FILES)
tx_reset_async_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_reset_async_PLUSARGS = +TEST=tx_reset_async
tx_reset_async_SEEDS    = 1 2
tx_reset_async_COST     = 30
