# Top level, gateway: random initial state, reset, outputs idle, reset values, reset under traffic (vg_test_reset_init.svh).
TESTS += reset_random_init
reset_random_init_TOP      = tb_vg_top
reset_random_init_FILES    = $(VG_TOP_TB_FILES)
reset_random_init_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
reset_random_init_PLUSARGS = +TEST=reset_random_init 
reset_random_init_SEEDS    = 1 2
reset_random_init_COST     = 4
