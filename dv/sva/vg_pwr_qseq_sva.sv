// Bound checker for vg_pwr_qseq, the quiesce sequencer (power page, "Quiesce"). Bound into
// vg_pwr_qseq by dv/sva/pwr_ctl_bind.sv. Concurrent twins of the proved properties of
// dv/formal/vg_pwr_qseq_fv.sv (same "a_" labels): states and their outputs, the moves of RUN,
// DRAIN, QUIESCED and DENIED, accept and deny never together, accept only from DRAIN with the
// request, the drain inputs, at least Q_RTT_CYC DRAIN cycles before and no deny reason, deny
// only from DRAIN with a reason and the reasons of that cycle recorded (a wake event of the
// RUN cycle that saw the request is WAKE_PENDING in the first DRAIN cycle), QUIESCED and
// DENIED left only after the request falls, wake only while QUIESCED, the interrupt events,
// PWR_Q_BOUND from MAX_FRAME_LEN and the speed, the drain no longer than the bound, BOUND in the
// (PWR_Q_BOUND - Q_SYNC_CYC)-th DRAIN cycle and the accept time.
// Counted here from the page: the bound loaded in the last RUN cycle (bound_run), the DRAIN
// cycles before this one (drain_cnt), and a wake event (/S/ or PWR_WAKE) in the RUN cycle with
// the request high or earlier in this DRAIN (wake_seen). fc_active is the page's FC_ACTIVE,
// formed outside the cell. Q_SYNC_CYC: the page's synchronizer allowance (10 core cycles), by
// which the drain is shorter than PWR_Q_BOUND. Q_RTT_CYC: the page's round trip of the ingress
// stop (10 core cycles), the DRAIN cycles an accept needs before the deciding one.
module vg_pwr_qseq_sva #(
  parameter int Q_SYNC_CYC = 10,
  parameter int Q_RTT_CYC  = 10
) (
  // clock and reset
  input logic        clk,
  input logic        rst_n,
  // inputs of the sequencer
  input logic        q_req,
  input logic        gates_closed,
  input logic        ingress_stopped,
  input logic        egress_stopped,
  input logic        rx_sof_wake,
  input logic        wake_wr,
  input logic        host_new_frame,
  input logic        fc_active,
  input logic [13:0] max_len,
  input logic        speed_25g,
  // outputs of the sequencer
  input logic        stop_q,
  input logic        accept_q,
  input logic        deny_q,
  input logic        wake_q,
  input logic [ 1:0] state,
  input logic [ 2:0] reason_q,
  input logic [19:0] bound_q,
  input logic [19:0] time_q,
  input logic        ev_accept_q,
  input logic        ev_deny_q,
  input logic        ev_wake_q
);
  `include "vg_regmap.vh"

  localparam int BW = 20;
  localparam logic [BW-1:0] CNT_MAX = '1;
  localparam logic [BW-1:0] MARGIN = 20'd100;

  logic [BW-1:0] bound_run;
  logic [BW-1:0] drain_cnt;
  logic          wake_seen;

  wire           in_run = (state == VG_PWR_Q_RUN);
  wire           in_drain = (state == VG_PWR_Q_DRAIN);
  wire           in_quiesced = (state == VG_PWR_Q_QUIESCED);
  wire           in_denied = (state == VG_PWR_Q_DENIED);
  wire           wake_ev = rx_sof_wake || wake_wr;
  wire           r_wake = wake_seen || wake_ev || host_new_frame;
  // DRAIN cycles before this one plus the allowance, one bit wider so that nothing wraps
  wire  [  BW:0] drain_ext = {1'b0, drain_cnt} + (BW + 1)'(Q_SYNC_CYC);
  wire           r_bound = (drain_ext + 1'b1 == {1'b0, bound_run});
  wire           r_fc = fc_active;
  wire           rtt_done = (drain_cnt >= BW'(Q_RTT_CYC));
  wire           drained = gates_closed && ingress_stopped && egress_stopped && rtt_done;

  always_ff @(posedge clk) begin
    if (!rst_n || in_run) begin
      bound_run <= bound_q;
      drain_cnt <= '0;
    end else if (in_drain) begin
      if (drain_cnt != CNT_MAX) drain_cnt <= drain_cnt + 1'b1;
    end
  end

  // A wake event in the RUN cycle with the request high counts for the first DRAIN cycle, one in
  // a DRAIN cycle for the rest of this DRAIN.
  always_ff @(posedge clk) begin
    if (!rst_n) wake_seen <= 1'b0;
    else if (in_run) wake_seen <= q_req && wake_ev;
    else if (in_drain) wake_seen <= wake_seen || wake_ev;
    else wake_seen <= 1'b0;
  end

  // PWR_Q_BOUND from the page, from MAX_FRAME_LEN three cycles back and the speed two back.
  logic [13:0] len_q1;
  logic [13:0] len_q2;
  logic [13:0] len_q3;
  logic spd_q1;
  logic spd_q2;
  logic [1:0] since_rst;
  wire [19:0] frame_oct = 20'(len_q3) + 20'd20;
  wire  [19:0] exp_bound = (spd_q2 ? (frame_oct + 20'd7) / 20'd8
                                   : (frame_oct * 20'd5 + 20'd15) / 20'd16) + MARGIN;

  always_ff @(posedge clk) begin
    len_q1 <= max_len;
    len_q2 <= len_q1;
    len_q3 <= len_q2;
    spd_q1 <= speed_25g;
    spd_q2 <= spd_q1;
    if (!rst_n) since_rst <= '0;
    else if (since_rst != 2'd3) since_rst <= since_rst + 1'b1;
  end

  logic clk_edge_seen = 1'b0;
  always @(posedge clk) clk_edge_seen <= 1'b1;

  // ---- state, handshake, reasons, wake ----
  a_reset_values :
  assert property (@(posedge clk) clk_edge_seen && (!rst_n || $past(
      !rst_n
  )) |-> in_run && !accept_q && !deny_q && !wake_q && !stop_q)
  else $error("vg_pwr_qseq_sva: not in RUN with outputs low in reset or just after it");

  a_acc_deny_excl :
  assert property (@(posedge clk) !(accept_q && deny_q))
  else $error("vg_pwr_qseq_sva: accept and deny high together");

  a_accept_state :
  assert property (@(posedge clk) accept_q == in_quiesced)
  else $error("vg_pwr_qseq_sva: accept %0b in state %0d", accept_q, state);

  a_deny_state :
  assert property (@(posedge clk) deny_q == in_denied)
  else $error("vg_pwr_qseq_sva: deny %0b in state %0d", deny_q, state);

  a_stop_state :
  assert property (@(posedge clk) stop_q == (in_drain || in_quiesced))
  else $error("vg_pwr_qseq_sva: stop %0b in state %0d", stop_q, state);

  a_run_next :
  assert property (@(posedge clk) disable iff (!rst_n) in_run |=> state == ($past(
      q_req
  ) ? VG_PWR_Q_DRAIN : VG_PWR_Q_RUN))
  else $error("vg_pwr_qseq_sva: RUN moved to state %0d", state);

  a_drain_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) in_drain && !q_req |=> in_run)
  else $error("vg_pwr_qseq_sva: request fell in DRAIN, state %0d next", state);

  a_drain_deny :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_drain && q_req && (r_wake || r_fc) |=> in_denied)
  else $error("vg_pwr_qseq_sva: WAKE_PENDING or FC_ACTIVE in DRAIN, state %0d next", state);

  a_drain_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_drain && q_req && !r_wake && !r_fc && drained |=> in_quiesced || in_denied)
  else $error("vg_pwr_qseq_sva: drained, round trip done, no reason, state %0d next", state);

  a_drain_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_drain && q_req && !r_wake && !r_fc && !drained |=> in_drain || in_denied)
  else $error("vg_pwr_qseq_sva: left DRAIN undrained without a reason, state %0d", state);

  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_quiesced || in_denied |=> state == ($past(
      q_req
  ) ? $past(
      state
  ) : VG_PWR_Q_RUN))
  else $error("vg_pwr_qseq_sva: answer state %0d left to %0d", $past(state), state);

  a_accept_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      accept_q
  ) |-> $past(
      in_drain && q_req && drained && !r_wake && !r_fc
  ))
  else $error("vg_pwr_qseq_sva: accept rose outside a drained DRAIN without reason");

  a_deny_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      deny_q
  ) |-> $past(
      in_drain && q_req
  ) && reason_q != 3'd0 && reason_q[0] == $past(
      r_wake
  ) && reason_q[2] == $past(
      r_fc
  ))
  else $error("vg_pwr_qseq_sva: deny rose with reasons %03b", reason_q);

  a_reason_keep :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(deny_q) |-> $stable(reason_q))
  else $error("vg_pwr_qseq_sva: deny reasons changed without a deny");

  a_wake_state :
  assert property (@(posedge clk) wake_q |-> in_quiesced && accept_q)
  else $error("vg_pwr_qseq_sva: wake high in state %0d", state);

  a_wake_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      wake_q
  ) |-> $past(
      in_quiesced && wake_ev
  ))
  else $error("vg_pwr_qseq_sva: wake rose without a wake event in QUIESCED");

  a_wake_set :
  assert property (@(posedge clk) disable iff (!rst_n) in_quiesced && q_req && wake_ev |=> wake_q)
  else $error("vg_pwr_qseq_sva: wake event in QUIESCED did not raise wake");

  a_wake_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wake_q && q_req |=> wake_q)
  else $error("vg_pwr_qseq_sva: wake fell while the request is high");

  a_ev_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ev_accept_q == $rose(accept_q))
  else
    $error("vg_pwr_qseq_sva: QUIESCE_ACC event %0b, accept rise %0b", ev_accept_q, $rose(accept_q));

  a_ev_deny :
  assert property (@(posedge clk) disable iff (!rst_n) ev_deny_q == $rose(deny_q))
  else $error("vg_pwr_qseq_sva: QUIESCE_DENY event %0b, deny rise %0b", ev_deny_q, $rose(deny_q));

  a_ev_wake :
  assert property (@(posedge clk) disable iff (!rst_n) ev_wake_q == $rose(wake_q))
  else $error("vg_pwr_qseq_sva: WAKE event %0b, wake rise %0b", ev_wake_q, $rose(wake_q));

  // ---- bound and accept time ----
  a_bound_value :
  assert property (@(posedge clk) disable iff (!rst_n) since_rst == 2'd3 |-> bound_q == exp_bound)
  else $error("vg_pwr_qseq_sva: PWR_Q_BOUND %0d, expected %0d", bound_q, exp_bound);

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_drain |-> drain_ext < {1'b0, bound_run})
  else $error("vg_pwr_qseq_sva: DRAIN cycle %0d past the bound %0d", drain_cnt + 1, bound_run);

  a_bound_deny :
  assert property (@(posedge clk) disable iff (!rst_n) in_drain && q_req && r_bound |=> in_denied)
  else $error("vg_pwr_qseq_sva: bound reached in DRAIN, state %0d next", state);

  a_deny_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      deny_q
  ) |-> reason_q[1] == $past(
      r_bound
  ))
  else
    $error(
        "vg_pwr_qseq_sva: BOUND bit %0b at a deny, bound reached %0b", reason_q[1], $past(r_bound)
    );

  a_accept_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(accept_q) |-> !$past(r_bound))
  else $error("vg_pwr_qseq_sva: accept in the bound cycle");

  a_accept_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      accept_q
  ) |-> time_q == $past(
      drain_cnt
  ) + 20'd2)
  else $error("vg_pwr_qseq_sva: PWR_Q_TIME %0d, expected %0d", time_q, $past(drain_cnt) + 2);

  a_time_keep :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(accept_q) |-> $stable(time_q))
  else $error("vg_pwr_qseq_sva: PWR_Q_TIME changed without an accept");

endmodule
