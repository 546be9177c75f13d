# Top level, gateway at 10G, BASE-R FEC on: one-step timestamps at every FEC block position
# against the SerDes and PTP clock models (vg_test_ptp_1s_fec.svh).
TESTS += ptp_onestep_fec_10g
ptp_onestep_fec_10g_TOP      = tb_vg_top
ptp_onestep_fec_10g_FILES    = $(VG_TOP_TB_FILES)
ptp_onestep_fec_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_onestep_fec_10g_PLUSARGS = +TEST=ptp_onestep_fec_10g
ptp_onestep_fec_10g_SEEDS    = 1
ptp_onestep_fec_10g_COST     = 30
