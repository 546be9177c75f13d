# Top level, sensor-port wrapper: register map test (vg_test_apb_regs.svh).
TESTS += sensor_apb_regs
sensor_apb_regs_TOP      = tb_vg_top
sensor_apb_regs_FILES    = $(VG_TOP_TB_FILES)
sensor_apb_regs_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1 
sensor_apb_regs_PLUSARGS = +TEST=apb_regs 
sensor_apb_regs_SEEDS    = 1
sensor_apb_regs_COST     = 19
