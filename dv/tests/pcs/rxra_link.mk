# RX rate adapter: link bit through the FIFO and the FIFO level during losses of the link,
# 25G and 10G at +-100 ppm (dv/tests/pcs/tb_rxra_link.sv).
TESTS += rxra_link
rxra_link_TOP    = tb_rxra_link
rxra_link_FILES  = $(PCS_DV_FILES) -f rtl/rxra/rxra.f $(RXRA_SVA) dv/tests/pcs/tb_rxra_link.sv
rxra_link_ARGS   = $(PCS_DV_ARGS)
rxra_link_SEEDS  = 1 2
rxra_link_COST   = 22
# The same bench with a loss of the link in the middle of a frame of 150000 words.
TESTS += rxra_link_long_loss
rxra_link_long_loss_TOP      = tb_rxra_link
rxra_link_long_loss_FILES    = $(rxra_link_FILES)
rxra_link_long_loss_ARGS     = $(PCS_DV_ARGS)
rxra_link_long_loss_PLUSARGS = +NDOWN_FRAME=150000
rxra_link_long_loss_SEEDS    = 1
rxra_link_long_loss_COST     = 34
