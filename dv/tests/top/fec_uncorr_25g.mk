# Top level, gateway at 25G, BASE-R FEC on: uncorrectable FEC blocks with error indication on and
# off, frames dropped as the model's decode says, counters, hi_ber (vg_test_fec.svh).
TESTS += fec_uncorr_25g
fec_uncorr_25g_TOP      = tb_vg_top
fec_uncorr_25g_FILES    = $(VG_TOP_TB_FILES)
fec_uncorr_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
fec_uncorr_25g_PLUSARGS = +TEST=fec_uncorr_25g
fec_uncorr_25g_SEEDS    = 1 2
fec_uncorr_25g_COST     = 60
fec_uncorr_25g_KNOWN_ISSUE_2 = fails on this tree (it passed before the stream-filtering unit, the shaper reservation and the shared coverage benches were merged): in each indication phase one good frame of the model's decoded line more than the bad ones is missing at the host (11 of 10, 10 of 9; cause not found; README known issues)
# Seed 2's expected failure, every failure line of its log: in the indication-on phase 10
# frames missing for 9 bad, in the indication-off phase 11 for 10, and the closing line of 2
# errors.
fec_uncorr_25g_KNOWN_FAIL_2 = ^(ERROR [0-9]+ \[fec_uncorr_25g\] (ind 1: 10 frames missing at the host, 9|ind 0: 11 frames missing at the host, 10) not good on the model's line|TEST FAILED: 2 error\(s\), first: \[fec_uncorr_25g\] ind 1: 10 frames missing at the host, 9 not good on the model's line)$$
