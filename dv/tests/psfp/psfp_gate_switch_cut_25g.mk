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
psfp_gate_switch_cut_25g_PLUSARGS = +TEST=psfp_gate_switch_cut_25g +MAX_PRINT=400
psfp_gate_switch_cut_25g_SEEDS    = 1
psfp_gate_switch_cut_25g_COST     = 106
psfp_gate_switch_cut_25g_KNOWN_ISSUE_1 = fails on this tree: after two cut entries (the last entry cut by the cycle time, entry 0 by a ConfigChangeTime less than the prefetch time after that cycle start) entry 0 of the new list takes effect late, the last gate about 175 to 200 ns with all 8 gates switching at once (psfp unit page, "Timing of the prefetch", its second limit; README known issues)
# Seed 1's expected failure, every failure line of its log: CONFIG_PENDING still set at most the
# page's prefetch time (200 ns) plus the read tolerance (11 ns) after a ConfigChangeTime, and a
# reading of entry 0 of the old list (CONFIG_PENDING set) where the model has entry 0 of the new
# one; and the closing line. +MAX_PRINT=400 prints every error line, so that each is matched (more
# errors print the limit's line, which the pattern does not match).
psfp_gate_switch_cut_25g_KNOWN_FAIL_1 = ^(ERROR [0-9]+ \[psfp_gate_switch_cut_25g\] d [0-9]+ gate [0-7]: (CONFIG_PENDING still set ([0-9]{1,2}|1[0-9]{2}|20[0-9]|21[01]) ns after ConfigChangeTime [0-9]+ \(PSG_STATUS 0x00f[0-9a-f]{5}\)|PSG_STATUS 0x00f[0-9a-f]{5} at [0-9]+ ns \(entry 0 state [01] ipv [01]/[0-7]\); model: \[entry 0 state [01] ipv [01]/[0-7] [0-9]+\.\.[0-9]+\))|TEST FAILED: [0-9]+ error\(s\), first: \[psfp_gate_switch_cut_25g\] d [0-9]+ gate [0-7]: (CONFIG_PENDING still set|PSG_STATUS 0x00f).*)$$
