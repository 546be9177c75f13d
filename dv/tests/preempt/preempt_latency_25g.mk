# Frame preemption, gateway at 25G through the loopback: express frame behind a 1518-octet
# preemptable frame at every word offset, at most 40 core cycles from eligibility to its first
# 66-bit block (dv/tests/preempt/vg_pre_test_latency.svh).
TESTS += preempt_latency_25g
preempt_latency_25g_TOP      = tb_vg_top
preempt_latency_25g_FILES    = $(PRE_TB_FILES)
preempt_latency_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_latency_25g_PLUSARGS = +TEST=preempt_latency_25g
preempt_latency_25g_SEEDS    = 1
