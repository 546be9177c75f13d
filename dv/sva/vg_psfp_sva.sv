// Bound checker for the per-stream filtering and policing unit top (vg_psfp), from the port
// list and the sections "Classifier interface", "Statistics events", "Interrupt" and "Register
// map" of its unit page. Checks:
// - register bus: one answer per request; an answer only for a request in flight; a request
//   of offsets 0x000..0x7FF is answered exactly two cycles after it; the error flag and read
//   data only with the answer (read data zero otherwise, interface page "Core register bus");
// - statistics record: the filter index below FILTERS; MATCH in every record; exactly one of
//   SDU_PASS and SDU_DROP; with SDU_PASS exactly one of PASS and GATE_DROP, with SDU_DROP
//   neither; RED only with PASS; no undefined flag bit;
// - classifier results per context: an IPV only on a start result that does not discard; a
//   yellow end result never with a discard;
// - the record, the interrupt pulses and the register answer only in a cycle in which the gated
//   clock runs (masked with pwr_run_rxcls_core);
// - known values (no X) on the outputs out of reset.
// Cover points: every flag combination of the record, both interrupt causes, a yellow result.
module vg_psfp_sva #(
  parameter int FILTERS = 32
) (
  input logic       clk,
  input logic       dp_rst_n,
  input logic       pwr_run_rxcls_core,
  // register bus
  input logic       rb_req_psfp,
  input logic [11:0] rb_addr,
  input logic       psf_rb_ack,
  input logic [31:0] psf_rb_rdata,
  input logic       psf_rb_err,
  // statistics record and interrupt events
  input logic       psf_st_valid,
  input logic [4:0] psf_st_filter,
  input logic [7:0] psf_st_flags,
  input logic [1:0] psf_irq_ev,
  // classifier results
  input logic [1:0] psf_hdr_drop,
  input logic [1:0] psf_hdr_ipv_valid,
  input logic [1:0] psf_eof_drop,
  input logic [1:0] psf_eof_yellow
);
  localparam int MATCH = 0;
  localparam int PASS = 1;
  localparam int GATE_DROP = 2;
  localparam int SDU_PASS = 3;
  localparam int SDU_DROP = 4;
  localparam int RED = 5;

  int  rb_open_q;
  logic low_q1;
  logic low_q2;

  // Requests in flight (one access at a time on the core register bus).
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) rb_open_q <= 0;
    else rb_open_q <= rb_open_q + int'(rb_req_psfp) - int'(psf_rb_ack);
  end

  // A request of the low half (0x000..0x7FF) one and two cycles ago.
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      low_q1 <= 1'b0;
      low_q2 <= 1'b0;
    end else begin
      low_q1 <= rb_req_psfp && !rb_addr[11];
      low_q2 <= low_q1;
    end
  end

  a_rb_one :
  assert property (@(posedge clk) disable iff (!dp_rst_n) rb_open_q <= 1)
  else $error("vg_psfp_sva: %0d register requests in flight", rb_open_q);

  a_rb_ack_in_flight :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_rb_ack |-> (rb_open_q == 1 || rb_req_psfp))
  else $error("vg_psfp_sva: register answer without a request");

  a_rb_low_lat :
  assert property (@(posedge clk) disable iff (!dp_rst_n) low_q2 |-> psf_rb_ack)
  else $error("vg_psfp_sva: request of 0x000..0x7FF not answered two cycles after it");

  a_rb_err_with_ack :
  assert property (@(posedge clk) disable iff (!dp_rst_n) psf_rb_err |-> psf_rb_ack)
  else $error("vg_psfp_sva: register error flag without an answer");

  a_rb_rdata_zero :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !psf_rb_ack |-> psf_rb_rdata == 0)
  else $error("vg_psfp_sva: register read data not zero outside an answer");

  a_st_filter :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_st_valid |-> int'(psf_st_filter) < FILTERS)
  else $error("vg_psfp_sva: statistics record of filter %0d", psf_st_filter);

  a_st_match :
  assert property (@(posedge clk) disable iff (!dp_rst_n) psf_st_valid |-> psf_st_flags[MATCH])
  else $error("vg_psfp_sva: statistics record without MATCH (%02x)", psf_st_flags);

  a_st_sdu :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_st_valid |-> (psf_st_flags[SDU_PASS] != psf_st_flags[SDU_DROP]))
  else $error("vg_psfp_sva: statistics record flags %02x: not one of SDU_PASS, SDU_DROP",
              psf_st_flags);

  a_st_gate :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_st_valid |-> (psf_st_flags[SDU_PASS] ?
                                     (psf_st_flags[PASS] != psf_st_flags[GATE_DROP]) :
                                     (!psf_st_flags[PASS] && !psf_st_flags[GATE_DROP])))
  else $error("vg_psfp_sva: statistics record flags %02x: gate flags", psf_st_flags);

  a_st_red :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_st_valid && psf_st_flags[RED] |-> psf_st_flags[PASS])
  else $error("vg_psfp_sva: statistics record flags %02x: RED without PASS", psf_st_flags);

  a_st_undef :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   psf_st_valid |-> psf_st_flags[7:6] == 2'b00)
  else $error("vg_psfp_sva: statistics record flags %02x: undefined bit", psf_st_flags);

  a_hdr_ipv :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   (psf_hdr_ipv_valid & psf_hdr_drop) == 2'b00)
  else $error("vg_psfp_sva: start result with an IPV and a discard (%b, %b)", psf_hdr_ipv_valid,
              psf_hdr_drop);

  a_eof_yellow :
  assert property (@(posedge clk) disable iff (!dp_rst_n) (psf_eof_yellow & psf_eof_drop) == 2'b00)
  else $error("vg_psfp_sva: end result yellow and discarded (%b, %b)", psf_eof_yellow,
              psf_eof_drop);

  a_masked :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   (psf_st_valid || psf_irq_ev != 2'b00 || psf_rb_ack) |-> pwr_run_rxcls_core)
  else $error("vg_psfp_sva: record, interrupt or answer while the gated clock stops");

  a_known :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
                   !$isunknown({psf_st_valid, psf_irq_ev, psf_rb_ack, psf_hdr_drop, psf_eof_drop,
                                psf_eof_yellow, psf_hdr_ipv_valid}))
  else $error("vg_psfp_sva: unknown value on a control output");

  c_st_pass : cover property (@(posedge clk) psf_st_valid && psf_st_flags == 8'h0b);
  c_st_gate_drop : cover property (@(posedge clk) psf_st_valid && psf_st_flags == 8'h0d);
  c_st_sdu_drop : cover property (@(posedge clk) psf_st_valid && psf_st_flags == 8'h11);
  c_st_red : cover property (@(posedge clk) psf_st_valid && psf_st_flags == 8'h2b);
  c_irq_blocked : cover property (@(posedge clk) psf_irq_ev[0]);
  c_irq_closed : cover property (@(posedge clk) psf_irq_ev[1]);
  c_yellow : cover property (@(posedge clk) psf_eof_yellow != 2'b00);
endmodule
