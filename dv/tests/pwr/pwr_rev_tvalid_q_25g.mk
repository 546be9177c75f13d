# Power, gateway at 25G: host TVALID while quiesced is no wake, no beat, every gate closed; frame
# sent after release (vg_pwr_test_rev_tvalid_q.svh).
TESTS += pwr_rev_tvalid_q_25g
pwr_rev_tvalid_q_25g_TOP          = tb_vg_top
pwr_rev_tvalid_q_25g_FILES        = $(PWR_REV_TB_FILES)
pwr_rev_tvalid_q_25g_ARGS         = $(PWR_REV_TB_ARGS) -GCFG=0
pwr_rev_tvalid_q_25g_PLUSARGS     = +TEST=pwr_rev_tvalid_q_25g
pwr_rev_tvalid_q_25g_SEEDS        = 1 2
pwr_rev_tvalid_q_25g_COST         = 20
