# Frame preemption, gateway at 10G through the loopback: the link-failure end test of
# sensor_preempt_link_disc_10g, one preemptable and one express class drawn per seed
# (dv/tests/preempt/vg_pre_test_link_disc.svh).
TESTS += preempt_link_disc_10g
preempt_link_disc_10g_TOP      = tb_vg_top
preempt_link_disc_10g_FILES    = $(PRE_TB_FILES)
preempt_link_disc_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_link_disc_10g_PLUSARGS = +TEST=preempt_link_disc_10g
preempt_link_disc_10g_SEEDS    = 1 2 3
preempt_link_disc_10g_COST     = 12
