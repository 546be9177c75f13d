// Holder of the list-write probe (vg_pwr_test_rev_q_gcl_if.sv), bound into vg_tsel_gcl_mem
// below; it hands the probe to the tests (vg_pwr_rev_gcl_probe::vif in vg_pwr_probe_pkg).
// Compiled in every build of tb_vg_top (VG_TOP_PROBE_FILES, dv/tests/top/top_common.mk); it only
// observes. The write grant is the memory's register-window grant with a write
// (sw_gnt && sw_we).
module vg_pwr_test_rev_q_gcl_bind (
    input logic clk,
    input logic wr_gnt
);
  timeunit 1ps; timeprecision 1fs;
  vg_pwr_rev_gcl_if u_if (
      .clk   (clk),
      .wr_gnt(wr_gnt)
  );

  initial vg_pwr_probe_pkg::vg_pwr_rev_gcl_probe::vif = u_if;
endmodule

bind vg_tsel_gcl_mem vg_pwr_test_rev_q_gcl_bind u_pwr_test_rev_q_gcl_bind (
    .clk   (clk),
    .wr_gnt(sw_gnt && sw_we)
);
