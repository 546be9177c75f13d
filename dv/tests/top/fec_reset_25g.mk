# Top level, gateway at 25G, BASE-R FEC on: soft reset under traffic and bursts, FEC counters
# cleared, recovery (vg_test_fec.svh).
TESTS += fec_reset_25g
fec_reset_25g_TOP      = tb_vg_top
fec_reset_25g_FILES    = $(VG_TOP_TB_FILES)
fec_reset_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
fec_reset_25g_PLUSARGS = +TEST=fec_reset_25g
fec_reset_25g_SEEDS    = 1 2
fec_reset_25g_COST     = 40
fec_reset_25g_KNOWN_ISSUE = seed 2 fails on this tree (it passed before the stream-filtering unit, the shaper reservation and the shared coverage benches were merged): after the soft reset under FEC bursts the host receives a 176-octet frame with a bad FCS that matches no sent frame, in place of a 64-octet frame (data corruption in the RX path, cause not found; README known issues)
