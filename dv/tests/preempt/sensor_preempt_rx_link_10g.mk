# Frame preemption receive side, sensor port at 10G: the cases of preempt_rx_link_25g (lock
# loss and hi_ber inside a fragment of an open reassembly, an unknown SMD between fragments)
# (dv/tests/preempt/vg_pre_test_rx_link.svh).
TESTS += sensor_preempt_rx_link_10g
sensor_preempt_rx_link_10g_TOP      = tb_vg_top
sensor_preempt_rx_link_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_rx_link_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_rx_link_10g_PLUSARGS = +TEST=sensor_preempt_rx_link_10g
sensor_preempt_rx_link_10g_SEEDS    = 1 2
