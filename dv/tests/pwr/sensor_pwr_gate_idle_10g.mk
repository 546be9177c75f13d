# Power, sensor port at 10G: gating on idle for every unit at the reset hold (vg_pwr_test_gate.svh, IDLE).
TESTS += sensor_pwr_gate_idle_10g
sensor_pwr_gate_idle_10g_TOP          = tb_vg_top
sensor_pwr_gate_idle_10g_FILES        = $(PWR_TB_FILES)
sensor_pwr_gate_idle_10g_ARGS         = $(PWR_TB_ARGS) -GCFG=1
sensor_pwr_gate_idle_10g_PLUSARGS     = +TEST=pwr_gate_idle_10g
sensor_pwr_gate_idle_10g_SEEDS        = 1
sensor_pwr_gate_idle_10g_COST = 3
