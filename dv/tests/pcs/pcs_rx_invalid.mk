# PCS receive decoder on every invalid type field and on sync headers 00 and 11, 25G and 10G
# (dv/tests/pcs/tb_pcs_rx_invalid.sv).
TESTS += pcs_rx_invalid
pcs_rx_invalid_TOP    = tb_pcs_rx_invalid
pcs_rx_invalid_FILES  = $(PCS_DV_FILES) -f rtl/pcs_rx/pcs_rx.f $(PCS_RX_SVA) \
  dv/tests/pcs/tb_pcs_rx_invalid.sv
pcs_rx_invalid_ARGS   = $(PCS_DV_ARGS)
pcs_rx_invalid_SEEDS  = 1 2 3
pcs_rx_invalid_COST   = 1
