# PCS receive BER monitor: thresholds and timers from the registers, 25G and 10G
# (dv/tests/pcs/tb_pcs_rx_ber.sv).
TESTS += pcs_rx_ber
pcs_rx_ber_TOP    = tb_pcs_rx_ber
pcs_rx_ber_FILES  = $(PCS_DV_FILES) -f rtl/pcs_rx/pcs_rx.f $(PCS_RX_SVA) dv/tests/pcs/tb_pcs_rx_ber.sv
pcs_rx_ber_ARGS   = $(PCS_DV_ARGS)
pcs_rx_ber_SEEDS  = 1 2 3
pcs_rx_ber_COST   = 2
