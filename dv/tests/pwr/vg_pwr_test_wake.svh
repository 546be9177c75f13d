// RX start-of-frame wake margin (test plan, "Power"; power page, "Clock gating" and its
// RX start-of-frame wake; rate-adapter page, "RX start-of-frame wake" and the FIFO centre
// delay): pwr_wake_margin_25g and pwr_wake_margin_10g (gateway), sensor_pwr_wake_margin_10g.
// Gating on for every unit at the reset hold (PWR_CG_HOLD read back as 16). One trial: every
// gated clock stopped (idle), then a 64-octet partner frame A (its start word wakes the RX
// MAC), then frame B aimed so that its start word reaches the rate adapter's W2 stage (t_e) d
// core cycles after the RX MAC's gate closes again behind A, d swept over -12 .. 44 (negative:
// the start comes while the hold runs out, so the gate closes while the wake crosses); B is
// followed by 0 to 3 frames at the minimum IPG. The aim uses A of the same trial (its push to
// t_e time) and the time from A's wake pulse to the close measured in earlier trials. Starts
// on lane 0 and on lane 4 (four idle lanes put ahead of the frame). The arrival phase against
// clk_core follows from the free-running clocks; it is measured per start. Partner clock (RX
// PMA) and core clock offsets: 0/0, +100/0, -100/0, -100/+100 and +100/-100 ppm, one sweep of
// d each, in that order (the FIFO levels themselves are not read).
// Checks (vg_pwr_wake_mon): no word reaches the RX MAC input in a cycle without a gated edge;
// every start word has a margin of at least one gated edge; pwr_run_rxmac agrees with the
// gated clock; one start at the RX MAC and at W2 per frame sent. The specification's figures:
// from ra_rx_sof_wake to the first gated edge exactly 2 edges (power page), wake latency from
// t_e at most 7 and the start word on ra_xgd more than 10.9 (25G) or 11.9 (10G) core cycles
// after t_e (rate-adapter page, budget). Host RX scoreboard against the model (every frame, in
// order, intact); RX statistics (RX_PKTS, RX_FRAMES_OK, RX_OCTETS_OK, per-class stored frames)
// against the frames sent; the gating monitor, except for an idle gap that B ends while A is
// still on its way to the host (the monitor counts a partner frame as activity only while it
// is sent; counted and printed). Coverage of the sweep (fails when missed): among woken
// frames every eighth of the core period and both start lanes, t_e in every 5-cycle bin of
// 0 .. 40 after the close, a gate closing after t_e; frames B with t_e in each 4-cycle bin of
// -12 .. 0 from the close; a frame that met a running gate.
// METRIC rx_wake_margin_cycles_min (woken frames), rx_wake_latency_cycles_max (t_e to the first
// gated edge), rx_wake_pulse_edges_max (ra_rx_sof_wake to that edge),
// rx_sof_word_after_te_cycles_min (every start).
class vg_pwr_test_wake extends vg_pwr_test_base;
  localparam int D_MIN = -12;
  localparam int D_MAX = 44;
  localparam int NPPM = 5;
  vg_pwr_wake_mon mon;
  real            rx_ppm[NPPM] = '{0.0, 100.0, -100.0, -100.0, 100.0};
  real            core_ppm[NPPM] = '{0.0, 0.0, 0.0, 100.0, -100.0};
  int             close_after_pulse = 116;  // A's pulse to the close, core cycles (measured)
  int             close_meas = 0;
  int             n_sent = 0;
  longint         oct_sent = 0;
  int             cls_sent[8];
  int             n_ppm = NPPM;
  int             d_step = 1;
  // Frames B by their t_e against the close: measured for woken frames, else estimated from
  // A's pulse and the measured close time; bins of 4 cycles over [-12, 0) (the hold's end).
  int             hold_end_bins[3] = '{0, 0, 0};
  int             hold_end_margin_min = 1 << 30;
  int             gaps_skipped = 0;  // idle gaps ended by B with frame A still in flight

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    ts_pct = 0;
    watchdog_cycles = 3_000_000;
    void'($value$plusargs("WAKE_NPPM=%d", n_ppm));
    void'($value$plusargs("WAKE_DSTEP=%d", d_step));
    foreach (cls_sent[c]) cls_sent[c] = 0;
  endfunction

  // Partner frame into the framer, counted for the statistics; lane4 puts four idle lanes
  // ahead of it when the framer is idle, so that its /S/ comes on lane 4.
  function void push_rx(vg_frame w, bit lane4);
    vg_frame r = env.model.predict_rx(w);
    env.sample_rx_cov(w, r);
    if (r != null) begin
      env.sb_rx.add_expected(r);
      cls_sent[r.cls]++;
    end else fail("model drops a partner frame of the wake test");
    n_sent++;
    oct_sent += w.data.size();
    if (lane4 && env.serdes.lp.framer.idle())
      repeat (4) env.serdes.lp.framer.lanes.push_back({1'b1, 8'h07});
    env.serdes.lp.framer.push(w);
  endfunction

  function int b_len();
    int k = $urandom_range(9);
    if (k < 3) return 64;
    if (k < 8) return $urandom_range(300, 65);
    return 1518;
  endfunction

  // Every gated clock stopped, bounded.
  task wait_all_closed(string when);
    int n = 0;
    while (chk.running() != 0 && n < 4000) begin
      env.g_core.wait_cycles(1);
      n++;
    end
    if (chk.running() != 0)
      fail($sformatf("%s: gates %s still running 4000 cycles after the traffic", when,
                     vg_pwr_model::mask_names(chk.running())));
  endtask

  task trial(int d, string when);
    int      n0 = mon.recs.size();
    longint  te0 = mon.te_total;
    longint  p0 = mon.last_pulse_k;
    longint  c0 = mon.last_close_k;
    realtime t_push;
    real     lat_a;
    longint  pulse_a;
    longint  k_push;
    int      n = 0;
    wait_all_closed(when);
    env.g_core.wait_cycles($urandom_range(200, 0));
    // A: 64 octets after idle.
    @(negedge env.g_core.vif.clk);
    t_push = $realtime;
    push_rx(rx_frame(64), $urandom_range(1));
    while ((mon.te_total == te0 || mon.last_pulse_k == p0) && n < 2000) begin
      env.g_core.wait_cycles(1);
      n++;
    end
    if (mon.te_total == te0 || mon.last_pulse_k == p0) begin
      fail($sformatf("%s: no start-of-frame wake within 2000 cycles of frame A", when));
      return;
    end
    lat_a = (mon.last_te_t - t_push) / env.g_core.period_ps();
    pulse_a = mon.last_pulse_k;
    // B: its t_e d cycles after the close expected at pulse_a + close_after_pulse.
    k_push = pulse_a + close_after_pulse + d - longint'($floor(lat_a + 0.5));
    while (mon.k < k_push) env.g_core.wait_cycles(1);
    @(negedge env.g_core.vif.clk);
    if ($test$plusargs("WAKE_TRACE"))
      $display("TRACE %s: B pushed at core cycle %0d, gating monitor idle since %0d, A's pulse %0d",
               when, env.g_core.vif.cycles, chk.t_act,
               longint'(env.g_core.vif.cycles) - mon.k + pulse_a);
    // The gating monitor sees a partner frame only while the partner sends it; at 10G frame A
    // may still be inside the RX path (PCS, rate adapter, RX MAC, classifier) when B comes, so
    // the idle gap that B's start ends is not judged while a frame is on its way to the host.
    if (env.sb_rx.outstanding() > 0) begin
      chk.gaps_on = 1'b0;
      gaps_skipped++;
    end
    push_rx(rx_frame(b_len()), $urandom_range(1));
    repeat ($urandom_range(3)) push_rx(rx_frame(b_len()), 1'b0);
    env.g_core.wait_cycles(2);
    chk.gaps_on = 1'b1;
    // The close behind A (if it came before B's pulse) calibrates the next aim.
    n = 0;
    while (mon.last_pulse_k == pulse_a && n < 2000) begin
      env.g_core.wait_cycles(1);
      n++;
    end
    begin
      int aim = close_after_pulse;
      if (mon.last_close_k != c0 && mon.last_close_k > pulse_a &&
          mon.last_close_k <= mon.last_pulse_k) begin
        close_after_pulse = int'(mon.last_close_k - pulse_a);
        close_meas++;
      end
      wait_quiet();
      if (mon.recs.size() > n0 + 1) begin
        vg_pwr_wake_mon::rec_t rb = mon.recs[n0+1];
        real rel = rb.woken ? rb.rel_close : real'(rb.te_k - (pulse_a + aim));
        if (rel >= -12.0 && rel < 0.0) begin
          hold_end_bins[int'($floor((rel + 12.0) / 4.0))]++;
          if (rb.margin < hold_end_margin_min) hold_end_margin_min = rb.margin;
        end
      end else fail($sformatf("%s: frame B not seen at the RX MAC input", when));
    end
  endtask

  task run();
    bit [31:0] v;
    setup();
    env.reg_read(vg_pwr_model::A_CG_HOLD, v);
    if (v[7:0] != vg_pwr_model::HOLD_RESET)
      fail($sformatf("PWR_CG_HOLD reads %0d, reset value %0d", v[7:0], vg_pwr_model::HOLD_RESET));
    stats_clear();
    set_gating(vg_pwr_model::CG_ALL);
    mon = new({name, "_wake"}, env);
    mon.run();
    env.g_core.wait_cycles(300);
    mon.on = 1'b1;
    expect_cg_status(vg_pwr_model::CG_ALL, "after enabling the gating");
    for (int p = 0; p < n_ppm; p++) begin
      int ds[$];
      int r0 = mon.recs.size();
      env.g_rxp.set_ppm(rx_ppm[p]);
      env.g_core.set_ppm(core_ppm[p]);
      for (int d = D_MIN; d <= D_MAX; d += d_step) ds.push_back(d);
      ds.shuffle();
      foreach (ds[i])
        trial(ds[i], $sformatf("ppm %0.0f/%0.0f, d %0d", rx_ppm[p], core_ppm[p], ds[i]));
      report_part(r0, $sformatf("RX PMA %0.0f ppm, core %0.0f ppm", rx_ppm[p], core_ppm[p]));
    end
    env.g_rxp.set_ppm(0.0);
    env.g_core.set_ppm(0.0);
    final_checks(1'b1, 1'b0);
    check_stats();
    report();
  endtask

  task check_stats();
    stat_expect(STAT_RX_PKTS, n_sent, "RX_PKTS");
    stat_expect(STAT_RX_FRAMES_OK, n_sent, "RX_FRAMES_OK");
    stat_expect(STAT_RX_OCTETS_OK, oct_sent, "RX_OCTETS_OK");
    for (int c = 0; c < env.num_classes; c++)
      stat_expect(stat_cls(STAT_RX_CLASS0, c), cls_sent[c],
                  $sformatf("RX class %0d stored frames", c));
  endtask

  function void report_part(int r0, string what);
    int  mmin = 1 << 30;
    int  nw = 0;
    real lmax = -1.0;
    for (int i = r0; i < mon.recs.size(); i++) begin
      if (!mon.recs[i].woken) continue;
      nw++;
      if (mon.recs[i].margin < mmin) mmin = mon.recs[i].margin;
      if (mon.recs[i].wake_lat > lmax) lmax = mon.recs[i].wake_lat;
    end
    $display("INFO  %s: %0d starts, %0d woken, margin min %0d, wake latency max %0.2f", what,
             mon.recs.size() - r0, nw, mmin, lmax);
  endfunction

  function void report();
    int  mmin = 1 << 30;
    int  mmin_run = 1 << 30;
    real lmax = -1.0;
    int  pmax = -1;
    int  pmin = 1 << 30;
    real wmin = 1.0e9;
    int  nw = 0;
    int  n_open = 0;
    int  n_late_close = 0;
    int  ph[8];
    int  lane_w[2];
    int  rel_bin[8];
    foreach (ph[i]) ph[i] = 0;
    foreach (rel_bin[i]) rel_bin[i] = 0;
    lane_w = '{0, 0};
    foreach (mon.recs[i]) begin
      vg_pwr_wake_mon::rec_t r = mon.recs[i];
      if (r.word_after_te < wmin) wmin = r.word_after_te;
      if (!r.woken) begin
        n_open++;
        if (r.margin < mmin_run) mmin_run = r.margin;
        continue;
      end
      nw++;
      if (r.margin < mmin) mmin = r.margin;
      if (r.wake_lat > lmax) lmax = r.wake_lat;
      if (r.pulse_lat > pmax) pmax = r.pulse_lat;
      if (r.pulse_lat < pmin) pmin = r.pulse_lat;
      ph[r.phase_bin]++;
      lane_w[(r.lane == 4) ? 1 : 0]++;
      if (r.rel_close < 0.0) n_late_close++;
      else if (r.rel_close < 40.0) rel_bin[int'($floor(r.rel_close / 5.0))]++;
    end
    $display("INFO  %s: %0d starts at the RX MAC (%0d at the probe's W2), %0d woken, %0d %s",
             name, mon.recs.size(), mon.te_total, nw, n_open, "met a running gate");
    $display("INFO  %s: woken: %0d with the gate closing after t_e; t_e after the close %s",
             name, n_late_close, "by 5-cycle bins 0..40:");
    foreach (rel_bin[i]) $display("INFO    [%0d, %0d): %0d", 5 * i, 5 * i + 5, rel_bin[i]);
    foreach (ph[i])
      $display("INFO    t_e phase [%0d/8, %0d/8) of the core period: %0d", i, i + 1, ph[i]);
    $display("INFO  %s: woken starts on lane 0 %0d, lane 4 %0d; %s %0d cycles (%0d measured)",
             name, lane_w[0], lane_w[1], "close after A's pulse", close_after_pulse, close_meas);
    $display("INFO  %s: %0d idle gaps ended by frame B with frame A in flight, not judged",
             name, gaps_skipped);
    $display("INFO  %s: lost words %0d, gated-edge mismatches %0d, %s %0d",
             name, mon.lost_words, mon.edge_mismatch, "margin min at a running gate", mmin_run);
    if (mon.recs.size() != n_sent)
      fail($sformatf("%0d start words at the RX MAC input, %0d frames sent", mon.recs.size(),
                     n_sent));
    if (mon.te_total != n_sent)
      fail($sformatf("%0d start words at W2, %0d frames sent", mon.te_total, n_sent));
    if (nw == 0) begin
      fail("no woken frame: the margin was not measured");
      return;
    end
    foreach (ph[i]) if (ph[i] == 0) fail($sformatf("sweep: no woken start in phase eighth %0d", i));
    foreach (lane_w[i])
      if (lane_w[i] == 0) fail($sformatf("sweep: no woken start on lane %0d", 4 * i));
    foreach (rel_bin[i])
      if (rel_bin[i] == 0)
        fail($sformatf("sweep: no woken start %0d to %0d cycles after the close", 5 * i,
                       5 * i + 5));
    $display("INFO  %s: frames B with t_e in the hold's last cycles: %s %0d, %s %0d, %s %0d%s %0d",
             name, "[-12,-8)", hold_end_bins[0], "[-8,-4)", hold_end_bins[1], "[-4,0)",
             hold_end_bins[2], "; margin min there", hold_end_margin_min);
    foreach (hold_end_bins[i])
      if (hold_end_bins[i] == 0)
        fail($sformatf("sweep: no frame B with t_e %0d to %0d cycles before the close",
                       12 - 4 * i, 8 - 4 * i));
    if (n_late_close == 0) fail("sweep: no woken start with the gate closing after t_e");
    if (n_open == 0) fail("sweep: no start that met the gate still running (hold not reached)");
    // Figures of the specification: the power page's enable register and first gated edge
    // (2 edges from the pulse), the rate-adapter page's budget (wake latency at most 7 from
    // t_e; the start word on ra_xgd more than 10.9 (25G) or 11.9 (10G) cycles after t_e).
    if (pmax != 2 || pmin != 2)
      fail($sformatf("wake pulse to the first gated edge: %0d to %0d edges, power page 2", pmin,
                     pmax));
    if (lmax > 7.0)
      fail($sformatf("wake latency from t_e %0.2f core cycles, rate-adapter page at most 7", lmax));
    if (wmin <= (s25g ? 10.9 : 11.9))
      fail($sformatf("start word on ra_xgd %0.2f core cycles after t_e, rate-adapter page %s",
                     wmin, s25g ? "more than 10.9" : "more than 11.9"));
    vg_report::metric("rx_wake_margin_cycles_min", mmin, "core cycles");
    vg_report::metric("rx_wake_latency_cycles_max", lmax, "core cycles");
    vg_report::metric("rx_wake_pulse_edges_max", pmax, "core cycles");
    vg_report::metric("rx_sof_word_after_te_cycles_min", wmin, "core cycles");
  endfunction
endclass
