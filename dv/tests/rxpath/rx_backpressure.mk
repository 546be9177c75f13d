# RX path, gateway at 25G, link partner: host RX back-pressure until tail drop, per-class
# RXC_LIMIT (fixed, then random), tail drops exact per class, RX_DROP cause, survivors intact and in
# order (dv/tests/rxpath/vg_rxp_test_backpressure.svh).
TESTS += rx_backpressure
rx_backpressure_TOP      = tb_vg_top
rx_backpressure_FILES    = $(RXP_TB_FILES)
rx_backpressure_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_backpressure_PLUSARGS = +TEST=rx_backpressure
rx_backpressure_SEEDS    = 1 2
rx_backpressure_COST     = 32
