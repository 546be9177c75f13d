# Top level, gateway: PTP clock steps of both signs with and without a borrow or carry, offsets
# and clock values at both ends of their ranges, against the PTP clock model (vg_test_ptp_step.svh).
TESTS += ptp_step_25g
ptp_step_25g_TOP      = tb_vg_top
ptp_step_25g_FILES    = $(VG_TOP_TB_FILES)
ptp_step_25g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
ptp_step_25g_PLUSARGS = +TEST=ptp_step_25g
ptp_step_25g_SEEDS    = 1
ptp_step_25g_COST     = 11
