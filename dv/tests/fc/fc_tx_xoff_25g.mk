# Flow control, gateway at 25G, the integration guide's gateway example: host RX back-pressure fills
# the class queues; PFC XOFF, refresh and XON frames on the TX line against the fill, a partner
# that honours them as late as the example allows, no tail drop of the lossless class
# (vg_fc_test_xoff.svh).
TESTS += fc_tx_xoff_25g
fc_tx_xoff_25g_TOP         = tb_vg_top
fc_tx_xoff_25g_FILES       = $(FC_TB_FILES)
fc_tx_xoff_25g_ARGS        = $(FC_TB_ARGS) -GCFG=0
fc_tx_xoff_25g_PLUSARGS    = +TEST=fc_tx_xoff_25g
fc_tx_xoff_25g_SEEDS       = 1 2
fc_tx_xoff_25g_COST        = 25
