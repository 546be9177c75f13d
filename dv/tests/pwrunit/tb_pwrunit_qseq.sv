// Unit bench of vg_pwr_qseq, the quiesce sequencer (power page, "Quiesce"). Random stimulus in
// rounds of the four-phase handshake: a RUN gap, the request, a drain whose inputs (gates
// closed, ingress and egress stopped) come after a random delay or never, wake pulses (/S/,
// PWR_WAKE), host TVALID after the ingress stop and flow control at per-round rates, the
// request held past the answer (wake events in QUIESCED) or withdrawn in DRAIN, MAX_FRAME_LEN
// and the speed changed between and inside rounds, reset in some rounds. The checks are the
// concurrent properties of the bound checker vg_pwr_qseq_sva (dv/sva/pwr_ctl_bind.sv), the
// twins of the formal proof: a firing one stops the run with $error. The bench counts, from the
// ports, the cases those properties speak of (accepts, denies by each reason and by several,
// denies by the bound alone, drained in the bound cycle, withdrawn drains, wakes by /S/ and by
// PWR_WAKE, a bound change inside a round, reset in DRAIN, a wake event in the RUN cycle that
// sees the request with no other reason in the first DRAIN cycle, drained with no reason before
// the page's round trip of Q_RTT_CYC (10) DRAIN cycles, accepts in the first cycle the round
// trip allows) and fails if one was never reached.
// Inputs change on the falling edge; the counts are taken at the rising edge.
// Prints TEST PASSED or TEST FAILED: <reason>.
// Lint waivers for this bench: monitors count with blocking assignments at clock edges
// (BLKSEQ); reset drives the asynchronous reset of the cell and is sampled here (SYNCASYNCNET).
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module tb_pwrunit_qseq;
  timeunit 1ps; timeprecision 1fs;
  `include "vg_regmap.vh"

  localparam real HALF_PS = 1280.0;  // 390.625 MHz
  localparam int ROUNDS = 1500;
  localparam int WATCHDOG_CYCLES = 5_000_000;
  localparam int MIN_CASES = 5;
  localparam int Q_RTT_CYC = 10;  // the page's round trip: DRAIN cycles before an accept

  logic        clk;
  logic        rst_n;
  logic        q_req;
  logic        gates_closed;
  logic        ingress_stopped;
  logic        egress_stopped;
  logic        rx_sof_wake;
  logic        wake_wr;
  logic        host_new_frame;
  logic        fc_active;
  logic [13:0] max_len;
  logic        speed_25g;
  logic        stop_q;
  logic        accept_q;
  logic        deny_q;
  logic        wake_q;
  logic [ 1:0] state;
  logic [ 2:0] reason_q;
  logic [19:0] bound_q;
  logic [19:0] time_q;
  logic        ev_accept_q;
  logic        ev_deny_q;
  logic        ev_wake_q;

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

  initial begin
    clk = 1'b0;
    forever #(HALF_PS) clk = ~clk;
  end

  // ---- cases counted at the rising edge, from the ports ----
  int            n_accept;
  int            n_deny_wake;
  int            n_deny_bound_only;
  int            n_deny_fc;
  int            n_deny_multi;
  int            n_withdrawn;
  int            n_wake_sof;
  int            n_wake_wr;
  int            n_bound_change;  // PWR_Q_BOUND changed while not in RUN
  int            n_reset_drain;
  int            n_bound_drained;  // deny with BOUND in a cycle in which the block was drained
  int            n_first_wake;  // first DRAIN cycle: only the RUN cycle's wake event as reason
  int            n_drained_early;  // drained, no reason, fewer than Q_RTT_CYC DRAIN cycles before
  int            n_accept_rtt;  // accept decided with exactly Q_RTT_CYC DRAIN cycles before
  int            drain_cyc;  // DRAIN cycles before this one
  logic          run_wake_prev;  // a wake event in the RUN cycle with the request high
  logic          drained_prev;
  longint        cycles;
  logic   [ 1:0] state_prev;
  logic          accept_prev;
  logic          deny_prev;
  logic          wake_prev;
  logic          sof_prev;
  logic          wr_prev;
  logic          rst_prev;
  logic   [19:0] bound_prev;

  always @(posedge clk) begin
    cycles++;
    if (rst_n && rst_prev) begin
      if (accept_q && !accept_prev) n_accept++;
      if (deny_q && !deny_prev) begin
        if (reason_q[0]) n_deny_wake++;
        if (reason_q == 3'b010) n_deny_bound_only++;
        if (reason_q[2]) n_deny_fc++;
        if (reason_q[1] && drained_prev) n_bound_drained++;
        if (reason_q != 3'b001 && reason_q != 3'b010 && reason_q != 3'b100) n_deny_multi++;
      end
      if (state_prev == VG_PWR_Q_DRAIN && state == VG_PWR_Q_RUN) n_withdrawn++;
      if (wake_q && !wake_prev && sof_prev) n_wake_sof++;
      if (wake_q && !wake_prev && wr_prev && !sof_prev) n_wake_wr++;
      if (state != VG_PWR_Q_RUN && bound_q != bound_prev) n_bound_change++;
      if (accept_q && !accept_prev && time_q == 20'(Q_RTT_CYC + 2)) n_accept_rtt++;
      if (state == VG_PWR_Q_DRAIN && q_req && !fc_active && !host_new_frame) begin
        if (run_wake_prev && !rx_sof_wake && !wake_wr) n_first_wake++;
        if (!run_wake_prev && !rx_sof_wake && !wake_wr && drain_cyc < Q_RTT_CYC &&
            gates_closed && ingress_stopped && egress_stopped)
          n_drained_early++;
      end
    end
    run_wake_prev = rst_n && state == VG_PWR_Q_RUN && q_req && (rx_sof_wake || wake_wr);
    drain_cyc = (rst_n && state == VG_PWR_Q_DRAIN) ? drain_cyc + 1 : 0;
    if (!rst_n && rst_prev && state_prev == VG_PWR_Q_DRAIN) n_reset_drain++;
    state_prev  = state;
    accept_prev = accept_q;
    deny_prev   = deny_q;
    wake_prev   = wake_q;
    sof_prev    = rx_sof_wake;
    wr_prev     = wake_wr;
    rst_prev    = rst_n;
    bound_prev  = bound_q;
    drained_prev = gates_closed && ingress_stopped && egress_stopped;
  end

  // ---- stimulus ----
  int r_ev_pm;  // wake pulse chance per cycle in DRAIN, per mille
  int r_q_ev_pm;  // wake pulse chance per cycle in QUIESCED, per mille
  int r_fc_pm;  // flow control rise chance per cycle, per mille
  int r_host_pm;  // host TVALID rise chance per cycle, per mille
  int r_drain_at;  // cycle of the round from which the block is drained (-1: never)
  int r_len_change_pm;  // MAX_FRAME_LEN or speed change chance per cycle, per mille
  int round_cyc;

  function automatic logic [13:0] rand_len();
    int sel;
    sel = $urandom_range(0, 19);
    if (sel < 14) return 14'($urandom_range(64, 400));
    if (sel < 18) return 14'd1518;
    if (sel < 19) return 14'($urandom_range(401, 9216));
    return 14'($urandom_range(0, 16383));
  endfunction

  // One cycle of the drain side and the event sources (at the falling edge).
  task automatic drive_cycle(bit in_answer);
    @(negedge clk);
    round_cyc++;
    rx_sof_wake = 1'b0;
    wake_wr     = 1'b0;
    if ($urandom_range(0, 999) < (in_answer ? r_q_ev_pm : r_ev_pm)) begin
      if ($urandom_range(0, 1) == 0) rx_sof_wake = 1'b1;
      else wake_wr = 1'b1;
      if ($urandom_range(0, 9) == 0) begin
        rx_sof_wake = 1'b1;
        wake_wr     = 1'b1;
      end
    end
    if (fc_active) fc_active = ($urandom_range(0, 19) != 0);
    else fc_active = ($urandom_range(0, 999) < r_fc_pm);
    // a pause arriving with the wake event: two reasons in one cycle
    if ((rx_sof_wake || wake_wr) && $urandom_range(0, 3) == 0) fc_active = 1'b1;
    if (host_new_frame) host_new_frame = ($urandom_range(0, 9) != 0);
    else host_new_frame = ($urandom_range(0, 999) < r_host_pm);
    if (r_drain_at >= 0 && round_cyc >= r_drain_at) begin
      gates_closed    = ($urandom_range(0, 19) != 0);
      ingress_stopped = ($urandom_range(0, 19) != 0);
      egress_stopped  = ($urandom_range(0, 19) != 0);
    end else begin
      // not drained: at least one of the three low (the others at random)
      gates_closed    = 1'($urandom());
      ingress_stopped = 1'($urandom());
      egress_stopped  = 1'($urandom());
      case ($urandom_range(
          0, 2
      ))
        0: gates_closed = 1'b0;
        1: ingress_stopped = 1'b0;
        default: egress_stopped = 1'b0;
      endcase
    end
    if ($urandom_range(0, 999) < r_len_change_pm) begin
      if ($urandom_range(0, 1) == 0) max_len = rand_len();
      else speed_25g = !speed_25g;
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_round();
    int gap;
    int withdraw_at;
    int after;
    int sel;
    int limit;
    round_cyc = 0;
    sel = $urandom_range(0, 9);
    // rates of this round: quiet (no reason), rare or frequent events
    r_ev_pm   = (sel < 5) ? 0 : (sel < 8) ? 2 : 30;
    // flow control: none, rare, or rising only late in the drain (with the bound)
    r_fc_pm   = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 10) : 0;
    r_host_pm = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 10) : 0;
    r_q_ev_pm = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(5, 50);
    r_drain_at = ($urandom_range(0, 3) == 0) ? -1 : $urandom_range(0, 250);
    r_len_change_pm = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 20) : 0;
    if ($urandom_range(0, 1) == 0) begin
      max_len   = rand_len();
      speed_25g = 1'($urandom());
    end
    withdraw_at = ($urandom_range(0, 6) == 0) ? $urandom_range(1, 40) : -1;
    // RUN gap with the request low
    gap = $urandom_range(1, 12);
    q_req = 1'b0;
    repeat (gap) drive_cycle(1'b0);
    // request until an answer (or withdrawn), then held a while; in some rounds the block
    // is drained just around the cycle in which the bound runs out (PWR_Q_BOUND less the
    // page's synchronizer allowance of 10 cycles, from the port)
    if ($urandom_range(0, 7) == 0) begin
      r_drain_at = round_cyc + int'(bound_q) - 10 + $urandom_range(0, 3) - 2;
    end
    q_req = 1'b1;
    // in some rounds a wake event in the RUN cycle that first sees the request
    if ($urandom_range(0, 7) == 0) begin
      if ($urandom_range(0, 1) == 0) rx_sof_wake = 1'b1;
      else wake_wr = 1'b1;
    end
    limit = 20000;
    while (!(accept_q || deny_q) && limit > 0) begin
      drive_cycle(1'b0);
      limit--;
      if (withdraw_at >= 0 && round_cyc >= gap + withdraw_at) break;
      if ($urandom_range(0, 1999) == 0) begin
        do_reset();
        break;
      end
    end
    after = $urandom_range(0, 60);
    repeat (after) drive_cycle(1'b1);
    q_req = 1'b0;
    repeat ($urandom_range(1, 4)) drive_cycle(1'b0);
  endtask

  initial begin
    n_accept          = 0;
    n_deny_wake       = 0;
    n_deny_bound_only = 0;
    n_deny_fc         = 0;
    n_deny_multi      = 0;
    n_withdrawn       = 0;
    n_wake_sof        = 0;
    n_wake_wr         = 0;
    n_bound_change    = 0;
    n_reset_drain     = 0;
    n_bound_drained   = 0;
    n_first_wake      = 0;
    n_drained_early   = 0;
    n_accept_rtt      = 0;
    drain_cyc         = 0;
    run_wake_prev     = 1'b0;
    drained_prev      = 1'b0;
    cycles            = 0;
    state_prev        = VG_PWR_Q_RUN;
    accept_prev       = 1'b0;
    deny_prev         = 1'b0;
    wake_prev         = 1'b0;
    sof_prev          = 1'b0;
    wr_prev           = 1'b0;
    rst_prev          = 1'b0;
    bound_prev        = '0;
    q_req             = 1'b0;
    gates_closed      = 1'b0;
    ingress_stopped   = 1'b0;
    egress_stopped    = 1'b0;
    rx_sof_wake       = 1'b0;
    wake_wr           = 1'b0;
    host_new_frame    = 1'b0;
    fc_active         = 1'b0;
    max_len           = 14'd1518;
    speed_25g         = 1'b1;
    round_cyc         = 0;
    r_ev_pm           = 0;
    r_q_ev_pm         = 0;
    r_fc_pm           = 0;
    r_host_pm         = 0;
    r_drain_at        = -1;
    r_len_change_pm   = 0;
    // a falling reset edge after time 0 resets the random initial state before the first edge
    rst_n             = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (ROUNDS) run_round();
    repeat (4) @(posedge clk);
    $display("cases: accept %0d deny_wake %0d deny_bound_only %0d deny_fc %0d deny_multi %0d",
             n_accept, n_deny_wake, n_deny_bound_only, n_deny_fc, n_deny_multi);
    $display("cases: withdrawn %0d wake_sof %0d wake_wr %0d bound_change %0d reset_drain %0d",
             n_withdrawn, n_wake_sof, n_wake_wr, n_bound_change, n_reset_drain);
    $display("cases: bound_drained %0d first_wake %0d drained_early %0d accept_rtt %0d",
             n_bound_drained, n_first_wake, n_drained_early, n_accept_rtt);
    $display("cycles %0d", cycles);
    if (n_accept < MIN_CASES || n_deny_wake < MIN_CASES || n_deny_bound_only < MIN_CASES ||
        n_deny_fc < MIN_CASES || n_deny_multi < MIN_CASES || n_withdrawn < MIN_CASES ||
        n_wake_sof < MIN_CASES || n_wake_wr < MIN_CASES || n_bound_change < 1 ||
        n_reset_drain < 1 || n_bound_drained < MIN_CASES || n_first_wake < MIN_CASES ||
        n_drained_early < MIN_CASES || n_accept_rtt < MIN_CASES) begin
      $display("TEST FAILED: a case of the properties was not reached (counts above)");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog, not done after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
