# Top level, sensor port at 10G: the one-step correctionField and originTimestamp updates of
# ptp_onestep_10g on the Scapy PTP frame sets, FCS by zlib, in the smallest configuration
# (vg_test_ptp_onestep.svh).
TESTS += sensor_ptp_onestep_10g
sensor_ptp_onestep_10g_TOP      = tb_vg_top
sensor_ptp_onestep_10g_FILES    = $(VG_TOP_TB_FILES)
sensor_ptp_onestep_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=1
sensor_ptp_onestep_10g_PLUSARGS = +TEST=ptp_onestep_10g
sensor_ptp_onestep_10g_SEEDS    = 1
sensor_ptp_onestep_10g_COST     = 5
