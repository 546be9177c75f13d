# Frame preemption receive side, sensor port at 10G, link partner with crafted mPackets: the
# cases of preempt_rx_errors_25g (reassembly, dropped fragment, corrupted mCRC and SMD, SMD-C and
# SMD-S out of sequence, short fragment, lock loss and hi_ber during a reassembly) in the
# smallest configuration (dv/tests/preempt/vg_pre_test_rx.svh).
TESTS += sensor_preempt_rx_errors_10g
sensor_preempt_rx_errors_10g_TOP      = tb_vg_top
sensor_preempt_rx_errors_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_rx_errors_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_rx_errors_10g_PLUSARGS = +TEST=sensor_preempt_rx_errors_10g
sensor_preempt_rx_errors_10g_SEEDS    = 1 2
sensor_preempt_rx_errors_10g_COST     = 20
