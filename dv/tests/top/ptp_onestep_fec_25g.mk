# Top level, gateway at 25G, BASE-R FEC on: one-step timestamps at every FEC block position
# against the SerDes and PTP clock models (vg_test_ptp_1s_fec.svh).
TESTS += ptp_onestep_fec_25g
ptp_onestep_fec_25g_TOP      = tb_vg_top
ptp_onestep_fec_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_onestep_fec_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_onestep_fec_25g_PLUSARGS = +TEST=ptp_onestep_fec_25g
ptp_onestep_fec_25g_SEEDS    = 1
ptp_onestep_fec_25g_COST     = 23
