// Binds the power checkers (dv/sva/vg_pwr_gate_sva.sv, vg_pwr_q_sva.sv, vg_pwr_xfer_sva.sv,
// vg_pwr_hs_sva.sv) into vg_tsn_mac, on the gated clocks, run levels and idle flags named on the
// interfaces page ("Power and control"), the unit-to-unit interface signals and the top-level
// ports. Compiled in every build of vg_tsn_mac from VG_TOP_TB_FILES
// (dv/tests/top/top_common.mk).
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("TXQ_HOST")
) u_pwr_gate_txq_host_sva (
    .clk    (clk_host),
    .rst_n  (rst_host_n),
    .gclk   (clk_txq_host),
    .run    (pwr_run_txq_host),
    .idle   (txq_host_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_host_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("TXQ_CORE")
) u_pwr_gate_txq_core_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_txq_core),
    .run    (pwr_run_txq_core),
    .idle   (txq_core_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("TSEL")
) u_pwr_gate_tsel_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_tsel),
    .run    (pwr_run_tsel),
    .idle   (tsel_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("TXMM")
) u_pwr_gate_txmm_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_txmm),
    .run    (pwr_run_txmm),
    .idle   (txmm_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("TXFR")
) u_pwr_gate_txfr_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_txfr),
    .run    (pwr_run_txfr),
    .idle   (txfr_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("RXMAC")
) u_pwr_gate_rxmac_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_rxmac),
    .run    (pwr_run_rxmac),
    .idle   (rxmac_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("RXCLS_CORE")
) u_pwr_gate_rxcls_core_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_rxcls_core),
    .run    (pwr_run_rxcls_core),
    .idle   (rxcls_core_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("RXCLS_HOST")
) u_pwr_gate_rxcls_host_sva (
    .clk    (clk_host),
    .rst_n  (rst_host_n),
    .gclk   (clk_rxcls_host),
    .run    (pwr_run_rxcls_host),
    .idle   (rxcls_host_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_host_n)
);
bind vg_tsn_mac vg_pwr_gate_sva #(
    .GATE("STATS")
) u_pwr_gate_stats_sva (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .gclk   (clk_stats),
    .run    (pwr_run_stats),
    .idle   (stats_idle),
    .test_en(dft_cg_test_en),
    .dp_rst_n(dp_rst_core_n)
);
bind vg_tsn_mac vg_pwr_q_sva u_pwr_q_sva (
    .clk   (clk_host),
    .rst_n (rst_host_n),
    .req   (quiesce_req),
    .accept(quiesce_accept),
    .deny  (quiesce_deny),
    .wake  (wake)
);
bind vg_tsn_mac vg_pwr_xfer_sva u_pwr_xfer_sva (
    .clk_host  (clk_host),
    .rst_host_n(rst_host_n),
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .run       ({
      pwr_run_stats,
      pwr_run_rxcls_host,
      pwr_run_rxcls_core,
      pwr_run_rxmac,
      pwr_run_txfr,
      pwr_run_txmm,
      pwr_run_tsel,
      pwr_run_txq_core,
      pwr_run_txq_host
    }),
    .tx_tready (s_axis_tx_tready),
    .rx_tvalid (m_axis_rx_tvalid),
    .rb_req    (rb_req),
    .txq_ack   (txq_rb_ack),
    .tsel_ack  (tsel_rb_ack),
    .txmm_ack  (txmm_rb_ack),
    .txfr_ack  (txfr_rb_ack),
    .rxm_ack   (rxm_rb_ack),
    .rxc_ack   (rxc_rb_ack),
    .stats_ack (stats_rb_ack)
);
// Transfers between gated units and between a gated unit and an ungated one. Ends of each
// interface (gate, or "never gated"): grants TSEL -> TXQ_CORE; read-context words TXQ_CORE ->
// TXMM, observed by TSEL; drop TXMM -> TXQ_CORE; done TXMM -> TSEL; verify/respond RXMAC ->
// TXMM; mPacket words TXMM -> TXFR; MAC control words TXFR -> TXMM; internal XGMII TXFR ->
// pcs_tx (never gated); TX timestamp pulses TXFR -> tsu (never gated); RX line section rxra
// (never gated) -> RXMAC; RX timestamp take RXMAC -> tsu; frame words RXMAC -> RXCLS_CORE;
// statistics events TXQ_CORE, TXMM, TXFR, RXMAC, RXCLS_CORE -> STATS; interrupt events TXQ_CORE,
// TXMM, RXCLS_CORE, STATS -> pwr (never gated); cross-domain follow terms TXQ_HOST -> TXQ_CORE,
// RXCLS_HOST busy -> RXCLS_CORE, RXCLS_CORE busy -> RXCLS_HOST (on clk_host); the tsu record
// into the statistics unit's tsu input register (tsu never gated) -> STATS.
bind vg_tsn_mac vg_pwr_hs_sva u_pwr_hs_sva (
    .clk            (clk_core),
    .rst_n          (reg_rst_core_n),
    .dp_rst_n       (dp_rst_core_n),
    .run_txq_core   (pwr_run_txq_core),
    .run_tsel       (pwr_run_tsel),
    .run_txmm       (pwr_run_txmm),
    .run_txfr       (pwr_run_txfr),
    .run_rxmac      (pwr_run_rxmac),
    .run_rxcls_core (pwr_run_rxcls_core),
    .run_stats      (pwr_run_stats),
    .gate_en        (pwr_gate_en),
    .tsel_exp_grant (tsel_exp_grant),
    .tsel_pre_grant (tsel_pre_grant),
    .txq_exp_valid  (txq_exp_valid),
    .txmm_exp_ready (txmm_exp_ready),
    .txmm_exp_drop  (txmm_exp_drop),
    .txq_pre_valid  (txq_pre_valid),
    .txmm_pre_ready (txmm_pre_ready),
    .txmm_pre_drop  (txmm_pre_drop),
    .txmm_exp_done  (txmm_exp_done),
    .txmm_pre_done  (txmm_pre_done),
    .rxm_verify_rx  (rxm_verify_rx),
    .rxm_respond_rx (rxm_respond_rx),
    .pwr_mm_verify_rx (pwr_mm_verify_rx),
    .pwr_mm_respond_rx(pwr_mm_respond_rx),
    .ra_rs_tx       (ra_rs_tx),
    .txmm_merge_en  (txmm_merge_en),
    .txmm_valid     (txmm_valid),
    .txfr_ready     (txfr_ready),
    .txfr_fc_valid  (txfr_fc_valid),
    .txmm_fc_ready  (txmm_fc_ready),
    .ptx_col_en     (ptx_col_en),
    .txfr_xgd       (txfr_xgd),
    .txfr_xgc       (txfr_xgc),
    .txfr_ts_mark   (txfr_ts_mark),
    .txfr_ts_req    (txfr_ts_req),
    .txfr_ts_end    (txfr_ts_end),
    .ra_col_en      (ra_col_en),
    .ra_xgd         (ra_xgd),
    .ra_xgc         (ra_xgc),
    .rxm_ts_take    (rxm_ts_take),
    .rxm_valid      (rxm_valid),
    .txq_st_valid   (txq_st_valid),
    .txmm_st_valid  (txmm_st_valid),
    .txfr_st_valid  (txfr_st_valid),
    .rxm_st_valid   (rxm_st_valid),
    .rxm_mm_st_valid(rxm_mm_st_valid),
    .rxc_st_valid   (rxc_st_valid),
    .txq_irq_ev     (txq_irq_ev),
    .txmm_irq_ev    (txmm_irq_ev),
    .rxc_irq_ev     (rxc_irq_ev),
    .stats_irq_ev   (stats_irq_ev),
    .clk_host       (clk_host),
    .rst_host_n     (reg_rst_host_n),
    .rxcls_core_idle(rxcls_core_idle),
    .rxcls_host_idle(rxcls_host_idle),
    .tsu_st_valid   (tsu_st_valid),
    .stats_tsu_ev_pending(stats_ev_pending)
);
