# TX path, gateway at 25G: cut-through express latency, first beat to start block, at most 32 core
# cycles (vg_test_tx_ct_latency.svh).
TESTS += tx_ct_latency
tx_ct_latency_TOP      = tb_vg_txpath
tx_ct_latency_FILES    = $(VG_TXP_TB_FILES)
tx_ct_latency_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_ct_latency_PLUSARGS = +TEST=tx_ct_latency 
tx_ct_latency_SEEDS    = 1 2 3
tx_ct_latency_COST     = 11
