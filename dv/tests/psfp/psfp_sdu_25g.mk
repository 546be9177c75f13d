# Stream filters, gateway at 25G, link partner: maximum SDU size at and around the limit,
# blocked-due-to-oversize (9216-octet frames too) and its clear, interrupt cause 23, the SDU check
# of a frame at a closed gate (dv/tests/psfp/vg_psfp_test_sdu.svh).
TESTS += psfp_sdu_25g
psfp_sdu_25g_TOP      = tb_vg_top
psfp_sdu_25g_FILES    = $(PSFP_TB_FILES)
psfp_sdu_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_sdu_25g_PLUSARGS = +TEST=psfp_sdu_25g
psfp_sdu_25g_SEEDS    = 1 2
psfp_sdu_25g_COST     = 20
