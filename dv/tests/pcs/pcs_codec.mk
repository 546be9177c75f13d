# PCS encoder and decoder in loopback at 25G and 10G (dv/tests/pcs/tb_pcs_codec.sv).
TESTS += pcs_codec
pcs_codec_TOP    = tb_pcs_codec
pcs_codec_FILES  = $(PCS_DV_FILES) -f rtl/pcs_tx/pcs_tx.f -f rtl/pcs_rx/pcs_rx.f \
  $(PCS_TX_SVA) $(PCS_RX_SVA) dv/tests/pcs/tb_pcs_codec.sv
pcs_codec_ARGS   = $(PCS_DV_ARGS)
pcs_codec_SEEDS  = 1 2 3
pcs_codec_COST   = 1
