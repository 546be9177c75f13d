# Frame preemption, sensor port at 10G through the loopback (class 0 preemptable, class 1
# express): random link failures (signal detect, local and remote fault, lock loss and hi_ber
# by bit errors; RA_CTRL.FAULT_REACT 0 and 1) aimed before a cut, at the cut word, while a frame
# is suspended, while a continuation is on the line, at a resume and right after an end; frames
# ended by one aborting continuation, the frame after each end intact, every TX buffer page back
# and no underrun counted, verification restarted (dv/tests/preempt/vg_pre_test_link_rand.svh).
TESTS += sensor_preempt_link_rand_10g
sensor_preempt_link_rand_10g_TOP      = tb_vg_top
sensor_preempt_link_rand_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_link_rand_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_link_rand_10g_PLUSARGS = +TEST=sensor_preempt_link_rand_10g
sensor_preempt_link_rand_10g_SEEDS    = 1 2
sensor_preempt_link_rand_10g_COST     = 25
