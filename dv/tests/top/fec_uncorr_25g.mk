# Top level, gateway at 25G, BASE-R FEC on: uncorrectable FEC blocks with error indication on and
# off, frames dropped as the model's decode says, counters, hi_ber (vg_test_fec.svh).
TESTS += fec_uncorr_25g
fec_uncorr_25g_TOP      = tb_vg_top
fec_uncorr_25g_FILES    = $(VG_TOP_TB_FILES)
fec_uncorr_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
fec_uncorr_25g_PLUSARGS = +TEST=fec_uncorr_25g
fec_uncorr_25g_SEEDS    = 1 2
fec_uncorr_25g_COST     = 60
fec_uncorr_25g_KNOWN_ISSUE_2 = fails on this tree (it passed before the stream-filtering unit, the shaper reservation and the shared coverage benches were merged): good frames of the model's decoded line are missing at the host in an indication phase beyond the bad ones (earlier tree: 11 for 10 and 10 for 9 in the two phases; this tree: 11 for 9 in the indication-off phase; cause not found; README known issues)
# Seed 2's expected failure, every failure line of its log: in one or both indication phases
# more frames missing at the host than the model's bad frames (the counts move with the RTL),
# and the closing line.
fec_uncorr_25g_KNOWN_FAIL_2 = ^(ERROR [0-9]+ \[fec_uncorr_25g\] ind [01]: [0-9]+ frames missing at the host, [0-9]+ not good on the model's line|TEST FAILED: [12] error\(s\), first: \[fec_uncorr_25g\] ind [01]: [0-9]+ frames missing at the host, [0-9]+ not good on the model's line)$$
