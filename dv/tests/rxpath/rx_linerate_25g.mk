# RX path, gateway at 25G, link partner: back-to-back 64..9216-octet frames with the minimum
# average IPG (DIC), all classes, every address-filter outcome (unicast hit and miss, hash hit and
# miss, broadcast, promiscuous) with 802.1Q, 802.1ad outer and untagged frames, TREADY high: no
# drop, every frame intact; RX alone, then TX at full line rate at the same time (checked on the
# PMA TX side), with and without PROMISC; METRIC rx_linerate_util is frames delivered over frames
# offered with TX and RX at once (dv/tests/rxpath/vg_rxp_test_linerate.svh).
TESTS += rx_linerate_25g
rx_linerate_25g_TOP      = tb_vg_top
rx_linerate_25g_FILES    = $(RXP_TB_FILES)
rx_linerate_25g_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_linerate_25g_PLUSARGS = +TEST=rx_linerate_25g
rx_linerate_25g_SEEDS    = 1
rx_linerate_25g_COST     = 88
