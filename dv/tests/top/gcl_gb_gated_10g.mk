# Top level, gateway at 10G: guard band of a frame that reaches the gated selector while its clock is stopped, swept in 9 ns steps around the latest start that fits (vg_test_gcl_gb_gated.svh).
TESTS += gcl_gb_gated_10g
gcl_gb_gated_10g_TOP      = tb_vg_top
gcl_gb_gated_10g_FILES    = $(VG_TOP_TB_FILES)
gcl_gb_gated_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
gcl_gb_gated_10g_PLUSARGS = +TEST=gcl_gb_gated_10g
gcl_gb_gated_10g_SEEDS    = 1
gcl_gb_gated_10g_COST     = 20
