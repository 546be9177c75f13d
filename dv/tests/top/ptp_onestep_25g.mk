# Top level, gateway at 25G: one-step correctionField update on the Scapy PTP frame sets, FCS by zlib (vg_test_ptp_onestep.svh).
TESTS += ptp_onestep_25g
ptp_onestep_25g_TOP      = tb_vg_top
ptp_onestep_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_onestep_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_onestep_25g_PLUSARGS = +TEST=ptp_onestep_25g
ptp_onestep_25g_SEEDS    = 1 2
ptp_onestep_25g_COST     = 4
