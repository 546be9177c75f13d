# Frame preemption, gateway at 25G through the loopback (classes 0 to 3 preemptable, 4 to 7
# express, jumbo preemptable frames up to 9216 octets): the random link failures of
# sensor_preempt_link_rand_10g (dv/tests/preempt/vg_pre_test_link_rand.svh).
TESTS += preempt_link_rand_25g
preempt_link_rand_25g_TOP      = tb_vg_top
preempt_link_rand_25g_FILES    = $(PRE_TB_FILES)
preempt_link_rand_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_link_rand_25g_PLUSARGS = +TEST=preempt_link_rand_25g
preempt_link_rand_25g_SEEDS    = 1 2
preempt_link_rand_25g_COST     = 29
