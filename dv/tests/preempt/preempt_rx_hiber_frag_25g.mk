# Frame preemption receive side, gateway at 25G, link partner: hi_ber inside a continuation
# fragment of an open reassembly, the requirements' corner case
# (dv/tests/preempt/vg_pre_test_rx.svh).
TESTS += preempt_rx_hiber_frag_25g
preempt_rx_hiber_frag_25g_TOP      = tb_vg_top
preempt_rx_hiber_frag_25g_FILES    = $(VG_TOP_TB_FILES)
preempt_rx_hiber_frag_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
preempt_rx_hiber_frag_25g_PLUSARGS = +TEST=preempt_rx_hiber_frag_25g
preempt_rx_hiber_frag_25g_SEEDS    = 1 2
preempt_rx_hiber_frag_25g_COST     = 10
