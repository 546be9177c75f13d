// Holder of the list-write probe (vg_pwr_test_rev_q_gcl_if.sv), bound into vg_tsel_gcl_mem
// below; it hands the probe to the tests (vg_pwr_rev_gcl_probe::vif in the review test package
// vg_pwr_rev_tests_pkg.sv). Compiled by the fragments of pwr_rev_common.mk. The write grant is
// the memory's register-window grant with a write (sw_gnt && sw_we).
module vg_pwr_test_rev_q_gcl_bind (
    input logic clk,
    input logic wr_gnt
);
  timeunit 1ps; timeprecision 1fs;
  vg_pwr_rev_gcl_if u_if (
      .clk   (clk),
      .wr_gnt(wr_gnt)
  );

  initial vg_top_tests_pkg::vg_pwr_rev_gcl_probe::vif = u_if;
endmodule

bind vg_tsel_gcl_mem vg_pwr_test_rev_q_gcl_bind u_pwr_test_rev_q_gcl_bind (
    .clk   (clk),
    .wr_gnt(sw_gnt && sw_we)
);
