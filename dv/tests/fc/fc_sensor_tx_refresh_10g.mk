# Flow control, sensor-port wrapper at 10G: fc_sensor_tx_xoff_10g with the host RX held stalled
# after the burst for three refresh intervals, so that the lossless class stays XOFF: at least
# two refresh frames, each within TXFR_FC_REFRESH of the previous XOFF (vg_fc_test_xoff.svh).
TESTS += fc_sensor_tx_refresh_10g
fc_sensor_tx_refresh_10g_TOP         = tb_vg_top
fc_sensor_tx_refresh_10g_FILES       = $(FC_TB_FILES)
fc_sensor_tx_refresh_10g_ARGS        = $(FC_TB_ARGS) -GCFG=1
fc_sensor_tx_refresh_10g_PLUSARGS    = +TEST=fc_sensor_tx_xoff_10g +FC_REFRESH_HOLD
fc_sensor_tx_refresh_10g_SEEDS       = 1
fc_sensor_tx_refresh_10g_COST        = 25
