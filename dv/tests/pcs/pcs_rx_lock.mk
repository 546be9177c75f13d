# PCS receive block lock: every bit offset, 16 / 15 invalid headers per window, signal detect
# (dv/tests/pcs/tb_pcs_rx_lock.sv).
TESTS += pcs_rx_lock
pcs_rx_lock_TOP    = tb_pcs_rx_lock
pcs_rx_lock_FILES  = $(PCS_DV_FILES) -f rtl/pcs_rx/pcs_rx.f $(PCS_RX_SVA) dv/tests/pcs/tb_pcs_rx_lock.sv
pcs_rx_lock_ARGS   = $(PCS_DV_ARGS)
pcs_rx_lock_SEEDS  = 1 2 3
pcs_rx_lock_COST   = 2
