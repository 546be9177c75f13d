// Binds the merge control checker (vg_if_mmctl_sva) and the MAC control frame source checker
// (vg_if_fcsrc_sva) into vg_tsn_mac, where the merge control signals, the read-context
// streams, the grants, the control frame source and the mPacket stream are all wires of the
// top level (doc/interfaces.rst names). Compile with the RTL, the two checkers and
// -Irtl/include.
// A connection to a name that the bound unit lacks is an error, not an implicit net.
`default_nettype none
bind vg_tsn_mac vg_if_mmctl_sva u_if_mmctl_sva (
  .clk           (clk_core),
  .rst_n         (dp_rst_core_n),
  .hold_req      (tsel_hold_req),
  .preempt_active(txmm_preempt_active),
  .hold_active   (txmm_hold_active),
  .verify_rx     (rxm_verify_rx),
  .respond_rx    (rxm_respond_rx),
  .exp_done      (txmm_exp_done),
  .pre_done      (txmm_pre_done),
  .exp_ret       (txmm_exp_ret),
  .pre_ret       (txmm_pre_ret),
  .exp_grant     (tsel_exp_grant),
  .pre_grant     (tsel_pre_grant),
  .exp_valid     (txq_exp_valid),
  .exp_ready     (txmm_exp_ready),
  .exp_eof       (txq_exp_eof),
  .exp_drop      (txmm_exp_drop),
  .pre_valid     (txq_pre_valid),
  .pre_ready     (txmm_pre_ready),
  .pre_eof       (txq_pre_eof),
  .pre_drop      (txmm_pre_drop),
  .pre_abort     (txmm_pre_abort),
  .mp_valid      (txmm_valid),
  .mp_ready      (txfr_ready),
  .mp_sop        (txmm_sop),
  .mp_eop        (txmm_eop),
  .mp_smd        (txmm_smd),
  .mp_cont       (txmm_cont),
  .mp_pmac       (txmm_pmac),
  .mp_final      (txmm_final)
);

bind vg_tsn_mac vg_if_fcsrc_sva u_if_fcsrc_sva (
  .clk     (clk_core),
  .rst_n   (dp_rst_core_n),
  .valid   (txfr_fc_valid),
  .ready   (txmm_fc_ready),
  .data    (txfr_fc_data),
  .nbytes  (txfr_fc_nbytes),
  .sof     (txfr_fc_sof),
  .eof     (txfr_fc_eof),
  .mp_valid(txmm_valid),
  .mp_ready(txfr_ready),
  .mp_sop  (txmm_sop),
  .mp_eop  (txmm_eop),
  .mp_smd  (txmm_smd),
  .mp_cont (txmm_cont),
  .mp_pmac (txmm_pmac),
  .mp_final(txmm_final),
  .mp_fc   (txmm_fc)
);
`default_nettype wire
