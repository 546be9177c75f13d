# Stream filtering, gateway at 25G, link partner: a soft reset with a stream gate list running
# and a closed state set: list stopped, status, operational values and closed states cleared,
# the administrative state in effect (dv/tests/psfp/vg_psfp_test_gate_reset.svh).
TESTS += psfp_gate_reset_25g
psfp_gate_reset_25g_TOP      = tb_vg_top
psfp_gate_reset_25g_FILES    = $(PSFP_TB_FILES)
psfp_gate_reset_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_gate_reset_25g_PLUSARGS = +TEST=psfp_gate_reset_25g
psfp_gate_reset_25g_SEEDS    = 1 2
psfp_gate_reset_25g_COST     = 13
