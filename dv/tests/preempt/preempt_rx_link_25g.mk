# Frame preemption receive side, gateway at 25G, link partner with crafted mPackets: loss of
# block lock and hi_ber inside a continuation fragment of an open reassembly, an unknown SMD
# between two fragments; reassembly discarded and counted, nothing of it at the host, later
# frames good (dv/tests/preempt/vg_pre_test_rx_link.svh).
TESTS += preempt_rx_link_25g
preempt_rx_link_25g_TOP      = tb_vg_top
preempt_rx_link_25g_FILES    = $(PRE_TB_FILES)
preempt_rx_link_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_rx_link_25g_PLUSARGS = +TEST=preempt_rx_link_25g
preempt_rx_link_25g_SEEDS    = 1 2
