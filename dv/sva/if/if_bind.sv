// Binds the unit-to-unit interface checkers (dv/sva/if/vg_if_*_sva.sv) into the units of
// vg_tsn_mac. Each interface is checked once, in the unit named below; each register window
// is checked in its unit top (rb_req_<unit>, <unit>_rb_*) and the global window in
// vg_pwr_glb_regs. ACK_LATENCY is the answer latency given on the unit's microarchitecture
// page (0: none given, only the 1..15 cycle rule is checked).
// Compile with the RTL, dv/sva/if/vg_if_*_sva.sv and -Irtl/include.
// A connection to a name that the bound unit lacks is an error, not an implicit net.
`default_nettype none

// ---- txq: read-context streams with their grants, host TX stimulus, register window
bind vg_txq vg_if_txq_ctx_sva #(
  .NUM_CLASSES(NUM_CLASSES),
  .CTX        ("exp")
) u_if_txq_exp_sva (
  .clk        (clk_core),
  .rst_n      (dp_rst_core_n),
  .grant      (tsel_exp_grant),
  .grant_class(tsel_exp_class),
  .valid      (txq_exp_valid),
  .ready      (txmm_exp_ready),
  .data       (txq_exp_data),
  .nbytes     (txq_exp_nbytes),
  .sof        (txq_exp_sof),
  .eof        (txq_exp_eof),
  .err        (txq_exp_err),
  .cls        (txq_exp_class),
  .tscmd      (txq_exp_tscmd),
  .tsid       (txq_exp_tsid),
  .len        (txq_exp_len),
  .drop       (txmm_exp_drop),
  .ret        (txmm_exp_ret),
  .abort      (1'b0)
);

bind vg_txq vg_if_txq_ctx_sva #(
  .NUM_CLASSES(NUM_CLASSES),
  .CTX        ("pre")
) u_if_txq_pre_sva (
  .clk        (clk_core),
  .rst_n      (dp_rst_core_n),
  .grant      (tsel_pre_grant),
  .grant_class(tsel_pre_class),
  .valid      (txq_pre_valid),
  .ready      (txmm_pre_ready),
  .data       (txq_pre_data),
  .nbytes     (txq_pre_nbytes),
  .sof        (txq_pre_sof),
  .eof        (txq_pre_eof),
  .err        (txq_pre_err),
  .cls        (txq_pre_class),
  .tscmd      (txq_pre_tscmd),
  .tsid       (txq_pre_tsid),
  .len        (txq_pre_len),
  .drop       (txmm_pre_drop),
  .ret        (txmm_pre_ret),
  .abort      (txmm_pre_abort)
);

bind vg_txq vg_if_axis_tx_sva #(
  .HOST_DW(HOST_DW)
) u_if_axis_tx_sva (
  .clk   (clk_host),
  .rst_n (dp_rst_host_n),
  .tvalid(s_axis_tx_tvalid),
  .tready(s_axis_tx_tready),
  .tdata (s_axis_tx_tdata),
  .tkeep (s_axis_tx_tkeep),
  .tlast (s_axis_tx_tlast),
  .tdest (s_axis_tx_tdest),
  .tuser (s_axis_tx_tuser)
);

bind vg_txq vg_if_rb_win_sva #(
  .WIN        ("txq"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_txq),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (txq_rb_ack),
  .rdata(txq_rb_rdata),
  .err  (txq_rb_err)
);

// ---- tsel: grants, register window
bind vg_tsel vg_if_tsel_grant_sva #(
  .NUM_CLASSES(NUM_CLASSES)
) u_if_tsel_grant_sva (
  .clk      (clk_core),
  .rst_n    (dp_rst_core_n),
  .nonempty (txq_q_nonempty),
  .exp_busy (txq_exp_busy),
  .pre_busy (txq_pre_busy),
  .pause    (rxm_pause),
  .tx_en    (pwr_tx_en),
  .exp_grant(tsel_exp_grant),
  .exp_class(tsel_exp_class),
  .pre_grant(tsel_pre_grant),
  .pre_class(tsel_pre_class),
  .pmac_map (tsel_pmac_map)
);

bind vg_tsel vg_if_rb_win_sva #(
  .WIN        ("tsel"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_tsel),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (tsel_rb_ack),
  .rdata(tsel_rb_rdata),
  .err  (tsel_rb_err)
);

// ---- txmm: register window (its streams are checked in vg_txq and vg_txfr)
bind vg_txmm vg_if_rb_win_sva #(
  .WIN        ("txmm"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_txmm),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (txmm_rb_ack),
  .rdata(txmm_rb_rdata),
  .err  (txmm_rb_err)
);

// ---- txfr: mPacket stream from txmm, internal XGMII to pcs_tx, register window
bind vg_txfr vg_if_mpkt_sva u_if_mpkt_sva (
  .clk   (clk_core),
  .rst_n (dp_rst_core_n),
  .col_en(ptx_col_en),
  .valid (txmm_valid),
  .ready (txfr_ready),
  .data  (txmm_data),
  .nbytes(txmm_nbytes),
  .sop   (txmm_sop),
  .eop   (txmm_eop),
  .smd   (txmm_smd),
  .cont  (txmm_cont),
  .fcnt  (txmm_fcnt),
  .pmac  (txmm_pmac),
  .fin   (txmm_final),
  .err   (txmm_err),
  .tscmd (txmm_tscmd),
  .tsid  (txmm_tsid),
  .cls   (txmm_class)
);

// On the ungated clock: the fault stage after the framer's output register runs while the
// framer's own clock is stopped.
bind vg_txfr vg_if_xgmii_tx_sva u_if_xgmii_tx_sva (
  .clk    (clk_core_aon),
  .rst_n  (dp_rst_core_n),
  .col_en (ptx_col_en),
  .xgd    (txfr_xgd),
  .xgc    (txfr_xgc),
  .ts_mark(txfr_ts_mark),
  .rs_tx  (ra_rs_tx)
);

bind vg_txfr vg_if_rb_win_sva #(
  .WIN        ("txfr"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_txfr),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (txfr_rb_ack),
  .rdata(txfr_rb_rdata),
  .err  (txfr_rb_err)
);

// ---- pcs_tx: register window
bind vg_pcs_tx vg_if_rb_win_sva #(
  .WIN        ("pcs_tx"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_pcs_tx),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (ptx_rb_ack),
  .rdata(ptx_rb_rdata),
  .err  (ptx_rb_err)
);

// ---- pcs_rx: decoded words to rxra, register window
bind vg_pcs_rx vg_if_prx_sva u_if_prx_sva (
  .clk       (clk_rx_pma),
  .rst_n     (dp_rst_rx_pma_n),
  .valid     (prx_valid),
  .xgd       (prx_xgd),
  .xgc       (prx_xgc),
  .sof       (prx_sof),
  .sof_phase (prx_sof_phase),
  .fec_en    (prx_fec_en),
  .block_lock(prx_block_lock_pma),
  .hi_ber    (prx_hi_ber_pma)
);

bind vg_pcs_rx vg_if_rb_win_sva #(
  .WIN        ("pcs_rx"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_pcs_rx),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (prx_rb_ack),
  .rdata(prx_rb_rdata),
  .err  (prx_rb_err)
);

// ---- rxra: RX line section to rxmac, register window
bind vg_rxra vg_if_ra_sva u_if_ra_sva (
  .clk        (clk_core),
  .rst_n      (dp_rst_core_n),
  .speed_25g  (pwr_speed_25g),
  .col_en     (ra_col_en),
  .xgd        (ra_xgd),
  .xgc        (ra_xgc),
  .sof_depth  (ra_sof_depth),
  .sof_phase  (ra_sof_phase),
  .fault_state(ra_fault_state),
  .rs_tx      (ra_rs_tx)
);

bind vg_rxra vg_if_rb_win_sva #(
  .WIN        ("rxra"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_rxra),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (ra_rb_ack),
  .rdata(ra_rb_rdata),
  .err  (ra_rb_err)
);

// ---- rxmac: frame words to rxcls, register window
bind vg_rxmac vg_if_rxm_sva u_if_rxm_sva (
  .clk       (clk_core),
  .rst_n     (dp_rst_core_n),
  .col_en    (ra_col_en),
  .jabber_len(pwr_jabber_len),
  .valid     (rxm_valid),
  .nbytes    (rxm_nbytes),
  .sof       (rxm_sof),
  .eof       (rxm_eof),
  .pmac      (rxm_pmac),
  .status    (rxm_status),
  .len       (rxm_len)
);

bind vg_rxmac vg_if_rb_win_sva #(
  .WIN        ("rxmac"),
  .ACK_LATENCY(1)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_rxmac),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (rxm_rb_ack),
  .rdata(rxm_rb_rdata),
  .err  (rxm_rb_err)
);

// ---- rxcls: host RX stream, register window
bind vg_rxcls vg_if_axis_rx_sva #(
  .HOST_DW    (HOST_DW),
  .NUM_CLASSES(NUM_CLASSES)
) u_if_axis_rx_sva (
  .clk   (clk_host),
  .rst_n (dp_rst_host_n),
  .tvalid(m_axis_rx_tvalid),
  .tready(m_axis_rx_tready),
  .tdata (m_axis_rx_tdata),
  .tkeep (m_axis_rx_tkeep),
  .tlast (m_axis_rx_tlast),
  .tdest (m_axis_rx_tdest),
  .tuser (m_axis_rx_tuser)
);

bind vg_rxcls vg_if_rb_win_sva #(
  .WIN        ("rxcls"),
  .ACK_LATENCY(2)
) u_if_rb_win_sva (
  .clk  (clk_core),
  .rst_n(rst_core_n),
  .req  (rb_req_rxcls),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (rxc_rb_ack),
  .rdata(rxc_rb_rdata),
  .err  (rxc_rb_err)
);

// ---- pwr: global window and the bridge that drives the bus
bind vg_pwr_glb_regs vg_if_rb_win_sva #(
  .WIN        ("glb"),
  .ACK_LATENCY(0)
) u_if_rb_win_sva (
  .clk  (clk),
  .rst_n(rst_n),
  .req  (rb_req),
  .wr   (rb_wr),
  .addr (rb_addr),
  .wdata(rb_wdata),
  .ack  (rb_ack),
  .rdata(rb_rdata),
  .err  (rb_err)
);

bind vg_pwr_rb_bridge vg_if_rb_bridge_sva #(
  .TIMEOUT(TIMEOUT)
) u_if_rb_bridge_sva (
  .clk     (clk),
  .rst_n   (rst_n),
  .rb_req  (rb_req),
  .rb_wr   (rb_wr),
  .rb_addr (rb_addr),
  .rb_wdata(rb_wdata),
  .rb_ack  (rb_ack),
  .rb_rdata(rb_rdata),
  .rb_err  (rb_err)
);
`default_nettype wire
