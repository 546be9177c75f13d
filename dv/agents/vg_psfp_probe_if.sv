// Probe of the RX MAC word stream inside vg_tsn_mac (doc/interfaces.rst, "RX MAC to
// classifier"), the PTP time bus ("PTP time bus") and the psfp window's register requests
// ("Core register bus", window 0xC), bound into vg_tsn_mac by dv/tests/psfp/psfp_probe_bind.sv.
// The stream filtering tests take from it the cycle and PTP time of each frame's words (the
// unit page defines the decision times from them) and the cycle of each register write to
// the psfp window (the commit of a table entry, a config change). Nothing is driven.
interface vg_psfp_probe_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1fs;
  logic        rxm_valid;
  logic [63:0] rxm_data;
  logic [ 3:0] rxm_nbytes;
  logic        rxm_sof;
  logic        rxm_eof;
  logic        rxm_pmac;
  logic [15:0] rxm_status;
  logic [47:0] sec;
  logic [29:0] ns;
  logic        rb_req;
  logic        rb_wr;
  logic [11:0] rb_addr;
  logic [31:0] rb_wdata;
endinterface
