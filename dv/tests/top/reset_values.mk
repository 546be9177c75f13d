# Top level, gateway: every register with a reset value in the register map read after power-on
# from random initial state (vg_test_reset_values.svh).
TESTS += reset_values
reset_values_TOP      = tb_vg_top
reset_values_FILES    = $(VG_TOP_TB_FILES)
reset_values_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
reset_values_PLUSARGS = +TEST=reset_values
reset_values_SEEDS    = 1 2 3 4
reset_values_COST     = 2
