# Power, gateway at 25G: PWR_WAKE write and partner /S/ swept against the quiesce request rise, no
# wake lost (vg_pwr_test_rev_wake_sweep.svh).
TESTS += pwr_rev_wake_sweep_25g
pwr_rev_wake_sweep_25g_TOP          = tb_vg_top
pwr_rev_wake_sweep_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_wake_sweep_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_wake_sweep_25g_PLUSARGS     = +TEST=pwr_rev_wake_sweep_25g
pwr_rev_wake_sweep_25g_SEEDS        = 1 2
pwr_rev_wake_sweep_25g_COST         = 20
