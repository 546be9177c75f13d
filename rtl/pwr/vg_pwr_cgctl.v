// Clock-gate controls: the nine gate enable registers (vg_pwr_cg), seven in clk_core and TXQ_HOST
// and RXCLS_HOST in clk_host, with the wake and follow terms of the power page ("Clock gating").
// Latency: a wake term in cycle t opens its gate for the edge at the end of cycle t + 1; a term
// that crosses domains adds its two-flop synchronizer (2 to 3 destination cycles). The RX
// start-of-frame wake opens RXMAC 5 to 6 clk_core edges after the rate adapter's pulse leaves
// its source register (3 in the pulse synchronizer, 1 here, the gated edge).
// Hazards: a gate must not follow a term that it holds up itself, or neither gate could close;
// RXCLS_CORE and RXCLS_HOST therefore follow each other's idle flag low, never each other's
// enable, so their holds run side by side. The crossing terms are stretched by STRETCH
// destination cycles (vg_pwr_stretch), so that words written on one side just before it goes
// idle are seen on the other side before the other side can close. The RX start-of-frame hold
// (a follow term) lasts longer than any word stays in the rate-adapter FIFO, per configuration
// and speed, so that the first word of the frame reaches a running RX MAC whatever the hold
// setting and in DRAIN and QUIESCED, where the hold is skipped. The host-domain copies of
// PWR_CG_HOLD and PWR_CG_EN are quasi-static levels: a write is seen in clk_host 2 to 3 cycles
// later, and a hold changing while it crosses can only move one close.
// TXMM follows the TXQ_HOST enable, so TSEL, TXMM and TXFR open while a frame's first beat
// crosses. Handshakes: mm_ev_q holds a verify / respond event, and mm_lk_q a change of the link
// status, until TXMM runs (gate_run), which takes it.
module vg_pwr_cgctl #(
  parameter integer NUM_CLASSES = 8,
  parameter integer HAS_25G     = 1   // rate-adapter FIFO of 32 words (1) or 16 (0)
) (
  // clocks and register resets
  input  wire                   clk_core,
  input  wire                   rst_core_n,
  input  wire                   clk_host,
  input  wire                   rst_host_n,
  // DFT: every gate open
  input  wire                   test_en,
  // configuration (clk_core levels)
  input  wire [            8:0] cg_en,
  input  wire [            7:0] cg_hold,
  input  wire                   skip_hold,
  input  wire                   speed_25g,
  // unit idle flags, bit = gate number; bits 0 and 7 in clk_host, the others in clk_core
  input  wire [            8:0] unit_idle,
  // register-access wake per gate (clk_core, from the bridge)
  input  wire [            8:0] rb_wake,
  // wake sources
  input  wire                   s_axis_tx_tvalid,     // clk_host
  input  wire                   txq_ingress_stopped,  // clk_host
  input  wire                   tsel_tx_wake,
  input  wire                   ra_rx_sof_wake,
  input  wire                   txfr_fc_valid,
  input  wire                   tsel_hold_req,
  input  wire                   txmm_cfg_hold,
  input  wire                   txmm_hold_active,
  input  wire                   txmm_preempt_active,
  input  wire                   txmm_merge_en,
  input  wire                   txq_exp_valid,
  input  wire                   txq_pre_valid,
  input  wire [NUM_CLASSES-1:0] rxc_fc_xoff,
  input  wire                   txfr_fc_auto_en,
  input  wire                   stats_ev_pending,     // statistics time-stamp-unit input register
  // verify / respond events of the RX MAC, and the merge-event input register to the merge
  input  wire                   rxm_verify_rx,
  input  wire                   rxm_respond_rx,
  output wire                   mm_verify_rx,
  output wire                   mm_respond_rx,
  // link status (clk_core level) and the link-event register to the merge
  input  wire                   link_ok,
  output wire                   mm_link_chg,
  // gate enables to vg_clk_gate and gates as applied, each bit in its gate's domain
  output wire [            8:0] gate_en,
  output wire [            8:0] gate_run,
  // clk_core view of the enables, the gates as applied and the idle flags
  output wire [            8:0] en_core,
  output wire [            8:0] run_core,
  output wire [            8:0] idle_core
);
  `include "vg_regmap.vh"
  `include "vg_rx_impl.vh"
  localparam integer NC = NUM_CLASSES;
  localparam integer STRETCH = 4;  // cycles a crossing term (and the resume) is held
  // RX start-of-frame hold (power page, "Implementation"): the rate-adapter FIFO's words at the
  // read cadence (one per cycle at 25G, 2 in 5 at 10G), the 2 output registers, the cycle the
  // /S/ word is presented and one of margin: 36 at 25G, 84 (gateway) or 44 (sensor) at 10G.
  localparam integer RXW_W = 7;
  localparam integer RA_WORDS = 1 << ((HAS_25G != 0) ? VG_RA_FIFO_AW_25G : VG_RA_FIFO_AW_10G);
  localparam integer RXW_25G_I = RA_WORDS + 4;
  localparam integer RXW_10G_I = (RA_WORDS * 5 + 1) / 2 + 4;
  localparam [RXW_W-1:0] RXW_25G = RXW_25G_I[RXW_W-1:0];
  localparam [RXW_W-1:0] RXW_10G = RXW_10G_I[RXW_W-1:0];

  generate
    if ((HAS_25G != 0 && HAS_25G != 1) || RXW_10G_I >= (1 << RXW_W)) begin : g_bad_has_25g
      vg_param_error_has_25g u_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------
  wire [10:0] host_cfg_w;  // {skip_hold, cg_en[7], cg_en[0], hold}
  wire [ 7:0] hold_host_w;
  wire        cg_en_txqh_w;
  wire        cg_en_rxch_w;
  wire        skip_host_w;
  wire        rxcc_idle_host_w;  // RXCLS_CORE idle flag in clk_host
  wire        rxcc_busy_host_w;
  wire [ 3:0] host_view_w;  // {idle RXCLS_HOST, idle TXQ_HOST, en RXCLS_HOST, en TXQ_HOST}
  wire        rxcc_wake_w;
  wire        txqh_wake_w;
  wire        rxch_busy_w;  // RXCLS_HOST busy without its follow term, clk_core view

  vg_cdc_sync2 #(
    .W(11)
  ) u_sync_cfg_host (
    .clk  (clk_host),
    .rst_n(rst_host_n),
    .d    ({skip_hold, cg_en[VG_GATE_RXCLS_HOST], cg_en[VG_GATE_TXQ_HOST], cg_hold}),
    .q    (host_cfg_w)
  );

  assign hold_host_w  = host_cfg_w[7:0];
  assign cg_en_txqh_w = host_cfg_w[8];
  assign cg_en_rxch_w = host_cfg_w[9];
  assign skip_host_w  = host_cfg_w[10];

  // RXCLS_CORE busy: its idle flag low (the flag is registered on the RXCLS_CORE gated clock and
  // holds 1 while that gate is closed). It covers every cycle in which the core side may write
  // the core-to-host FIFO. The register itself crosses; the inversion is after the synchronizer.
  vg_cdc_sync2 #(
    .W(1)
  ) u_sync_rxcc_idle (
    .clk  (clk_host),
    .rst_n(rst_host_n),
    .d    (unit_idle[VG_GATE_RXCLS_CORE]),
    .q    (rxcc_idle_host_w)
  );

  assign rxcc_busy_host_w = !rxcc_idle_host_w;

  // The host-domain enables and idle flags are registers in clk_host.
  vg_cdc_sync2 #(
    .W        (4),
    .RESET_VAL(4'b0011)
  ) u_sync_host_view (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .d({
      unit_idle[VG_GATE_RXCLS_HOST],
      unit_idle[VG_GATE_TXQ_HOST],
      gate_en[VG_GATE_RXCLS_HOST],
      gate_en[VG_GATE_TXQ_HOST]
    }),
    .q(host_view_w)
  );

  // Stretch of the crossing terms, in the destination domain.
  vg_pwr_stretch #(
    .N        (STRETCH),
    .RESET_VAL(1'b1)
  ) u_str_rxcc (
    .clk    (clk_host),
    .rst_n  (rst_host_n),
    .lvl_in (rxcc_busy_host_w),
    .lvl_out(rxcc_wake_w)
  );

  vg_pwr_stretch #(
    .N        (STRETCH),
    .RESET_VAL(1'b1)
  ) u_str_txqh (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .lvl_in (host_view_w[0]),
    .lvl_out(txqh_wake_w)
  );

  // ---------------------------------------------------------------------------------------
  // RX start-of-frame hold, until the frame's first word has left the rate adapter (a follow
  // term of RXMAC: it does not restart RXMAC's idle hold). speed_25g changes only under soft
  // reset.
  // ---------------------------------------------------------------------------------------
  reg [RXW_W-1:0] rxw_cnt_q;
  reg             rxw_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rxw_cnt_q <= {RXW_W{1'b0}};
      rxw_q     <= 1'b0;
    end else if (ra_rx_sof_wake) begin
      rxw_cnt_q <= speed_25g ? RXW_25G : RXW_10G;
      rxw_q     <= 1'b1;
    end else if (rxw_q) begin
      rxw_cnt_q <= rxw_cnt_q - 1'b1;
      rxw_q     <= (rxw_cnt_q != {{(RXW_W - 1) {1'b0}}, 1'b1});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Resume from a quiesce stop: frames held in the RX buffer while egress was stopped wait for
  // RXCLS_CORE, whose idle flag (registered on its gated clock) still shows the stop if the
  // gate closed under it. The fall of the stop holds RXCLS_CORE open in that cycle and STRETCH
  // more (a follow term): its first edge comes at the end of the next cycle, and with frames
  // held its idle flag is low in the cycle after, while the term is still high. Without frames
  // held the gate closes when the term falls, or at the end of its hold if that runs later. TSEL
  // needs no such term: tsel_tx_wake is a level of registers and the stop, high again in the
  // first cycle after the stop falls.
  // ---------------------------------------------------------------------------------------
  reg  stop_d_q;
  wire resume_w;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stop_d_q <= 1'b0;
    end else begin
      stop_d_q <= skip_hold;
    end
  end

  vg_pwr_stretch #(
    .N        (STRETCH),
    .RESET_VAL(1'b0)
  ) u_str_resume (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .lvl_in (stop_d_q && !skip_hold),
    .lvl_out(resume_w)
  );

  // ---------------------------------------------------------------------------------------
  // Merge-event input register (ungated): a verify or respond event of the RX MAC while
  // MERGE_EN is held until TXMM runs; the merge takes it on that cycle's edge, so it is a
  // one-cycle event in the merge's clock. A new event of the same kind in that cycle keeps it.
  // The RX MAC sends the events at least one mPacket apart, never together.
  // ---------------------------------------------------------------------------------------
  reg  [1:0] mm_ev_q;  // {respond, verify}
  wire [1:0] mm_in_w;

  assign mm_in_w = {rxm_respond_rx, rxm_verify_rx} & {2{txmm_merge_en}};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      mm_ev_q <= 2'b00;
    end else begin
      mm_ev_q <= mm_in_w | (mm_ev_q & {2{!gate_run[VG_GATE_TXMM]}});
    end
  end

  assign mm_verify_rx  = mm_ev_q[0];
  assign mm_respond_rx = mm_ev_q[1];

  // Link-event register (ungated): a change of the link status while MERGE_EN is held until
  // TXMM runs, so that a failure that comes and goes while TXMM is closed still restarts the
  // merge's verification. The status of the previous cycle is kept on the ungated clock; a
  // link that stays down sets nothing, so it does not keep TXMM open.
  reg link_prev_q;
  reg mm_lk_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      link_prev_q <= 1'b0;
      mm_lk_q     <= 1'b0;
    end else begin
      link_prev_q <= link_ok;
      mm_lk_q     <= ((link_ok != link_prev_q) && txmm_merge_en) ||
          (mm_lk_q && !gate_run[VG_GATE_TXMM]);
    end
  end

  assign mm_link_chg = mm_lk_q;

  // ---------------------------------------------------------------------------------------
  // TXFR: flow-control state at the last close
  // ---------------------------------------------------------------------------------------
  reg  [NC-1:0] xoff_close_q;
  wire          fc_wake_w;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      xoff_close_q <= {NC{1'b0}};
    end else if (gate_en[VG_GATE_TXFR]) begin
      xoff_close_q <= rxc_fc_xoff;
    end
  end

  // Any class in XOFF keeps the generator refreshing; a change since the close (XON) must be
  // sent. Only while automatic flow control is on (TXFR_FC_CTRL.AUTO_EN, held while closed).
  assign fc_wake_w = txfr_fc_auto_en && ((|rxc_fc_xoff) || (rxc_fc_xoff != xoff_close_q));

  // ---------------------------------------------------------------------------------------
  // Wake terms per gate (power page, "Clock gating"). The enables of other gates, the busy
  // levels of RXCLS_CORE and RXCLS_HOST and the resume are follow terms: they hold a gate open
  // without restarting its hold. Every other term is a wake.
  // ---------------------------------------------------------------------------------------
  wire [8:0] wake_w;
  wire       hold_chg_w;
  wire [8:0] follow_w;

  // No host TVALID wake while the quiesce ingress stop holds at a boundary (TREADY stays low).
  assign wake_w[VG_GATE_TXQ_HOST]     = s_axis_tx_tvalid && !txq_ingress_stopped;
  assign follow_w[VG_GATE_TXQ_HOST]   = 1'b0;
  assign wake_w[VG_GATE_TXQ_CORE]     = rb_wake[VG_GATE_TXQ_CORE];
  assign follow_w[VG_GATE_TXQ_CORE]   = txqh_wake_w || gate_en[VG_GATE_TSEL];
  // A class ready to send is no wake while the sequencer stops new frames (DRAIN, QUIESCED).
  assign wake_w[VG_GATE_TSEL]         = (tsel_tx_wake && !skip_hold) || rb_wake[VG_GATE_TSEL];
  assign follow_w[VG_GATE_TSEL]       = gate_en[VG_GATE_TXMM];
  // A hold or release acts only while preemption is active (the merge's own register, which
  // changes only while TXMM runs); the hold request is tsel_hold_req || TXMM_CTRL.HOLD.
  assign hold_chg_w = txmm_preempt_active && ((tsel_hold_req || txmm_cfg_hold) != txmm_hold_active);
  assign wake_w[VG_GATE_TXMM]         = txfr_fc_valid || hold_chg_w || txq_exp_valid ||
                                        txq_pre_valid || (|mm_ev_q) || mm_lk_q ||
                                        rb_wake[VG_GATE_TXMM];
  // The TXQ_HOST enable (synchronized and stretched, as for TXQ_CORE) opens TXMM, and through
  // its enable TSEL and TXFR, while the host's first beat is still crossing: the selector, the
  // merge and the framer then run when the first line of a cut-through frame is linked, and
  // their wake latency is not on the cut-through path.
  assign follow_w[VG_GATE_TXMM]       = txqh_wake_w;
  // The RS fault reaction runs in the framer's ungated fault stage: no wake term.
  assign wake_w[VG_GATE_TXFR]         = fc_wake_w || rb_wake[VG_GATE_TXFR];
  assign follow_w[VG_GATE_TXFR]       = gate_en[VG_GATE_TXMM];
  assign wake_w[VG_GATE_RXMAC]        = ra_rx_sof_wake || rb_wake[VG_GATE_RXMAC];
  assign follow_w[VG_GATE_RXMAC]      = rxw_q;
  assign rxch_busy_w                  = !host_view_w[3];
  assign wake_w[VG_GATE_RXCLS_CORE]   = rb_wake[VG_GATE_RXCLS_CORE];
  assign follow_w[VG_GATE_RXCLS_CORE] = gate_en[VG_GATE_RXMAC] || rxch_busy_w || resume_w;
  assign wake_w[VG_GATE_RXCLS_HOST]   = 1'b0;
  assign follow_w[VG_GATE_RXCLS_HOST] = rxcc_wake_w;
  assign wake_w[VG_GATE_STATS]        = stats_ev_pending || rb_wake[VG_GATE_STATS];
  assign follow_w[VG_GATE_STATS]      = gate_en[VG_GATE_TXQ_CORE] || gate_en[VG_GATE_TXMM] ||
                                        gate_en[VG_GATE_TXFR] || gate_en[VG_GATE_RXMAC] ||
                                        gate_en[VG_GATE_RXCLS_CORE];

  // ---------------------------------------------------------------------------------------
  // Gate enable registers
  // ---------------------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < 9; g = g + 1) begin : g_gate
      if (g == VG_GATE_TXQ_HOST || g == VG_GATE_RXCLS_HOST) begin : g_host
        vg_pwr_cg u_cg (
          .clk      (clk_host),
          .rst_n    (rst_host_n),
          .cg_en    ((g == VG_GATE_TXQ_HOST) ? cg_en_txqh_w : cg_en_rxch_w),
          .hold     (hold_host_w),
          .skip_hold(skip_host_w),
          .test_en  (test_en),
          .idle     (unit_idle[g]),
          .wake     (wake_w[g]),
          .follow   (follow_w[g]),
          .en_q     (gate_en[g]),
          .run      (gate_run[g])
        );
      end else begin : g_core
        vg_pwr_cg u_cg (
          .clk      (clk_core),
          .rst_n    (rst_core_n),
          .cg_en    (cg_en[g]),
          .hold     (cg_hold),
          .skip_hold(skip_hold),
          .test_en  (test_en),
          .idle     (unit_idle[g]),
          .wake     (wake_w[g]),
          .follow   (follow_w[g]),
          .en_q     (gate_en[g]),
          .run      (gate_run[g])
        );
      end
    end
  endgenerate

  // clk_core view: the host gates through the synchronizer
  assign en_core = {gate_en[8], host_view_w[1], gate_en[6:1], host_view_w[0]};
  assign run_core = en_core | {9{test_en}};
  assign idle_core = {unit_idle[8], host_view_w[3], unit_idle[6:1], host_view_w[2]};
endmodule
