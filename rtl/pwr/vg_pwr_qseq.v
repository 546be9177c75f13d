// Quiesce sequencer in clk_core (power page, "Quiesce"): states RUN, DRAIN, QUIESCED, DENIED
// of the four-phase handshake, the drain bound from MAX_FRAME_LEN and the speed, the accept
// time, the wake level and the interrupt events.
// Latency: the request (already synchronized) moves RUN to DRAIN on the next edge; accept or
// deny rise one edge after the cycle that decides them; a wake event in QUIESCED raises wake on
// the next edge. The bound follows a MAX_FRAME_LEN or speed change 3 cycles later.
// Ordering: in DRAIN a deny reason (a wake event of this very cycle, or of the RUN cycle that saw
// the request, included) wins over accept; accept waits Q_RTT_CYC DRAIN cycles. The bound counter
// loads PWR_Q_BOUND - Q_SYNC_CYC - 1, so the accept register rises at most PWR_Q_BOUND -
// Q_SYNC_CYC cycles after the synchronized request; Q_SYNC_CYC covers the synchronizers outside
// (request in, accept or deny out), so that the accept at the ports comes within PWR_Q_BOUND.
// A request that falls in DRAIN (the controller withdrew it) returns to RUN without an answer.
// Timing: the bound is formed in three registered stages of at most two adds (no multiply or
// divide): (L + 20) / 8 at 25G and (L + 20) * 5 / 16 at 10G, both rounded up, plus 100.
// Handshakes: four-phase quiesce_req / quiesce_accept or quiesce_deny (the synchronizers are
// outside); wake_ev and the other events are one-cycle pulses.
module vg_pwr_qseq (
  // clock and register reset (clk_core)
  input  wire        clk,
  input  wire        rst_n,
  // quiesce request, synchronized
  input  wire        q_req,
  // drain state of the block
  input  wire        gates_closed,     // every gate enable low (clk_core view)
  input  wire        ingress_stopped,  // txq host ingress stopped at a boundary, synchronized
  input  wire        egress_stopped,   // rxcls delivers no host RX frame
  // wake and deny sources
  input  wire        rx_sof_wake,      // rate adapter saw /S/ (pulse)
  input  wire        wake_wr,          // PWR_WAKE written with bit 0 set (pulse)
  input  wire        host_new_frame,   // host TVALID after the ingress stopped, synchronized
  input  wire        fc_active,        // some rxc_fc_xoff bit set while txfr_fc_auto_en
  // bound inputs
  input  wire [13:0] max_len,
  input  wire        speed_25g,
  // sequencer outputs
  output reg         stop_q,           // DRAIN or QUIESCED: stops raised, hold skipped
  output reg         accept_q,
  output reg         deny_q,
  output reg         wake_q,
  output wire [ 1:0] state,
  output reg  [ 2:0] reason_q,         // last deny: [0] WAKE_PENDING, [1] BOUND, [2] FC_ACTIVE
  output reg  [19:0] bound_q,          // PWR_Q_BOUND
  output reg  [19:0] time_q,           // PWR_Q_TIME
  output reg         ev_accept_q,
  output reg         ev_deny_q,
  output reg         ev_wake_q
);
  `include "vg_regmap.vh"
  localparam integer BW = 20;
  localparam [BW-1:0] TIME_MAX = {BW{1'b1}};
  localparam [14:0] OVERHEAD = 15'd20;  // preamble and SFD (8) plus IPG (12) octets
  localparam [BW-1:0] MARGIN = 20'd100;  // core cycles beyond one maximum frame time
  // Synchronizer allowance, core cycles at the stated clocks (core 2.56 ns, host 4 ns): the
  // request synchronizer, up to 3 core cycles from the quiesce_req edge to the first cycle the
  // sequencer sees it; the accept synchronizer, up to 3 host cycles (4.7 core cycles) from the
  // accept register to quiesce_accept; and one host cycle (1.6 core cycles) in which a clk_host
  // controller samples the accept. 9.3, rounded up.
  localparam [BW-1:0] Q_SYNC_CYC = 20'd10;
  localparam [BW-1:0] DRAIN_ADD = MARGIN - Q_SYNC_CYC - 20'd1;  // load of the bound counter
  // Round trip of the stop to the host side and of the ingress-stopped echo (and the host-side
  // new-frame register) back: 3 host cycles (4.7 core), one host register (1.6) and 3 core
  // cycles, 9.3 rounded up. Accept needs this many DRAIN cycles before the deciding one.
  localparam integer RTT_W = 4;
  localparam [RTT_W-1:0] Q_RTT_CYC = 4'd10;

  // ---------------------------------------------------------------------------------------
  // Drain bound
  // ---------------------------------------------------------------------------------------
  reg  [  14:0] frame_oct_q;  // L + 20 octets
  reg  [  13:0] frame_cyc_q;  // maximum frame time in core cycles
  reg  [BW-1:0] drain_q;  // load of the bound counter: PWR_Q_BOUND - Q_SYNC_CYC - 1
  wire [  16:0] oct_x5_w;
  wire [  16:0] cyc10_sum_w;
  wire [  15:0] cyc25_sum_w;
  wire [  13:0] cyc10_w;
  wire [  13:0] cyc25_w;

  assign oct_x5_w    = {frame_oct_q, 2'b00} + {2'b00, frame_oct_q};
  assign cyc10_sum_w = oct_x5_w + 17'd15;
  assign cyc25_sum_w = {1'b0, frame_oct_q} + 16'd7;
  assign cyc10_w     = {1'b0, cyc10_sum_w[16:4]};
  assign cyc25_w     = {1'b0, cyc25_sum_w[15:3]};
  // The remainders of the rounded-up divisions are dropped on purpose.
  wire unused_rem_w;
  assign unused_rem_w = &{1'b0, cyc25_sum_w[2:0], cyc10_sum_w[3:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_oct_q <= 15'd0;
      frame_cyc_q <= 14'd0;
      bound_q     <= MARGIN;
      drain_q     <= DRAIN_ADD;
    end else begin
      frame_oct_q <= {1'b0, max_len} + OVERHEAD;
      frame_cyc_q <= speed_25g ? cyc25_w : cyc10_w;
      bound_q     <= {6'd0, frame_cyc_q} + MARGIN;
      drain_q     <= {6'd0, frame_cyc_q} + DRAIN_ADD;
    end
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  reg  [      1:0] state_q;
  reg  [      1:0] state_nxt;
  reg  [   BW-1:0] cnt_q;  // bound count-down in DRAIN
  reg  [   BW-1:0] tcnt_q;  // cycles since the request, counted to the accept register
  reg              pend_q;  // a wake event in the RUN cycle that saw the request
  reg  [RTT_W-1:0] rtt_q;  // DRAIN cycles before this one, saturating at Q_RTT_CYC
  wire             bound_out_w;
  wire             deny_w;
  wire             accept_w;
  wire [      2:0] reason_w;
  wire             wake_ev_w;

  assign state       = state_q;
  assign wake_ev_w   = rx_sof_wake || wake_wr;
  assign bound_out_w = (cnt_q == {BW{1'b0}});
  assign reason_w    = {fc_active, bound_out_w, pend_q || wake_ev_w || host_new_frame};
  assign deny_w      = |reason_w;
  assign accept_w    = gates_closed && ingress_stopped && egress_stopped && (rtt_q == Q_RTT_CYC);

  always @* begin
    state_nxt = state_q;
    case (state_q)
      VG_PWR_Q_RUN: begin
        if (q_req) state_nxt = VG_PWR_Q_DRAIN;
      end
      VG_PWR_Q_DRAIN: begin
        if (!q_req) state_nxt = VG_PWR_Q_RUN;
        else if (deny_w) state_nxt = VG_PWR_Q_DENIED;
        else if (accept_w) state_nxt = VG_PWR_Q_QUIESCED;
      end
      default: begin
        if (!q_req) state_nxt = VG_PWR_Q_RUN;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= VG_PWR_Q_RUN;
      stop_q      <= 1'b0;
      accept_q    <= 1'b0;
      deny_q      <= 1'b0;
      ev_accept_q <= 1'b0;
      ev_deny_q   <= 1'b0;
    end else begin
      state_q     <= state_nxt;
      stop_q      <= (state_nxt == VG_PWR_Q_DRAIN) || (state_nxt == VG_PWR_Q_QUIESCED);
      accept_q    <= (state_nxt == VG_PWR_Q_QUIESCED);
      deny_q      <= (state_nxt == VG_PWR_Q_DENIED);
      ev_accept_q <= (state_q == VG_PWR_Q_DRAIN) && (state_nxt == VG_PWR_Q_QUIESCED);
      ev_deny_q   <= (state_q == VG_PWR_Q_DRAIN) && (state_nxt == VG_PWR_Q_DENIED);
    end
  end

  // Bound count-down, DRAIN time and round trip. A wake event in DRAIN leaves DRAIN in that
  // cycle, so only one of the RUN cycle that saw the request is kept (for the first DRAIN cycle).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q  <= {BW{1'b0}};
      tcnt_q <= {BW{1'b0}};
      rtt_q  <= {RTT_W{1'b0}};
    end else if (state_q == VG_PWR_Q_RUN) begin
      cnt_q  <= drain_q;
      tcnt_q <= {{(BW - 2) {1'b0}}, 2'd2};
      rtt_q  <= {RTT_W{1'b0}};
    end else if (state_q == VG_PWR_Q_DRAIN) begin
      if (!bound_out_w) cnt_q <= cnt_q - 1'b1;
      if (tcnt_q != TIME_MAX) tcnt_q <= tcnt_q + 1'b1;
      if (rtt_q != Q_RTT_CYC) rtt_q <= rtt_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= (state_q == VG_PWR_Q_RUN) && q_req && wake_ev_w;
    end
  end

  // Accept time and the reason of the last deny, kept until the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q   <= {BW{1'b0}};
      reason_q <= 3'd0;
    end else if (state_q == VG_PWR_Q_DRAIN && state_nxt == VG_PWR_Q_QUIESCED) begin
      time_q <= tcnt_q;
    end else if (state_q == VG_PWR_Q_DRAIN && state_nxt == VG_PWR_Q_DENIED) begin
      reason_q <= reason_w;
    end
  end

  // Wake while quiesced: held until the request falls.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q    <= 1'b0;
      ev_wake_q <= 1'b0;
    end else begin
      wake_q    <= (state_q == VG_PWR_Q_QUIESCED) && (state_nxt == VG_PWR_Q_QUIESCED) &&
                   (wake_q || wake_ev_w);
      ev_wake_q <= (state_q == VG_PWR_Q_QUIESCED) && (state_nxt == VG_PWR_Q_QUIESCED) &&
                   !wake_q && wake_ev_w;
    end
  end
endmodule
