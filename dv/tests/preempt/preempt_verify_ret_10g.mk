# Frame preemption, gateway at 10G, a partner that never answers: three verify mPackets one
# verify time apart, then FAILED, after every link return and soft reset with MERGE_EN set
# (dv/tests/preempt/vg_pre_test_verify_ret.svh).
TESTS += preempt_verify_ret_10g
preempt_verify_ret_10g_TOP      = tb_vg_top
preempt_verify_ret_10g_FILES    = $(PRE_TB_FILES)
preempt_verify_ret_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_verify_ret_10g_PLUSARGS = +TEST=preempt_verify_ret_10g
preempt_verify_ret_10g_SEEDS    = 1 2
preempt_verify_ret_10g_COST     = 13
