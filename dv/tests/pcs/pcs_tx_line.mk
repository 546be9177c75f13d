# PCS transmit PMA side at 25G: throughput, idle insertion, scrambler continuity, underflow,
# test pattern (dv/tests/pcs/tb_pcs_tx_line.sv).
TESTS += pcs_tx_line
pcs_tx_line_TOP    = tb_pcs_tx_line
pcs_tx_line_FILES  = $(PCS_DV_FILES) -f rtl/pcs_tx/pcs_tx.f $(PCS_TX_SVA) dv/tests/pcs/tb_pcs_tx_line.sv
pcs_tx_line_ARGS   = $(PCS_DV_ARGS)
pcs_tx_line_SEEDS  = 1 2 3
pcs_tx_line_COST   = 4
