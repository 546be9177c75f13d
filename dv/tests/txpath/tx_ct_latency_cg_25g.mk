# TX path, gateway at 25G: cut-through express latency with clock gating on as vg_init sets it,
# single frames into an idle port with every gate closed, at most 32 core cycles
# (vg_test_tx_ct_latency_cg.svh).
TESTS += tx_ct_latency_cg_25g
tx_ct_latency_cg_25g_TOP      = tb_vg_txpath
tx_ct_latency_cg_25g_FILES    = $(VG_TXP_TB_FILES)
tx_ct_latency_cg_25g_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_ct_latency_cg_25g_PLUSARGS = +TEST=tx_ct_latency_cg_25g
tx_ct_latency_cg_25g_SEEDS    = 1
tx_ct_latency_cg_25g_COST     = 9
