// Holder of the link-failure end probe (vg_pre_disc_if.sv), bound into vg_tsn_mac below; it
// hands the probe to the tests (vg_pre_disc_probe::vif in vg_pre_probe_pkg). Compiled in every
// build of tb_vg_top (VG_TOP_PROBE_FILES, dv/tests/top/top_common.mk); it only observes.
module vg_pre_disc_bind (
    input logic clk_core,
    input logic rst_n,
    input logic mp_valid,
    input logic mp_ready,
    input logic mp_sop,
    input logic mp_eop,
    input logic mp_cont,
    input logic mp_pmac,
    input logic mp_err,
    input logic pre_valid,
    input logic pre_ready,
    input logic pre_sof,
    input logic pre_eof,
    input logic pre_abort,
    input logic pre_done,
    input logic pre_drop,
    input logic pre_ret
);
  timeunit 1ps; timeprecision 1fs;
  vg_pre_disc_if u_if (
      .clk_core (clk_core),
      .rst_n    (rst_n),
      .mp_valid (mp_valid),
      .mp_ready (mp_ready),
      .mp_sop   (mp_sop),
      .mp_eop   (mp_eop),
      .mp_cont  (mp_cont),
      .mp_pmac  (mp_pmac),
      .mp_err   (mp_err),
      .pre_valid(pre_valid),
      .pre_ready(pre_ready),
      .pre_sof  (pre_sof),
      .pre_eof  (pre_eof),
      .pre_abort(pre_abort),
      .pre_done (pre_done),
      .pre_drop (pre_drop),
      .pre_ret  (pre_ret)
  );

  initial vg_pre_probe_pkg::vg_pre_disc_probe::vif = u_if;
endmodule

// A connection to a name that vg_tsn_mac lacks is an error, not an implicit net.
`default_nettype none
bind vg_tsn_mac vg_pre_disc_bind u_pre_disc_bind (
    .clk_core (clk_core),
    .rst_n    (dp_rst_core_n),
    .mp_valid (txmm_valid),
    .mp_ready (txfr_ready),
    .mp_sop   (txmm_sop),
    .mp_eop   (txmm_eop),
    .mp_cont  (txmm_cont),
    .mp_pmac  (txmm_pmac),
    .mp_err   (txmm_err),
    .pre_valid(txq_pre_valid),
    .pre_ready(txmm_pre_ready),
    .pre_sof  (txq_pre_sof),
    .pre_eof  (txq_pre_eof),
    .pre_abort(txmm_pre_abort),
    .pre_done (txmm_pre_done),
    .pre_drop (txmm_pre_drop),
    .pre_ret  (txmm_pre_ret)
);
`default_nettype wire
