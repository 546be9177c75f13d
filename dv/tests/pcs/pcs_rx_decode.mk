# PCS receive decoder with corrupted blocks on the line, 25G and 10G
# (dv/tests/pcs/tb_pcs_rx_decode.sv).
TESTS += pcs_rx_decode
pcs_rx_decode_TOP    = tb_pcs_rx_decode
pcs_rx_decode_FILES  = $(PCS_DV_FILES) -f rtl/pcs_rx/pcs_rx.f $(PCS_RX_SVA) dv/tests/pcs/tb_pcs_rx_decode.sv
pcs_rx_decode_ARGS   = $(PCS_DV_ARGS)
pcs_rx_decode_SEEDS  = 1 2 3
pcs_rx_decode_COST   = 2
