# Stream gates, gateway at 25G, link partner: list switches with ConfigChangeTime 0 to 20 ns
# after a cycle start of the running list and 1 to 20 ns before a cycle end, gate 0 with lists
# of 8 entries and gate 1 with lists of 16, entries of 256 to 271 ns, each PSG_CTRL request aimed
# at 0 to 12 ns after an entry start; PSG_STATUS read in turn and at timed points against the
# model's timeline, PSG_OPER_* and the operational bank after each switch, frames in the new
# lists' entries (dv/tests/psfp/vg_psfp_test_gate_switch.svh).
TESTS += psfp_gate_switch_early_25g
psfp_gate_switch_early_25g_TOP      = tb_vg_top
psfp_gate_switch_early_25g_FILES    = $(PSFP_TB_FILES)
psfp_gate_switch_early_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_gate_switch_early_25g_PLUSARGS = +TEST=psfp_gate_switch_early_25g
psfp_gate_switch_early_25g_SEEDS    = 1
psfp_gate_switch_early_25g_COST     = 65
