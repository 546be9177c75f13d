# RX rate adapter at +-100 ppm, 25G and 10G (dv/tests/pcs/tb_rxra_ppm.sv).
TESTS += rxra_ppm
rxra_ppm_TOP    = tb_rxra_ppm
rxra_ppm_FILES  = $(PCS_DV_FILES) -f rtl/rxra/rxra.f $(RXRA_SVA) dv/tests/pcs/tb_rxra_ppm.sv
rxra_ppm_ARGS   = $(PCS_DV_ARGS)
rxra_ppm_SEEDS  = 1 2 3
rxra_ppm_COST   = 23
