# RX path, gateway at 25G: MAC_CTRL.SOFT_RST while the host RX stream presents a frame with TREADY
# low and while a frame is partly transferred, and rst_host_n alone in the middle of a frame: TVALID
# low while the reset is held, the cut frame dropped by the host and not counted, nothing from
# before the reset afterwards, then whole frames intact (RX classifier microarchitecture, "Reset";
# dv/tests/rxpath/vg_rxp_test_soft_reset_host.svh).
TESTS += rx_soft_reset_host
rx_soft_reset_host_TOP      = tb_vg_top
rx_soft_reset_host_FILES    = $(RXP_TB_FILES)
rx_soft_reset_host_ARGS     = $(RXP_TB_ARGS) -GCFG=0
rx_soft_reset_host_PLUSARGS = +TEST=rx_soft_reset_host
rx_soft_reset_host_SEEDS    = 1 2
rx_soft_reset_host_COST     = 6
