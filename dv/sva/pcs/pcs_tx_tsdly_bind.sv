// Binds the TX timestamp record checker to the record presentation of pcs_tx (its ports only).
bind vg_pcs_tx_tsdly vg_pcs_tx_tsdly_sva u_vg_pcs_tx_tsdly_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .mk_gray  (mk_gray),
  .rec_valid(rec_valid),
  .rec      (rec),
  .ts_valid (ts_valid)
);
