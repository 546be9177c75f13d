# Stream gates, gateway at 25G, link partner: list with open and close edges under back-to-back
# traffic, list switch at ConfigChangeTime (base time in the future, in the past, cycle time
# extension), closed-due-to-invalid-RX, interval octet limit and octets-exceeded, admin state;
# interrupt cause 24, counters (dv/tests/psfp/vg_psfp_test_gate.svh).
TESTS += psfp_gate_25g
psfp_gate_25g_TOP      = tb_vg_top
psfp_gate_25g_FILES    = $(PSFP_TB_FILES)
psfp_gate_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_gate_25g_PLUSARGS = +TEST=psfp_gate_25g
psfp_gate_25g_SEEDS    = 1
psfp_gate_25g_COST     = 85
