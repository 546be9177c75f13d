// Probe of the gate control list writes (vg_pwr_test_rev_gcl_wr.svh), bound into
// vg_tsel_gcl_mem by vg_pwr_test_rev_q_gcl_bind.sv: counts the cycles in which the list memory
// grants a register-window write (its port to the bank RAMs), so that the test checks that
// every GCL_ACC_CMD write is done once (register page, selector window: GCL_ACC_CMD writes the
// administrative entry; the list write is posted and done within 7 core cycles). Runs on the
// ungated core clock of the list (selector page: the list runs ungated).
interface vg_pwr_rev_gcl_if (
    input logic clk,
    input logic wr_gnt
);
  timeunit 1ps; timeprecision 1fs;
  longint writes;

  initial writes = 0;

  always @(posedge clk) if (wr_gnt === 1'b1) writes = writes + 1;
endinterface
