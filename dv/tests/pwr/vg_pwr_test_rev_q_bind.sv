// Holder of the quiesce wake-sweep probe (vg_pwr_test_rev_q_if.sv), bound into vg_pwr below;
// it hands the probe to the tests (vg_pwr_rev_q_probe::vif in vg_pwr_probe_pkg). Compiled in
// every build of tb_vg_top (VG_TOP_PROBE_FILES, dv/tests/top/top_common.mk); it only observes.
module vg_pwr_test_rev_q_bind (
    input logic clk_core,
    input logic q_req_sync,
    input logic wake_wr,
    input logic sof_wake
);
  timeunit 1ps; timeprecision 1fs;
  vg_pwr_rev_q_if u_if (
      .clk_core  (clk_core),
      .q_req_sync(q_req_sync),
      .wake_wr   (wake_wr),
      .sof_wake  (sof_wake)
  );

  initial vg_pwr_probe_pkg::vg_pwr_rev_q_probe::vif = u_if;
endmodule

bind vg_pwr vg_pwr_test_rev_q_bind u_pwr_test_rev_q_bind (
    .clk_core  (clk_core),
    .q_req_sync(q_req_core),
    .wake_wr   (wake_wr),
    .sof_wake  (ra_rx_sof_wake)
);
