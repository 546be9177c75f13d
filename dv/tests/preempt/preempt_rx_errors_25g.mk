# Frame preemption receive side, gateway at 25G, link partner with crafted mPackets: reassembly,
# dropped fragment, corrupted mCRC and SMD, SMD-C/SMD-S out of sequence, short fragment, lock
# loss and hi_ber during a reassembly (dv/tests/preempt/vg_pre_test_rx.svh).
TESTS += preempt_rx_errors_25g
preempt_rx_errors_25g_TOP      = tb_vg_top
preempt_rx_errors_25g_FILES    = $(PRE_TB_FILES)
preempt_rx_errors_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_rx_errors_25g_PLUSARGS = +TEST=preempt_rx_errors_25g
preempt_rx_errors_25g_SEEDS    = 1 2
preempt_rx_errors_25g_COST     = 11
