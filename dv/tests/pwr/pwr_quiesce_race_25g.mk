# Power, gateway at 25G: quiesce racing with PFC pause, mid-frame traffic and wake events (vg_pwr_test_quiesce.svh, RACE).
TESTS += pwr_quiesce_race_25g
pwr_quiesce_race_25g_TOP          = tb_vg_top
pwr_quiesce_race_25g_FILES        = $(PWR_TB_FILES)
pwr_quiesce_race_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_quiesce_race_25g_PLUSARGS     = +TEST=pwr_quiesce_race_25g
pwr_quiesce_race_25g_SEEDS        = 1
pwr_quiesce_race_25g_COST = 4
