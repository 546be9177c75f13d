# Power, gateway at 25G: random gate masks, holds, traffic, accesses and idle gaps (vg_pwr_test_gate.svh, RANDOM).
TESTS += pwr_gate_random_25g
pwr_gate_random_25g_TOP          = tb_vg_top
pwr_gate_random_25g_FILES        = $(PWR_TB_FILES)
pwr_gate_random_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_gate_random_25g_PLUSARGS     = +TEST=pwr_gate_random_25g
pwr_gate_random_25g_SEEDS        = 1 2
pwr_gate_random_25g_COST = 6
