# Flow control, gateway at 25G: the link partner sends PAUSE frames at random times and quanta while
# the host TX runs at line rate; reaction time, pause and resume checked on the PMA TX side
# (vg_fc_test_rx_pause.svh).
TESTS += fc_rx_pause_25g
fc_rx_pause_25g_TOP         = tb_vg_top
fc_rx_pause_25g_FILES       = $(FC_TB_FILES)
fc_rx_pause_25g_ARGS        = $(FC_TB_ARGS) -GCFG=0
fc_rx_pause_25g_PLUSARGS    = +TEST=fc_rx_pause_25g
fc_rx_pause_25g_SEEDS       = 1 2
fc_rx_pause_25g_COST        = 21
