# Power, gateway at 25G: every deny case and the quiesce interrupt causes (vg_pwr_test_quiesce.svh, DENY).
TESTS += pwr_quiesce_deny_25g
pwr_quiesce_deny_25g_TOP          = tb_vg_top
pwr_quiesce_deny_25g_FILES        = $(PWR_TB_FILES)
pwr_quiesce_deny_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_quiesce_deny_25g_PLUSARGS     = +TEST=pwr_quiesce_deny_25g
pwr_quiesce_deny_25g_SEEDS        = 1
pwr_quiesce_deny_25g_COST = 2
