# Top level, gateway at 10G: one-step timestamps as the first PTP frame after power-on, soft
# reset and each external datapath reset, against the SerDes and PTP clock models
# (vg_test_ptp_1s_reset.svh).
TESTS += ptp_onestep_reset_10g
ptp_onestep_reset_10g_TOP      = tb_vg_top
ptp_onestep_reset_10g_FILES    = $(VG_TOP_TB_FILES)
ptp_onestep_reset_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_onestep_reset_10g_PLUSARGS = +TEST=ptp_onestep_reset_10g
ptp_onestep_reset_10g_SEEDS    = 1 2
ptp_onestep_reset_10g_COST     = 14
