# Top level, sensor-port wrapper: random initial state and reset (vg_test_reset_init.svh).
TESTS += sensor_reset_random_init
sensor_reset_random_init_TOP      = tb_vg_top
sensor_reset_random_init_FILES    = $(VG_TOP_TB_FILES)
sensor_reset_random_init_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1 
sensor_reset_random_init_PLUSARGS = +TEST=reset_random_init 
sensor_reset_random_init_SEEDS    = 1
sensor_reset_random_init_COST     = 3
