# Flow control, gateway at 25G: PFC pauses of 0x55 / 0xF0 one a microsecond on a backlog of short frames of every class, then with clock gating and pauses of every class, the grant interface checker on (vg_fc_test_grant_ret.svh).
TESTS += fc_grant_ret_25g
fc_grant_ret_25g_TOP      = tb_vg_top
fc_grant_ret_25g_FILES    = $(FC_TB_FILES)
fc_grant_ret_25g_ARGS     = $(FC_TB_ARGS) -GCFG=0
fc_grant_ret_25g_PLUSARGS = +TEST=fc_grant_ret_25g
fc_grant_ret_25g_SEEDS    = 1 2 3
fc_grant_ret_25g_COST     = 22
