# Power, gateway at 25G: gating on idle for every unit at the reset hold (vg_pwr_test_gate.svh, IDLE).
TESTS += pwr_gate_idle_25g
pwr_gate_idle_25g_TOP          = tb_vg_top
pwr_gate_idle_25g_FILES        = $(PWR_TB_FILES)
pwr_gate_idle_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_gate_idle_25g_PLUSARGS     = +TEST=pwr_gate_idle_25g
pwr_gate_idle_25g_SEEDS        = 1 2
pwr_gate_idle_25g_COST = 3
