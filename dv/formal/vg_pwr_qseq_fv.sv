// Formal harness for vg_pwr_qseq, the quiesce sequencer (SymbiYosys, vg_pwr_qseq.sby), written
// from the power page, "Quiesce". Every input is free in every cycle (request, drain state,
// wake and deny sources, MAX_FRAME_LEN and speed). Every assertion is an immediate assertion of
// one expression, clocked, on values registered here where a property looks one cycle back.
// Each one has a concurrent twin in dv/sva/vg_pwr_qseq_sva.sv (named after the "a_" label).
// Counted here from the page, not from the design: the bound taken in the last RUN cycle
// (bound_run), the DRAIN cycles before this one (drain_cnt), and a wake event (/S/ or PWR_WAKE)
// seen after the request: in the RUN cycle in which the request is high (the cycle that first
// sees it, which moves to DRAIN) or in an earlier cycle of this DRAIN (wake_seen). In a DRAIN
// cycle the deny reasons are then
//   WAKE_PENDING: wake_seen, /S/ seen, PWR_WAKE written or host TVALID after the ingress stop;
//   BOUND:        this is the (bound_run - Q_SYNC_CYC)-th DRAIN cycle;
//   FC_ACTIVE:    the cell's fc_active input (the page's FC_ACTIVE, formed outside the cell:
//                 some rxc_fc_xoff bit set while automatic flow control is on);
// and the block counts as drained when every gate is closed, the ingress and the egress have
// stopped and at least Q_RTT_CYC DRAIN cycles came before this one.
// PROPS selects the property group of a task: 0 the state, handshake, reason and wake
// properties, 1 the bound (PWR_Q_BOUND from MAX_FRAME_LEN and the speed) and the accept time.
// Q_SYNC_CYC is the page's synchronizer allowance (10 core cycles): the bound counter reaches
// zero in the (PWR_Q_BOUND - Q_SYNC_CYC)-th DRAIN cycle, which denies with BOUND. Q_RTT_CYC is
// the page's round trip of the ingress stop (10 core cycles), the DRAIN cycles an accept needs
// before the deciding one.
// Lint waivers: the harness registers start from declared initial values, which the formal
// tools take as the initial state (PROCASSINIT); rst_n is the cell's asynchronous reset and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_pwr_qseq_fv #(
  parameter int PROPS      = 0,
  parameter int Q_SYNC_CYC = 10,
  parameter int Q_RTT_CYC  = 10
) (
  input logic        clk,
  input logic        rst_n,
  input logic        q_req,
  input logic        gates_closed,
  input logic        ingress_stopped,
  input logic        egress_stopped,
  input logic        rx_sof_wake,
  input logic        wake_wr,
  input logic        host_new_frame,
  input logic        fc_active,
  input logic [13:0] max_len,
  input logic        speed_25g
);
  `include "vg_regmap.vh"

  localparam int BW = 20;
  localparam logic [BW-1:0] CNT_MAX = '1;
  localparam logic [BW-1:0] MARGIN = 20'd100;

  logic          stop_q;
  logic          accept_q;
  logic          deny_q;
  logic          wake_q;
  logic [   1:0] state;
  logic [   2:0] reason_q;
  logic [BW-1:0] bound_q;
  logic [BW-1:0] time_q;
  logic          ev_accept_q;
  logic          ev_deny_q;
  logic          ev_wake_q;

  vg_pwr_qseq u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .q_req          (q_req),
    .gates_closed   (gates_closed),
    .ingress_stopped(ingress_stopped),
    .egress_stopped (egress_stopped),
    .rx_sof_wake    (rx_sof_wake),
    .wake_wr        (wake_wr),
    .host_new_frame (host_new_frame),
    .fc_active      (fc_active),
    .max_len        (max_len),
    .speed_25g      (speed_25g),
    .stop_q         (stop_q),
    .accept_q       (accept_q),
    .deny_q         (deny_q),
    .wake_q         (wake_q),
    .state          (state),
    .reason_q       (reason_q),
    .bound_q        (bound_q),
    .time_q         (time_q),
    .ev_accept_q    (ev_accept_q),
    .ev_deny_q      (ev_deny_q),
    .ev_wake_q      (ev_wake_q)
  );

  // ---- counted from the page ----
  logic [BW-1:0] bound_run;  // PWR_Q_BOUND as loaded in the last RUN cycle
  logic [BW-1:0] drain_cnt;  // DRAIN cycles before this one
  logic          wake_seen;  // a wake event in the request's RUN cycle or earlier in this DRAIN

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

  always @(posedge clk) begin
    if (!rst_n || in_run) begin
      bound_run <= bound_q;
      drain_cnt <= '0;
    end else if (in_drain) begin
      if (drain_cnt != CNT_MAX) drain_cnt <= drain_cnt + 1'b1;
    end
  end

  // A wake event in the RUN cycle with the request high counts for the first DRAIN cycle, one in
  // a DRAIN cycle for the rest of this DRAIN.
  always @(posedge clk) begin
    if (!rst_n) wake_seen <= 1'b0;
    else if (in_run) wake_seen <= q_req && wake_ev;
    else if (in_drain) wake_seen <= wake_seen || wake_ev;
    else wake_seen <= 1'b0;
  end

  // PWR_Q_BOUND from the page: (L + 20) / 8 at 25G, (L + 20) * 5 / 16 at 10G, rounded up, plus
  // 100, from MAX_FRAME_LEN three cycles back and the speed two cycles back.
  logic [13:0] len_q1;
  logic [13:0] len_q2;
  logic [13:0] len_q3;
  logic spd_q1;
  logic spd_q2;
  logic [1:0] since_rst;  // cycles out of reset, saturating at 3
  wire [19:0] frame_oct = 20'(len_q3) + 20'd20;
  wire  [19:0] exp_bound = (spd_q2 ? (frame_oct + 20'd7) / 20'd8
                                   : (frame_oct * 20'd5 + 20'd15) / 20'd16) + MARGIN;

  always @(posedge clk) begin
    len_q1 <= max_len;
    len_q2 <= len_q1;
    len_q3 <= len_q2;
    spd_q1 <= speed_25g;
    spd_q2 <= spd_q1;
    if (!rst_n) since_rst <= '0;
    else if (since_rst != 2'd3) since_rst <= since_rst + 1'b1;
  end

  // ---- values of the previous cycle ----
  logic          init_q = 1'b1;
  logic          past_valid_q = 1'b0;
  logic          rst_n_q;
  logic          req_q;
  logic [   1:0] state_q;
  logic          accept_q_q;
  logic          deny_q_q;
  logic          wake_q_q;
  logic          wake_ev_q;
  logic          drained_q;
  logic          r_wake_q;
  logic          r_bound_q;
  logic          r_fc_q;
  logic [   2:0] reason_q_q;
  logic [BW-1:0] time_q_q;
  logic [BW-1:0] drain_cnt_q;

  always @(posedge clk) begin
    init_q       <= 1'b0;
    past_valid_q <= 1'b1;
    rst_n_q      <= rst_n;
    req_q        <= q_req;
    state_q      <= state;
    accept_q_q   <= accept_q;
    deny_q_q     <= deny_q;
    wake_q_q     <= wake_q;
    wake_ev_q    <= wake_ev;
    drained_q    <= drained;
    r_wake_q     <= r_wake;
    r_bound_q    <= r_bound;
    r_fc_q       <= r_fc;
    reason_q_q   <= reason_q;
    time_q_q     <= time_q;
    drain_cnt_q  <= drain_cnt;
  end

  wire past_ok = past_valid_q && rst_n_q && rst_n;
  wire was_run = (state_q == VG_PWR_Q_RUN);
  wire was_drain = (state_q == VG_PWR_Q_DRAIN);
  wire was_answered = (state_q == VG_PWR_Q_QUIESCED) || (state_q == VG_PWR_Q_DENIED);
  wire accept_rose = accept_q && !accept_q_q;
  wire deny_rose = deny_q && !deny_q_q;

  // ---- environment ----
  always @* begin
    if (init_q) assume (!rst_n);
  end

  // ---- properties: state, handshake, reasons, wake ----
  always @(posedge clk) begin
    if (PROPS == 0) begin
      // a_reset_values: RUN, no answer, no wake, no stop in reset and the cycle after it
      assert (!past_valid_q || (rst_n && rst_n_q) ||
              (in_run && !accept_q && !deny_q && !wake_q && !stop_q));
      // a_acc_deny_excl: accept and deny never together
      assert (!(accept_q && deny_q));
      // a_accept_state: accept exactly in QUIESCED
      assert (accept_q == in_quiesced);
      // a_deny_state: deny exactly in DENIED
      assert (deny_q == in_denied);
      // a_stop_state: the stops (and the skip of the hold) exactly in DRAIN and QUIESCED
      assert (stop_q == (in_drain || in_quiesced));
      // a_run_next: RUN moves to DRAIN on the request, else stays
      assert (!past_ok || !was_run || state == (req_q ? VG_PWR_Q_DRAIN : VG_PWR_Q_RUN));
      // a_drain_withdrawn: a request that falls in DRAIN returns to RUN without an answer
      assert (!past_ok || !was_drain || req_q || in_run);
      // a_drain_deny: in DRAIN a WAKE_PENDING (a wake event of the request's RUN cycle
      // included) or FC_ACTIVE reason denies, over accept
      assert (!past_ok || !was_drain || !req_q || !(r_wake_q || r_fc_q) || in_denied);
      // a_drain_accept: in DRAIN with neither of those reasons, drained (every gate closed,
      // ingress and egress stopped, at least Q_RTT_CYC DRAIN cycles before) accepts (or BOUND
      // denies: proved in the bound task)
      assert (!past_ok || !was_drain || !req_q || r_wake_q || r_fc_q || !drained_q ||
              in_quiesced || in_denied);
      // a_drain_stay: in DRAIN with neither reason and not drained (a drain input low, or
      // fewer than Q_RTT_CYC DRAIN cycles before), DRAIN goes on (or BOUND denies)
      assert (!past_ok || !was_drain || !req_q || r_wake_q || r_fc_q || drained_q ||
              in_drain || in_denied);
      // a_answer_held: QUIESCED and DENIED stay while the request is high, then RUN
      assert (!past_ok || !was_answered || state == (req_q ? state_q : VG_PWR_Q_RUN));
      // a_accept_rise: accept rises only from DRAIN, with the request, drained (the round trip
      // included), and no WAKE_PENDING or FC_ACTIVE reason (no BOUND: the bound task)
      assert (!past_ok || !accept_rose || (was_drain && req_q && drained_q && !r_wake_q &&
                                            !r_fc_q));
      // a_deny_rise: deny rises only from DRAIN, with the request and some reason; the
      // WAKE_PENDING and FC_ACTIVE bits recorded are those of the deciding cycle, WAKE_PENDING
      // with a wake event of the request's RUN cycle in the first DRAIN cycle (BOUND: the bound
      // task)
      assert (!past_ok || !deny_rose || (was_drain && req_q && reason_q != 3'd0 &&
                                          reason_q[0] == r_wake_q && reason_q[2] == r_fc_q));
      // a_reason_keep: the recorded reasons change only at a deny
      assert (!past_ok || deny_rose || reason_q == reason_q_q);
      // a_wake_state: wake only while QUIESCED (with accept)
      assert (!wake_q || (in_quiesced && accept_q));
      // a_wake_rise: wake rises only in QUIESCED, with the request, on /S/ or a PWR_WAKE write
      assert (!past_ok || wake_q_q || !wake_q || (state_q == VG_PWR_Q_QUIESCED && wake_ev_q));
      // a_wake_set: a wake event in QUIESCED with the request held raises wake
      assert (!past_ok || state_q != VG_PWR_Q_QUIESCED || !req_q || !wake_ev_q || wake_q);
      // a_wake_hold: wake stays while the request is high
      assert (!past_ok || !wake_q_q || !req_q || wake_q);
      // a_ev_accept: the QUIESCE_ACC event is the rise of accept
      assert (!past_ok || ev_accept_q == accept_rose);
      // a_ev_deny: the QUIESCE_DENY event is the rise of deny
      assert (!past_ok || ev_deny_q == deny_rose);
      // a_ev_wake: the WAKE event is the rise of wake
      assert (!past_ok || ev_wake_q == (wake_q && !wake_q_q));
    end
  end

  // ---- properties: bound and accept time ----
  always @(posedge clk) begin
    if (PROPS == 1) begin
      // a_bound_value: PWR_Q_BOUND from MAX_FRAME_LEN and the speed
      assert (!rst_n || since_rst != 2'd3 || bound_q == exp_bound);
      // a_drain_bound: no DRAIN cycle after the (bound_run - Q_SYNC_CYC)-th, so DRAIN never
      // lasts more than PWR_Q_BOUND cycles
      assert (!rst_n || !in_drain || drain_ext < {1'b0, bound_run});
      // a_bound_deny: in DRAIN the BOUND cycle denies (unless the request fell)
      assert (!past_ok || !was_drain || !req_q || !r_bound_q || in_denied);
      // a_deny_bound: the BOUND bit recorded at a deny is that of the deciding cycle
      assert (!past_ok || !deny_rose || reason_q[1] == r_bound_q);
      // a_accept_bound: no accept in the BOUND cycle
      assert (!past_ok || !accept_rose || !r_bound_q);
      // a_accept_time: PWR_Q_TIME is the cycles from the first request cycle to accept
      assert (!past_ok || !accept_rose || time_q == drain_cnt_q + 20'd2);
      // a_time_keep: PWR_Q_TIME changes only at an accept
      assert (!past_ok || accept_rose || time_q == time_q_q);
      // Lemmas on the design's counters, which make the properties above inductive for the
      // k-induction of this task (no twin; the properties above carry them in simulation):
      // l_bound_range: PWR_Q_BOUND and its loaded copy within 100 .. 100 + 2**14 - 1
      assert (bound_q >= MARGIN && bound_q <= MARGIN + 20'h3fff);
      assert (!past_valid_q || (bound_run >= MARGIN && bound_run <= MARGIN + 20'h3fff));
      // l_drain_load: the load of the bound counter is PWR_Q_BOUND - Q_SYNC_CYC - 1
      assert (u_dut.drain_q == bound_q - BW'(Q_SYNC_CYC) - 1'b1);
      // l_cnt_drain: in DRAIN the bound count-down is the bound less the DRAIN cycles so far
      assert (!rst_n || !in_drain || u_dut.cnt_q == bound_run - 1'b1 - BW'(Q_SYNC_CYC) - drain_cnt);
      // l_time_drain: in DRAIN the time counter is the DRAIN cycles so far plus 2
      assert (!rst_n || !in_drain || u_dut.tcnt_q == drain_cnt + 20'd2);
    end
  end

endmodule
