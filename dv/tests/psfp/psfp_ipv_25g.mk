# Stream gates, gateway at 25G, link partner: the IPV of the gate's entry as the RX queue class
# (host TDEST through RXC_PCP_MAP), every IPV of a list, admin IPV
# (dv/tests/psfp/vg_psfp_test_ipv.svh).
TESTS += psfp_ipv_25g
psfp_ipv_25g_TOP      = tb_vg_top
psfp_ipv_25g_FILES    = $(PSFP_TB_FILES)
psfp_ipv_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_ipv_25g_PLUSARGS = +TEST=psfp_ipv_25g
psfp_ipv_25g_SEEDS    = 1
psfp_ipv_25g_COST     = 45
