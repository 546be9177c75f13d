# Top level, gateway at 25G: guard band of a frame that reaches the gated selector while its clock is stopped, swept in 9 ns steps around the latest start that fits (vg_test_gcl_gb_gated.svh).
TESTS += gcl_gb_gated_25g
gcl_gb_gated_25g_TOP      = tb_vg_top
gcl_gb_gated_25g_FILES    = $(VG_TOP_TB_FILES)
gcl_gb_gated_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_gb_gated_25g_PLUSARGS = +TEST=gcl_gb_gated_25g
gcl_gb_gated_25g_SEEDS    = 1
gcl_gb_gated_25g_COST     = 25
