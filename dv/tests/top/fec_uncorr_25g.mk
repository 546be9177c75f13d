# Top level, gateway at 25G, BASE-R FEC on: uncorrectable FEC blocks with error indication on and
# off, frames dropped as the model's decode says, counters, hi_ber (vg_test_fec.svh).
TESTS += fec_uncorr_25g
fec_uncorr_25g_TOP      = tb_vg_top
fec_uncorr_25g_FILES    = $(VG_TOP_TB_FILES)
fec_uncorr_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
fec_uncorr_25g_PLUSARGS = +TEST=fec_uncorr_25g
fec_uncorr_25g_SEEDS    = 1 2
fec_uncorr_25g_COST     = 60
fec_uncorr_25g_KNOWN_ISSUE = seed 2 fails on this tree (it passed before the stream-filtering unit, the shaper reservation and the shared coverage benches were merged): in each indication phase one good frame of the model's decoded line more than the bad ones is missing at the host (11 of 10, 10 of 9; cause not found; README known issues)
