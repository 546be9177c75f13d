// Binds the stream filtering checkers to every vg_psfp and vg_psfp_gates instance. Compile
// together with dv/sva/vg_psfp_sva.sv, dv/sva/vg_psfp_gates_sva.sv and the RTL.
bind vg_psfp vg_psfp_sva #(
  .FILTERS(FILTERS)
) u_vg_psfp_sva (
  .clk               (clk),
  .dp_rst_n          (dp_rst_n),
  .pwr_run_rxcls_core(pwr_run_rxcls_core),
  .rb_req_psfp       (rb_req_psfp),
  .rb_addr           (rb_addr),
  .psf_rb_ack        (psf_rb_ack),
  .psf_rb_rdata      (psf_rb_rdata),
  .psf_rb_err        (psf_rb_err),
  .psf_st_valid      (psf_st_valid),
  .psf_st_filter     (psf_st_filter),
  .psf_st_flags      (psf_st_flags),
  .psf_irq_ev        (psf_irq_ev),
  .psf_hdr_drop      (psf_hdr_drop),
  .psf_hdr_ipv_valid (psf_hdr_ipv_valid),
  .psf_eof_drop      (psf_eof_drop),
  .psf_eof_yellow    (psf_eof_yellow)
);

bind vg_psfp_gates vg_psfp_gates_sva #(
  .GATES   (GATES),
  .GATE_LAT(GATE_LAT)
) u_vg_psfp_gates_sva (
  .clk         (clk),
  .rst_n       (rst_n),
  .gq_valid    (gq_valid),
  .gq_gate     (gq_gate),
  .ga_valid    (ga_valid),
  .ga_open     (ga_open),
  .ga_ipv_valid(ga_ipv_valid),
  .gc_valid    (gc_valid),
  .gc_gate     (gc_gate),
  .gc_len      (gc_len),
  .gc_ok_valid (gc_ok_valid),
  .gc_ok       (gc_ok),
  .rb_req      (rb_req),
  .gt_rb_ack   (gt_rb_ack),
  .gt_rb_err   (gt_rb_err)
);
