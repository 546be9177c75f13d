# Frame preemption, gateway at 25G through the loopback: the link-failure end test of
# sensor_preempt_link_disc_10g, one preemptable and one express class drawn per seed
# (dv/tests/preempt/vg_pre_test_link_disc.svh).
TESTS += preempt_link_disc_25g
preempt_link_disc_25g_TOP      = tb_vg_top
preempt_link_disc_25g_FILES    = $(PRE_TB_FILES)
preempt_link_disc_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_link_disc_25g_PLUSARGS = +TEST=preempt_link_disc_25g
preempt_link_disc_25g_SEEDS    = 1 2 3
preempt_link_disc_25g_COST     = 12
