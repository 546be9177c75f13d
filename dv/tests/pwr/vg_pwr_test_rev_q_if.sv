// Probe of the quiesce wake sweep (vg_pwr_test_rev_wake_sweep.svh), bound into vg_pwr by
// vg_pwr_test_rev_q_bind.sv: the request as the sequencer sees it (the output of the request
// synchronizer), the PWR_WAKE write pulse and the RX start-of-frame wake pulse at the
// sequencer's inputs (power page, "Quiesce", "Implementation"). It keeps the clk_core edge
// count and, per signal, the count of the edge at which it was last sampled high (the rise of
// the request, the last pulse of each event), so that the test measures, in core cycles, when
// an event reached the block against the port rise of quiesce_req and the synchronizer output.
interface vg_pwr_rev_q_if (
    input logic clk_core,
    input logic q_req_sync,
    input logic wake_wr,
    input logic sof_wake
);
  timeunit 1ps; timeprecision 1fs;
  longint edges;
  longint req_rise_edge;
  longint wake_wr_edge;
  longint sof_edge;
  logic   req_prev;

  initial begin
    edges = 0;
    req_rise_edge = -1;
    wake_wr_edge = -1;
    sof_edge = -1;
    req_prev = 1'b0;
  end

  always @(posedge clk_core) begin
    edges = edges + 1;
    if (q_req_sync === 1'b1 && req_prev !== 1'b1) req_rise_edge = edges;
    if (wake_wr === 1'b1) wake_wr_edge = edges;
    if (sof_wake === 1'b1) sof_edge = edges;
    req_prev = q_req_sync;
  end
endinterface
