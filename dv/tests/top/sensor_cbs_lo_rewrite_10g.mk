# Top level, sensor-port wrapper at 10G: loCredit rewritten below a frozen credit while the gate is closed, the clamp to -loCredit at the opening against the model, shaper checker on (vg_test_cbs_lo_rewrite.svh).
TESTS += sensor_cbs_lo_rewrite_10g
sensor_cbs_lo_rewrite_10g_TOP      = tb_vg_top
sensor_cbs_lo_rewrite_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_cbs_lo_rewrite_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_cbs_lo_rewrite_10g_PLUSARGS = +TEST=cbs_lo_rewrite_10g
sensor_cbs_lo_rewrite_10g_SEEDS    = 1
sensor_cbs_lo_rewrite_10g_COST     = 6
