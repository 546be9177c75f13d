# RX classifier command FIFOs under stress, sensor port at 10G (bound 2): the traffic of
# preempt_rx_cmd_25g (dv/tests/preempt/vg_pre_test_rx_cmd.svh).
TESTS += sensor_preempt_rx_cmd_10g
sensor_preempt_rx_cmd_10g_TOP      = tb_vg_top
sensor_preempt_rx_cmd_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_rx_cmd_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_rx_cmd_10g_PLUSARGS = +TEST=sensor_preempt_rx_cmd_10g
sensor_preempt_rx_cmd_10g_SEEDS    = 1 2
