# Frame preemption through the loopback, gateway at 25G:
# random express and preemptable traffic with holds, every ADD_FRAG_SIZE, store-and-forward and
# cut-through, host RX back-pressure (dv/tests/preempt/vg_pre_test_mix.svh).
TESTS += preempt_mix_25g
preempt_mix_25g_TOP      = tb_vg_top
preempt_mix_25g_FILES    = $(PRE_TB_FILES)
preempt_mix_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_mix_25g_PLUSARGS = +TEST=preempt_mix_25g
preempt_mix_25g_SEEDS    = 1 2
preempt_mix_25g_COST     = 24
