// Binds the transmission selector checker (dv/sva/vg_tsel_sva.sv) to every vg_tsel instance:
// its ports and the internal signals named on the transmission selector page. Compile together
// with dv/sva/vg_tsel_sva.sv and the RTL (rtl/vg_tsn_mac.f).
bind vg_tsel vg_tsel_sva #(
  .NUM_CLASSES(NUM_CLASSES)
) u_vg_tsel_sva (
  .clk      (clk_core),
  .rst_n    (dp_rst_core_n),
  .nonempty (txq_q_nonempty),
  .exp_busy (txq_exp_busy),
  .pre_busy (txq_pre_busy),
  .pause    (rxm_pause),
  .tx_en    (pwr_tx_en),
  .q_stop   (pwr_q_stop_tx),
  .exp_grant(tsel_exp_grant),
  .exp_class(tsel_exp_class),
  .pre_grant(tsel_pre_grant),
  .pre_class(tsel_pre_class),
  .pmac_map (tsel_pmac_map),
  .exp_done (txmm_exp_done),
  .pre_done (txmm_pre_done),
  .exp_ret  (txmm_exp_ret),
  .pre_ret  (txmm_pre_ret),
  .gate_open(tsel_gate_open),
  .credit_ok(tsel_credit_ok),
  .elig     (elig),
  .elig_exp (elig_exp),
  .elig_pre (elig_pre),
  .inflight (inflight),
  .xhold_exp(xhold_exp),
  .xhold_pre(xhold_pre)
);

// Checkers of the in-flight class FIFOs, the credit-based shapers, the entry prefetch queue and
// the one-hot selects (dv/sva/vg_tsel_ctxq_sva.sv, vg_tsel_cbs_sva.sv, vg_tsel_exec_sva.sv,
// vg_tsel_grant_sva.sv): each bound to every instance of its module.
bind vg_tsel_ctxq vg_tsel_ctxq_sva #(
  .NUM_CLASSES(NUM_CLASSES)
) u_vg_tsel_ctxq_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .push      (push),
  .push_class(push_class),
  .push_oct  (push_oct),
  .pop       (pop),
  .pres      (pres),
  .backlog   (backlog),
  .any       (any),
  .full      (full)
);

bind vg_tsel_cbs vg_tsel_cbs_sva #(
  .NUM_CLASSES(NUM_CLASSES),
  .NUM_CBS    (NUM_CBS)
) u_vg_tsel_cbs_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .cbs_en        (cbs_en),
  .cbs_class     (cbs_class),
  .cbs_idle      (cbs_idle),
  .cbs_send      (cbs_send),
  .cbs_hi        (cbs_hi),
  .cbs_lo        (cbs_lo),
  .word_exp      (word_exp),
  .word_exp_class(word_exp_class),
  .word_pre      (word_pre),
  .word_pre_class(word_pre_class),
  .word_eop      ((word_exp || word_pre) && mm_eop),
  .waiting       (waiting),
  .gate_state    (gate_state),
  .credit_ok     (credit_ok),
  .credit_rd     (credit_rd)
);

bind vg_tsel_gcl_exec vg_tsel_exec_sva #(
  .GCL_ENTRIES(GCL_ENTRIES)
) u_vg_tsel_exec_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .gen_req  (gen_req),
  .gen_gnt  (gen_gnt),
  .gen_addr (gen_addr),
  .gen_two  (g_two),
  .q_v      (q_v),
  .cur_v    (cur_v),
  .cur_index(cur_index),
  .cur_tag  (cur_tag)
);

bind vg_tsel vg_tsel_grant_sva #(
  .NUM_CLASSES(NUM_CLASSES)
) u_vg_tsel_grant_sva (
  .clk       (clk_core),
  .rst_n     (dp_rst_core_n),
  .elig_exp  (elig_exp),
  .elig_pre  (elig_pre),
  .onehot_exp(onehot_exp),
  .onehot_pre(onehot_pre),
  .idx_exp   (idx_exp),
  .idx_pre   (idx_pre),
  .exp_grant (tsel_exp_grant),
  .exp_class (tsel_exp_class),
  .pre_grant (tsel_pre_grant),
  .pre_class (tsel_pre_class)
);
