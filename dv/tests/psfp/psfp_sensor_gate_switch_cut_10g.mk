# Stream gates, sensor port at 10G, link partner: the cut-entry switch sweep of
# psfp_gate_switch_cut_25g on the sensor's two gates (last entry cut to 1 to 60 ns, the page's
# prefetch time 47 ns; ConfigChangeTime 1 to 45 ns after that cycle start), both gates at once
# and gate 1 alone (dv/tests/psfp/vg_psfp_test_gate_switch_cut.svh).
TESTS += psfp_sensor_gate_switch_cut_10g
psfp_sensor_gate_switch_cut_10g_TOP      = tb_vg_top
psfp_sensor_gate_switch_cut_10g_FILES    = $(PSFP_TB_FILES)
psfp_sensor_gate_switch_cut_10g_ARGS     = $(PSFP_TB_ARGS) -GCFG=1
psfp_sensor_gate_switch_cut_10g_PLUSARGS = +TEST=psfp_sensor_gate_switch_cut_10g +SPEED_10G +MAX_PRINT=400
psfp_sensor_gate_switch_cut_10g_SEEDS    = 1
psfp_sensor_gate_switch_cut_10g_COST     = 22
psfp_sensor_gate_switch_cut_10g_KNOWN_ISSUE_1 = fails on this tree: after two cut entries (the last entry cut by the cycle time, entry 0 by a ConfigChangeTime less than the prefetch time after that cycle start) entry 0 of the new list takes effect late, the old one still read 11 to 32 ns after the ConfigChangeTime (psfp unit page, "Timing of the prefetch", its second limit; README known issues)
# Seed 1's expected failure, every failure line of its log: CONFIG_PENDING still set at most the
# page's prefetch time (47 ns) plus the read tolerance (11 ns) after a ConfigChangeTime, and a
# reading of entry 0 of the old list (CONFIG_PENDING set) where the model has entry 0 of the new
# one; and the closing line. +MAX_PRINT=400 prints every error line, so that each is matched (more
# errors print the limit's line, which the pattern does not match).
psfp_sensor_gate_switch_cut_10g_KNOWN_FAIL_1 = ^(ERROR [0-9]+ \[psfp_sensor_gate_switch_cut_10g\] d [0-9]+ gate [01]: (CONFIG_PENDING still set ([0-9]|[1-4][0-9]|5[0-8]) ns after ConfigChangeTime [0-9]+ \(PSG_STATUS 0x00f[0-9a-f]{5}\)|PSG_STATUS 0x00f[0-9a-f]{5} at [0-9]+ ns \(entry 0 state [01] ipv [01]/[0-7]\); model: \[entry 0 state [01] ipv [01]/[0-7] [0-9]+\.\.[0-9]+\))|TEST FAILED: [0-9]+ error\(s\), first: \[psfp_sensor_gate_switch_cut_10g\] d [0-9]+ gate [01]: (CONFIG_PENDING still set|PSG_STATUS 0x00f).*)$$
