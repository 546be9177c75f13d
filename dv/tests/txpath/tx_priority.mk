# TX path, gateway at 25G: strict priority across classes behind TX_EN and a long frame
# (vg_test_tx_priority.svh).
TESTS += tx_priority
tx_priority_TOP      = tb_vg_txpath
tx_priority_FILES    = $(VG_TXP_TB_FILES)
tx_priority_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_priority_PLUSARGS = +TEST=tx_priority 
tx_priority_SEEDS    = 1 2 3
tx_priority_COST     = 4
