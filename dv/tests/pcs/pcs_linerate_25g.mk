# PCS transmit into receive at 25G: one block per block slot through the encoder and the
# decoder, no loss, descrambler across idle insertion (dv/tests/pcs/tb_pcs_linerate_25g.sv).
TESTS += pcs_linerate_25g
pcs_linerate_25g_TOP    = tb_pcs_linerate_25g
pcs_linerate_25g_FILES  = $(PCS_DV_FILES) -f rtl/pcs_tx/pcs_tx.f -f rtl/pcs_rx/pcs_rx.f \
  $(PCS_TX_SVA) $(PCS_RX_SVA) dv/tests/pcs/tb_pcs_linerate_25g.sv
pcs_linerate_25g_ARGS   = $(PCS_DV_ARGS)
pcs_linerate_25g_SEEDS  = 1 2 3
pcs_linerate_25g_COST   = 4
