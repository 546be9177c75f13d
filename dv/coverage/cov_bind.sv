// Binds the corner-case cover properties (dv/coverage/vg_cov_corner.sv) into vg_tsn_mac, on the
// signals of the units that each corner case names (merge, selector, rate adapter, RX MAC merge
// stage, power unit). Compiled in every build of vg_tsn_mac from VG_TOP_TB_FILES
// (dv/tests/top/top_common.mk); it only observes.
bind vg_tsn_mac vg_cov_corner #(
  .NC(NUM_CLASSES)
) u_cov_corner (
  .clk_core         (clk_core),
  .clk_rx_pma       (clk_rx_pma),
  .rst_core_n       (dp_rst_core_n),
  .rst_rx_pma_n     (dp_rst_rx_pma_n),
  .mm_in_pre        (u_txmm.in_pre),
  .mm_in_mpkt       (u_txmm.in_mpkt_q),
  .mm_cuttable      (u_txmm.cuttable_q),
  .mm_preempt_active(u_txmm.txmm_preempt_active),
  .mm_exp_rdy       (u_txmm.exp_rdy),
  .mm_rem           (u_txmm.rem_q),
  .mm_afs           (u_txmm.cfg_afs),
  .mm_pre_class     (u_txmm.h_class[1]),
  .mm_pre_abort     (txmm_pre_abort),
  .exp_valid        (txq_exp_valid),
  .gates_now        (u_tsel.gates_now),
  .gcl_switched     (tsel_irq_ev[0]),
  .ra_w1_valid      (u_rxra.u_wr.w1_valid_q),
  .ra_w1_seq        (u_rxra.u_wr.w1_seq_q),
  .ra_w2_high       (u_rxra.u_wr.w2_high_q),
  .ra_del_seq       (u_rxra.u_wr.w1_valid_q && (u_rxra.u_wr.del0_seq || u_rxra.u_wr.del1_seq)),
  .ra_insert        (u_rxra.u_rd.do_insert),
  .ra_head_c        (u_rxra.u_rd.head_c),
  .ra_head_d        (u_rxra.u_rd.head_d),
  .asm_open         (u_rxmac.u_asm.open_q),
  .asm_c_end        (u_rxmac.u_asm.p_end && u_rxmac.u_asm.is_c),
  .asm_err_end      (u_rxmac.u_asm.q6_err_end),
  .prx_block_lock   (prx_block_lock),
  .prx_hi_ber       (prx_hi_ber),
  .rxm_pause        (rxm_pause),
  .rxm_valid        (rxm_valid),
  .rxm_sof          (rxm_sof),
  .rxm_eof          (rxm_eof),
  .q_state          (u_pwr.q_state),
  .q_sof_wake       (ra_rx_sof_wake),
  .q_wake_wr        (u_pwr.wake_wr)
);
