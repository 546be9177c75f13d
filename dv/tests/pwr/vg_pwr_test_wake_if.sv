// Probe of the RX start-of-frame wake tests (vg_pwr_test_wake.svh), bound into vg_tsn_mac by
// vg_pwr_test_wake_bind.sv: the RX MAC's gated clock and run level, the rate adapter's output
// to the RX MAC (ra_col_en, ra_xgd, ra_xgc) and ra_rx_sof_wake, all named on the interfaces
// page ("Rate adapter to RX MAC", "Power and control"), and the source toggle of the rate
// adapter's start-of-frame pulse synchronizer (vg_cdc_pulse u_sof_wake). That toggle flips at
// the clk_rx_pma edge t_e that ends the W2 cycle of a start word (rate-adapter page, "Start
// timing" and "RX start-of-frame wake"); the probe keeps the count and the time of its flips,
// and the time of every clk_core edge, for the monitor (vg_pwr_test_wake_mon.svh).
interface vg_pwr_wake_if (
    input logic        clk_core,
    input logic        clk_rxmac,
    input logic        run_rxmac,
    input logic        col_en,
    input logic [63:0] xgd,
    input logic [ 7:0] xgc,
    input logic        sof_wake,
    input logic        sof_toggle
);
  timeunit 1ps; timeprecision 1fs;
  longint  te_count;
  realtime te_time;
  realtime core_edge_t;
  longint  rxmac_edges;
  realtime rxmac_edge_t;

  initial begin
    te_count = 0;
    te_time = 0;
    core_edge_t = 0;
    rxmac_edges = 0;
    rxmac_edge_t = 0;
  end

  // Any change of the toggle is one start word at W2 (after reset both sides are 0).
  always @(sof_toggle) begin
    te_count = te_count + 1;
    te_time = $realtime;
  end

  always @(posedge clk_core) core_edge_t = $realtime;

  always @(posedge clk_rxmac) begin
    rxmac_edges = rxmac_edges + 1;
    rxmac_edge_t = $realtime;
  end
endinterface
