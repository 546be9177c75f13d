// Bound checker for the stream gates (vg_psfp_gates), from the stream gate interface and the
// port list of the psfp unit page. Checks:
// - fixed latency, no handshake: an answer (ga_valid) exactly GATE_LAT cycles after each
//   query (gq_valid) and never otherwise; a charge answer (gc_ok_valid) exactly GATE_LAT cycles
//   after each charge (gc_valid) and never otherwise;
// - the gate index of a query and of a charge below GATES; a charge of at least one octet;
// - register sub-window: one answer per request, none without a request in flight, the error
//   flag only with the answer;
// - known values on the answers out of reset.
// Cover points: an open and a closed answer, an answer with an IPV, a refused charge.
module vg_psfp_gates_sva #(
  parameter int GATES    = 8,
  parameter int GATE_LAT = 2
) (
  input logic        clk,
  input logic        rst_n,
  input logic        gq_valid,
  input logic [2:0]  gq_gate,
  input logic        ga_valid,
  input logic        ga_open,
  input logic        ga_ipv_valid,
  input logic        gc_valid,
  input logic [2:0]  gc_gate,
  input logic [13:0] gc_len,
  input logic        gc_ok_valid,
  input logic        gc_ok,
  input logic        rb_req,
  input logic        gt_rb_ack,
  input logic        gt_rb_err
);
  logic [GATE_LAT-1:0] q_pipe;
  logic [GATE_LAT-1:0] c_pipe;
  int rb_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_pipe <= '0;
      c_pipe <= '0;
      rb_open_q <= 0;
    end else begin
      q_pipe <= {q_pipe, gq_valid};
      c_pipe <= {c_pipe, gc_valid};
      rb_open_q <= rb_open_q + int'(rb_req) - int'(gt_rb_ack);
    end
  end

  a_ga_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ga_valid == q_pipe[GATE_LAT-1])
  else $error("vg_psfp_gates_sva: ga_valid %0d, query %0d cycles before %0d", ga_valid, GATE_LAT,
              q_pipe[GATE_LAT-1]);

  a_gc_lat :
  assert property (@(posedge clk) disable iff (!rst_n) gc_ok_valid == c_pipe[GATE_LAT-1])
  else $error("vg_psfp_gates_sva: gc_ok_valid %0d, charge %0d cycles before %0d", gc_ok_valid,
              GATE_LAT, c_pipe[GATE_LAT-1]);

  a_gq_gate :
  assert property (@(posedge clk) disable iff (!rst_n) gq_valid |-> int'(gq_gate) < GATES)
  else $error("vg_psfp_gates_sva: query of gate %0d", gq_gate);

  a_gc_gate :
  assert property (@(posedge clk) disable iff (!rst_n) gc_valid |-> int'(gc_gate) < GATES)
  else $error("vg_psfp_gates_sva: charge of gate %0d", gc_gate);

  a_gc_len :
  assert property (@(posedge clk) disable iff (!rst_n) gc_valid |-> gc_len != 0)
  else $error("vg_psfp_gates_sva: charge of zero octets");

  a_rb_one :
  assert property (@(posedge clk) disable iff (!rst_n) rb_open_q <= 1 && rb_open_q >= 0)
  else $error("vg_psfp_gates_sva: %0d register requests in flight", rb_open_q);

  a_rb_ack :
  assert property (@(posedge clk) disable iff (!rst_n) gt_rb_ack |-> (rb_open_q == 1 || rb_req))
  else $error("vg_psfp_gates_sva: register answer without a request");

  a_rb_err :
  assert property (@(posedge clk) disable iff (!rst_n) gt_rb_err |-> gt_rb_ack)
  else $error("vg_psfp_gates_sva: register error flag without an answer");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({ga_valid, gc_ok_valid, gt_rb_ack}) &&
                   (!ga_valid || !$isunknown({ga_open, ga_ipv_valid})) &&
                   (!gc_ok_valid || !$isunknown(gc_ok)))
  else $error("vg_psfp_gates_sva: unknown value on an answer");

  c_open : cover property (@(posedge clk) ga_valid && ga_open);
  c_closed : cover property (@(posedge clk) ga_valid && !ga_open);
  c_ipv : cover property (@(posedge clk) ga_valid && ga_ipv_valid);
  c_refused : cover property (@(posedge clk) gc_ok_valid && !gc_ok);
endmodule
