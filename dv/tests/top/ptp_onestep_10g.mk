# Top level, gateway at 10G: one-step correctionField update on the Scapy PTP frame sets, FCS by zlib (vg_test_ptp_onestep.svh).
TESTS += ptp_onestep_10g
ptp_onestep_10g_TOP      = tb_vg_top
ptp_onestep_10g_FILES    = $(VG_TOP_TB_FILES)
ptp_onestep_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_onestep_10g_PLUSARGS = +TEST=ptp_onestep_10g
ptp_onestep_10g_SEEDS    = 1
ptp_onestep_10g_COST     = 5
