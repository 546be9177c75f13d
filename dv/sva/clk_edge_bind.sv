// Binds the edge checker (dv/sva/vg_clk_edge_sva.sv) into vg_tsn_mac: the host-side outputs
// that a host flop samples at a rising edge of clk_host (AXI4-Stream signals are sampled at the
// rising edge of the interface clock; APB likewise) change only at a rising edge of clk_host,
// whatever reset of another domain is asserted (integration guide, "Resets": the four resets are
// asserted asynchronously, in any order, and each is synchronized inside); rst_host_n itself
// also resets the host's side and is exempt. The register bridge's request vector rb_req (of
// u_pwr.u_bridge, the vg_tsn_mac net rb_req) drives the write enables of registers that only
// rst_core_n resets, so it changes only at a rising edge of clk_core while rst_core_n is high
// (a host reset asserted alone must not cut a write under the registers' flops). Compiled in
// every build of vg_tsn_mac from VG_TOP_TB_FILES (dv/tests/top/top_common.mk).
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("s_axis_tx_tready"),
  .W   (1)
) u_edge_tx_tready_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      (s_axis_tx_tready)
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("host_tx_space"),
  .W   (NUM_CLASSES)
) u_edge_tx_space_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      (host_tx_space)
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("m_axis_rx_tvalid"),
  .W   (1)
) u_edge_rx_tvalid_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      (m_axis_rx_tvalid)
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("m_axis_rx_tdata/tkeep/tlast/tdest/tuser while TVALID"),
  .W   (HOST_DW + HOST_DW / 8 + 1 + 3 + 96)
) u_edge_rx_payload_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (m_axis_rx_tvalid),
  .sig      ({m_axis_rx_tdata, m_axis_rx_tkeep, m_axis_rx_tlast, m_axis_rx_tdest, m_axis_rx_tuser})
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("m_axis_cpl_tvalid"),
  .W   (1)
) u_edge_cpl_tvalid_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      (m_axis_cpl_tvalid)
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("m_axis_cpl_tdata/tlast while TVALID"),
  .W   (97)
) u_edge_cpl_payload_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (m_axis_cpl_tvalid),
  .sig      ({m_axis_cpl_tdata, m_axis_cpl_tlast})
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("apb_pready"),
  .W   (1)
) u_edge_pready_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      (apb_pready)
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("apb_prdata/pslverr while PREADY"),
  .W   (33)
) u_edge_prdata_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (apb_pready),
  .sig      ({apb_prdata, apb_pslverr})
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("irq, quiesce_accept, quiesce_deny, wake"),
  .W   (4)
) u_edge_host_levels_sva (
  .clk      (clk_host),
  .own_rst_n(rst_host_n),
  .qual     (1'b1),
  .sig      ({irq, quiesce_accept, quiesce_deny, wake})
);
bind vg_tsn_mac vg_clk_edge_sva #(
  .NAME("register bridge rb_req"),
  .W   (16)
) u_edge_rb_req_sva (
  .clk      (clk_core),
  .own_rst_n(rst_core_n),
  .qual     (1'b1),
  .sig      (rb_req)
);
