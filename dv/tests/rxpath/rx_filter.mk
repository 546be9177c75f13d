# RX path, gateway at 25G, link partner: every address-filter outcome, VLAN class map, untagged
# default class, match kind and VLAN status, TDEST, RX_FILTER_DROPS; Scapy VLAN set
# (dv/tests/rxpath/vg_rxp_test_filter.svh).
TESTS += rx_filter
rx_filter_TOP      = tb_vg_top
rx_filter_FILES    = $(RXP_TB_FILES)
rx_filter_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_filter_PLUSARGS = +TEST=rx_filter
rx_filter_SEEDS    = 1 2 3
rx_filter_COST     = 16
