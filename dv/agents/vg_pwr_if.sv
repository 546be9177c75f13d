// Power probe of the top-level benches: the nine gated clocks of vg_tsn_mac, their run levels
// and idle flags (doc/interfaces.rst, "Power and control"; bit = gate number of the register
// map: 0 TXQ_HOST, 1 TXQ_CORE, 2 TSEL, 3 TXMM, 4 TXFR, 5 RXMAC, 6 RXCLS_CORE, 7 RXCLS_HOST,
// 8 STATS), the quiesce and DFT pins and the activity of the external interfaces, all driven by
// the bench harness, and the rate adapter's output word (rx_ra_busy: a word that is not all
// idle leaves the rate adapter for the RX MAC), the boundary between the ungated PCS and the
// gated receive units. It keeps, per gate, the count and the time of the rising edges of the
// gated clock, for the gating monitor (vg_pwr_checker).
interface vg_pwr_if (
    input logic clk_host,
    input logic clk_core
);
  timeunit 1ps; timeprecision 1fs;
  localparam int NG = 9;
  logic [NG-1:0] gclk;
  logic [NG-1:0] run;
  logic [NG-1:0] idle;
  logic          host_tx_beat;
  logic          host_tx_valid;
  logic          host_tx_ready;
  logic          host_tx_last;
  logic          host_rx_beat;
  logic          cpl_beat;
  logic          apb_busy;
  logic          quiesce_req;
  logic          quiesce_accept;
  logic          quiesce_deny;
  logic          wake;
  logic          dft_cg_test_en;
  logic          irq;
  logic          rx_ra_busy;
  longint        edges[NG];
  realtime       last_edge_t[NG];

  for (genvar g = 0; g < NG; g++) begin : g_edge
    initial begin
      edges[g] = 0;
      last_edge_t[g] = 0;
    end
    always @(posedge gclk[g]) begin
      edges[g] = edges[g] + 1;
      last_edge_t[g] = $realtime;
    end
  end
endinterface
