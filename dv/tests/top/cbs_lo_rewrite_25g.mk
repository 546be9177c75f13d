# Top level, gateway at 25G: loCredit rewritten below a frozen credit while the gate is closed, the clamp to -loCredit at the opening against the model, shaper checker on (vg_test_cbs_lo_rewrite.svh).
TESTS += cbs_lo_rewrite_25g
cbs_lo_rewrite_25g_TOP      = tb_vg_top
cbs_lo_rewrite_25g_FILES    = $(VG_TOP_TB_FILES)
cbs_lo_rewrite_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
cbs_lo_rewrite_25g_PLUSARGS = +TEST=cbs_lo_rewrite_25g
cbs_lo_rewrite_25g_SEEDS    = 1
cbs_lo_rewrite_25g_COST     = 9
