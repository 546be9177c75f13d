# Frame preemption, sensor port at 10G through the loopback: a suspended preemptable frame
# ended at a link failure (signal detect low, received local or remote fault) beside express
# frames of 200 and 1514 octets, with the host writing: one aborting word on the line,
# txmm_pre_abort, the rest discarded by the read context, every page returned
# (dv/tests/preempt/vg_pre_test_link_disc.svh).
TESTS += sensor_preempt_link_disc_10g
sensor_preempt_link_disc_10g_TOP      = tb_vg_top
sensor_preempt_link_disc_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_link_disc_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_link_disc_10g_PLUSARGS = +TEST=sensor_preempt_link_disc_10g
sensor_preempt_link_disc_10g_SEEDS    = 1 2 3
sensor_preempt_link_disc_10g_COST     = 12
