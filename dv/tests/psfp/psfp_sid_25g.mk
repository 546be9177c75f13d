# Stream filtering, gateway at 25G, link partner: both IEEE 802.1CB identification kinds, the
# tagged, priority and all modes, lowest entry, filter handle and priority wildcards, frames of no
# stream, directed and random tables over the Scapy stream frame set; host frames and per-filter
# counters against the model (dv/tests/psfp/vg_psfp_test_sid.svh).
TESTS += psfp_sid_25g
psfp_sid_25g_TOP      = tb_vg_top
psfp_sid_25g_FILES    = $(PSFP_TB_FILES)
psfp_sid_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_sid_25g_PLUSARGS = +TEST=psfp_sid_25g
psfp_sid_25g_SEEDS    = 1 2
psfp_sid_25g_COST     = 50
