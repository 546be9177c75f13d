# Frame preemption through the loopback, sensor port at 10G (class 0 preemptable, class 1 express):
# random express and preemptable traffic with holds, every ADD_FRAG_SIZE, store-and-forward and
# cut-through, host RX back-pressure (dv/tests/preempt/vg_pre_test_mix.svh).
TESTS += sensor_preempt_10g
sensor_preempt_10g_TOP      = tb_vg_top
sensor_preempt_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_10g_PLUSARGS = +TEST=sensor_preempt_10g
sensor_preempt_10g_SEEDS    = 1 2
sensor_preempt_10g_COST     = 40
