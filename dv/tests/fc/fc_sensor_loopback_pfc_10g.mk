# Flow control, sensor-port wrapper at 10G, the integration guide's sensor-port example: the block
# pauses itself through the SerDes loopback, no tail drop of the lossless class, its reaction
# within the example's link response (vg_fc_test_loopback.svh).
TESTS += fc_sensor_loopback_pfc_10g
fc_sensor_loopback_pfc_10g_TOP         = tb_vg_top
fc_sensor_loopback_pfc_10g_FILES       = $(FC_TB_FILES)
fc_sensor_loopback_pfc_10g_ARGS        = $(FC_TB_ARGS) -GCFG=1
fc_sensor_loopback_pfc_10g_PLUSARGS    = +TEST=fc_sensor_loopback_pfc_10g
fc_sensor_loopback_pfc_10g_SEEDS       = 1
fc_sensor_loopback_pfc_10g_COST        = 19
