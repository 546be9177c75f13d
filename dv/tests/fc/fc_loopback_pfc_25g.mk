# Flow control, gateway at 25G: the block pauses itself through the SerDes loopback (PFC from its RX
# fill, received by its RX, applied by its selector; vg_fc_test_loopback.svh).
TESTS += fc_loopback_pfc_25g
fc_loopback_pfc_25g_TOP         = tb_vg_top
fc_loopback_pfc_25g_FILES       = $(FC_TB_FILES)
fc_loopback_pfc_25g_ARGS        = $(FC_TB_ARGS) -GCFG=0
fc_loopback_pfc_25g_PLUSARGS    = +TEST=fc_loopback_pfc_25g
fc_loopback_pfc_25g_SEEDS       = 1 2
fc_loopback_pfc_25g_COST        = 60
