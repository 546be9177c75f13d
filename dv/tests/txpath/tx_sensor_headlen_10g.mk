# TX path, sensor-port wrapper at 10G: tx_sensor_10g with the head-length check of the queue
# state interface (+HEADLEN_CHECK, dv/tests/txpath/vg_txp_headlen_check.sv): a known
# txq_q_head_len becomes all ones only after a grant of its class.
TESTS += tx_sensor_headlen_10g
tx_sensor_headlen_10g_TOP      = tb_vg_txpath
tx_sensor_headlen_10g_FILES    = $(VG_TXP_TB_FILES)
tx_sensor_headlen_10g_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=1
tx_sensor_headlen_10g_PLUSARGS = +TEST=tx_sensor_10g +HEADLEN_CHECK
tx_sensor_headlen_10g_SEEDS    = 1
