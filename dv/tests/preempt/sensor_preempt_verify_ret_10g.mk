# Frame preemption, sensor-port wrapper at 10G: the verify count and spacing after link returns
# and soft resets of preempt_verify_ret_10g (dv/tests/preempt/vg_pre_test_verify_ret.svh).
TESTS += sensor_preempt_verify_ret_10g
sensor_preempt_verify_ret_10g_TOP      = tb_vg_top
sensor_preempt_verify_ret_10g_FILES    = $(PRE_TB_FILES)
sensor_preempt_verify_ret_10g_ARGS     = $(PRE_TB_ARGS) -GCFG=1
sensor_preempt_verify_ret_10g_PLUSARGS = +TEST=preempt_verify_ret_10g
sensor_preempt_verify_ret_10g_SEEDS    = 1 2
sensor_preempt_verify_ret_10g_COST     = 12
