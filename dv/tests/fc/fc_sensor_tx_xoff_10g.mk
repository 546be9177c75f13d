# Flow control, sensor-port wrapper at 10G, the integration guide's sensor-port example (frames of
# at most 112 octets, link response 600 ns): PFC XOFF, refresh and XON frames from the RX fill, a
# partner that honours them as late as the example allows, no tail drop of the lossless class
# (vg_fc_test_xoff.svh).
TESTS += fc_sensor_tx_xoff_10g
fc_sensor_tx_xoff_10g_TOP         = tb_vg_top
fc_sensor_tx_xoff_10g_FILES       = $(FC_TB_FILES)
fc_sensor_tx_xoff_10g_ARGS        = $(FC_TB_ARGS) -GCFG=1
fc_sensor_tx_xoff_10g_PLUSARGS    = +TEST=fc_sensor_tx_xoff_10g
fc_sensor_tx_xoff_10g_SEEDS       = 1 2
fc_sensor_tx_xoff_10g_COST        = 22
