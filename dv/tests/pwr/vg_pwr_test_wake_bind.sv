// Holder of the wake probe (vg_pwr_test_wake_if.sv), bound into vg_tsn_mac below: it hands the
// probe to the wake tests (vg_pwr_wake_probe::vif in vg_pwr_probe_pkg). Compiled in every build
// of tb_vg_top (VG_TOP_PROBE_FILES, dv/tests/top/top_common.mk); it only observes.
module vg_pwr_test_wake_bind (
    // clocks
    input logic        clk_core,
    input logic        clk_rxmac,
    // RX MAC gate
    input logic        run_rxmac,
    // rate adapter to RX MAC
    input logic        col_en,
    input logic [63:0] xgd,
    input logic [ 7:0] xgc,
    // start-of-frame wake: core pulse and source toggle of its synchronizer
    input logic        sof_wake,
    input logic        sof_toggle
);
  timeunit 1ps; timeprecision 1fs;
  vg_pwr_wake_if u_if (
      .clk_core  (clk_core),
      .clk_rxmac (clk_rxmac),
      .run_rxmac (run_rxmac),
      .col_en    (col_en),
      .xgd       (xgd),
      .xgc       (xgc),
      .sof_wake  (sof_wake),
      .sof_toggle(sof_toggle)
  );

  initial vg_pwr_probe_pkg::vg_pwr_wake_probe::vif = u_if;
endmodule

bind vg_tsn_mac vg_pwr_test_wake_bind u_pwr_test_wake_bind (
    .clk_core  (clk_core),
    .clk_rxmac (clk_rxmac),
    .run_rxmac (pwr_run_rxmac),
    .col_en    (ra_col_en),
    .xgd       (ra_xgd),
    .xgc       (ra_xgc),
    .sof_wake  (ra_rx_sof_wake),
    .sof_toggle(u_rxra.u_sof_wake.src_toggle_q)
);
