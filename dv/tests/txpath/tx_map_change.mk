# TX path, gateway at 25G: TSEL_PMAC_MAP rewritten under traffic of both MACs, grant mask, order
# across a map change (vg_test_tx_map_change.svh).
TESTS += tx_map_change
tx_map_change_TOP      = tb_vg_txpath
tx_map_change_FILES    = $(VG_TXP_TB_FILES)
tx_map_change_ARGS     = $(VG_TXP_TB_ARGS) -GCFG=0
tx_map_change_PLUSARGS = +TEST=tx_map_change +TSEL_SVA_STATS +TSEL_SVA_REQUIRE
tx_map_change_SEEDS    = 1 2 3
tx_map_change_COST     = 27
