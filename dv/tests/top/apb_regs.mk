# Top level, gateway: every register of the map, undefined addresses, PSTRB, lock (dv/tests/top/vg_test_apb_regs.svh).
TESTS += apb_regs
apb_regs_TOP      = tb_vg_top
apb_regs_FILES    = $(VG_TOP_TB_FILES)
apb_regs_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0 
apb_regs_PLUSARGS = +TEST=apb_regs 
apb_regs_SEEDS    = 1
apb_regs_COST     = 28
