// Binds the stream filtering probe (dv/agents/vg_psfp_probe_if.sv) into vg_tsn_mac and hands
// it to the test package (vg_psfp_probe::vif). One vg_tsn_mac instance per bench.
module vg_psfp_probe_mod (
    input logic        clk_core,
    input logic        rxm_valid,
    input logic [63:0] rxm_data,
    input logic [ 3:0] rxm_nbytes,
    input logic        rxm_sof,
    input logic        rxm_eof,
    input logic        rxm_pmac,
    input logic [15:0] rxm_status,
    input logic [47:0] tsu_time_sec,
    input logic [29:0] tsu_time_ns,
    input logic        rb_req_psfp,
    input logic        rb_wr,
    input logic [11:0] rb_addr,
    input logic [31:0] rb_wdata
);
  vg_psfp_probe_if u_if (.clk(clk_core));
  assign u_if.rxm_valid = rxm_valid;
  assign u_if.rxm_data = rxm_data;
  assign u_if.rxm_nbytes = rxm_nbytes;
  assign u_if.rxm_sof = rxm_sof;
  assign u_if.rxm_eof = rxm_eof;
  assign u_if.rxm_pmac = rxm_pmac;
  assign u_if.rxm_status = rxm_status;
  assign u_if.sec = tsu_time_sec;
  assign u_if.ns = tsu_time_ns;
  assign u_if.rb_req = rb_req_psfp;
  assign u_if.rb_wr = rb_wr;
  assign u_if.rb_addr = rb_addr;
  assign u_if.rb_wdata = rb_wdata;
  initial vg_top_tests_pkg::vg_psfp_probe::vif = u_if;
endmodule

bind vg_tsn_mac vg_psfp_probe_mod u_vg_psfp_probe (
  .clk_core    (clk_core),
  .rxm_valid   (rxm_valid),
  .rxm_data    (rxm_data),
  .rxm_nbytes  (rxm_nbytes),
  .rxm_sof     (rxm_sof),
  .rxm_eof     (rxm_eof),
  .rxm_pmac    (rxm_pmac),
  .rxm_status  (rxm_status),
  .tsu_time_sec(tsu_time_sec),
  .tsu_time_ns (tsu_time_ns),
  .rb_req_psfp (rb_req[12]),
  .rb_wr       (rb_wr),
  .rb_addr     (rb_addr),
  .rb_wdata    (rb_wdata)
);
