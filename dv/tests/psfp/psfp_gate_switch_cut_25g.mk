# Stream gates, gateway at 25G, link partner: list switches with ConfigChangeTime 1 to 100 ns
# after a cycle start at which the cycle time cuts the running list's last entry to 1 to 210 ns
# (the page's prefetch time 200 ns), all 8 gates at once and the last gate alone, lists of 8
# entries of 256 to 271 ns; each switch checked against the rule that it takes effect at its
# ConfigChangeTime, with no allowance for the prefetch time (PSG_STATUS read in turn and at a
# timed point against the model's timeline, PSG_OPER_* and the operational bank, frames in the
# new lists' entries; dv/tests/psfp/vg_psfp_test_gate_switch_cut.svh).
TESTS += psfp_gate_switch_cut_25g
psfp_gate_switch_cut_25g_TOP      = tb_vg_top
psfp_gate_switch_cut_25g_FILES    = $(PSFP_TB_FILES)
psfp_gate_switch_cut_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_gate_switch_cut_25g_PLUSARGS = +TEST=psfp_gate_switch_cut_25g
psfp_gate_switch_cut_25g_SEEDS    = 1
psfp_gate_switch_cut_25g_COST     = 106
