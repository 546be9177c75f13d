// fc_tx_xoff_25g, fc_sensor_tx_xoff_10g: PFC generated from the RX class queue fill, with the
// settings of the specification's example (integration guide, "Flow control"; fc_example in
// the test base): one lossless class, frames up to the example's longest on every class. The
// link partner sends tagged frames (PCP = class, 64 octets to the longest, mostly short: the
// page use per octet is highest) at line rate, four in five of the lossless class and the rest
// of the other classes, and honours the block's PFC frames as late as the example allows: it
// stops starting frames of a paused class the example's link response after the PFC frame's
// last bit, less two of its longest frames (a frame already queued behind the one on the line
// still goes out), and resumes at quanta x 512 bit times or on quanta 0. The host RX
// alternates TREADY low (the queues fill) and high (they drain); the host TX sends frames of
// every class of three quarters of the longest frame and up (under the paused-class rule of
// the TX buffer), so a PFC frame waits for a frame on the TX line as the example counts.
// First a burst at the worst page use (burst_phase: 64-octet frames of the lossless class back
// to back with the host RX stalled, until the partner has stopped): the highest modelled fill
// must stay within XOFF plus the example's headroom. Checks:
// - every control frame on the TX line (vg_fc_gen_checker): format, quanta, XOFF / refresh /
//   XON sequence per class, refresh before the pause lapses and within the refresh interval;
// - the fill rule, against a fill model of the class (pages of the frames received, less the
//   pages of the frames the host has taken; RX classifier page: ceil(L / line octets) + 1 lines,
//   8 lines a page): an XOFF episode starts only when the modelled fill has come within slack
//   pages of the XOFF threshold in the generation window before it, and a class whose
//   modelled fill has stayed slack pages above its XOFF threshold for the generation window
//   has an episode open (likewise XON below the XON threshold);
// - no RX tail drop of the lossless class (its tail drops zero, every frame of it at the host
//   intact and in order); frames of the other classes may be tail-dropped at their RXC_LIMIT
//   (the statistics tail-drop counters per class against the frames missing at the host);
// - the PFC sent counters per class against the frames on the line.
class vg_fc_test_xoff extends vg_fc_test_base;
  vg_fc_gen_checker gen;
  int               n_frames = 1500;
  bit [7:0]         lossless = 8'hff;
  realtime          partner_delay;
  bit               refresh_hold = $test$plusargs("FC_REFRESH_HOLD");
  realtime          until_t[8];
  realtime          pend_t[$];
  int               pend_c[$];
  realtime          pend_until[$];
  // Fill model per class (pages).
  int               pages_sent[8][$];    // pages of each frame of the class, in order
  int               ended_n[8];          // frames of the class fully received
  int               fill_pages[8];
  int               xoff_thr[8];
  int               xon_thr[8];
  int               slack = 6;
  realtime          gen_window;
  realtime          high_since[8];
  realtime          low_since[8];
  int               n_fill_checks = 0;
  bit               running = 1'b0;
  int               max_fill[8];
  realtime          hist_t[8][$];        // modelled fill samples of the last microseconds
  int               hist_f[8][$];
  realtime          chk_t[$];            // XOFF episodes to check against the fill model
  int               chk_c[$];

  function new(vg_env env, string name, bit s25g_i);
    super.new(name, env);
    s25g = s25g_i;
    feed_events = 1'b0;
    watchdog_cycles = 8_000_000;
    if (!s25g) n_frames = 2500;  // frames of at most 112 octets in the sensor-port example
    foreach (until_t[c]) begin
      until_t[c] = 0;
      ended_n[c] = 0;
      fill_pages[c] = 0;
      high_since[c] = -1;
      low_since[c] = -1;
      max_fill[c] = 0;
    end
  endfunction

  function int frame_pages(int len);
    int lines = (len + line_octets - 1) / line_octets + 1;
    return (lines + 7) / 8;
  endfunction

  // The block's PFC frames: the partner's pause state, after its reaction delay.
  virtual function void on_tx_ctrl(vg_frame a);
    int                 q[8];
    bit [7:0]           vec;
    vg_fc_model::kind_e k = vg_fc_model::parse(a.data, q, vec);
    int                 xoff_before[8];
    foreach (xoff_before[c]) xoff_before[c] = gen.xoff_n[c];
    gen.put(a);
    // A new episode: checked one generation window later (fill_checks), when the frame that
    // was being received at the decision has ended and is in the model.
    for (int c = 0; c < env.num_classes; c++)
      if (gen.xoff_n[c] != xoff_before[c]) begin
        chk_t.push_back(a.t_end);
        chk_c.push_back(c);
      end
    if (k != vg_fc_model::FC_PFC) return;
    for (int c = 0; c < env.num_classes; c++) begin
      if (q[c] < 0) continue;
      pend_t.push_back(a.t_end + partner_delay);
      pend_c.push_back(c);
      pend_until.push_back(q[c] == 0 ? 0 : a.t_end + q[c] * pc.quantum);
    end
  endfunction

  function void apply_pending();
    while (pend_t.size() > 0 && pend_t[0] <= $realtime) begin
      until_t[pend_c[0]] = pend_until[0];
      void'(pend_t.pop_front());
      void'(pend_c.pop_front());
      void'(pend_until.pop_front());
    end
  endfunction

  function bit partner_paused(int c);
    return $realtime < until_t[c];
  endfunction

  task feeder();
    int sent = 0;
    while (sent < n_frames) begin
      int cand[$];
      // Four in five frames of the lossless class, the rest of the other classes (a draw of
      // the group, then a class of it that is not paused).
      bit want_ll = ($urandom_range(4) != 0);
      apply_pending();
      for (int c = 0; c < env.num_classes; c++)
        if (!partner_paused(c) && (lossless[c] == want_ll)) cand.push_back(c);
      if (cand.size() == 0 || fp.framer.q.size() > 0) begin
        env.g_rxp.wait_cycles(2);
        continue;
      end
      begin
        int        c = cand[$urandom_range(cand.size() - 1)];
        int        r = $urandom_range(99);
        int        mid = (ex_max_len < 300) ? ex_max_len : 300;
        int        size = (r < 50) ? 64 : (r < 85) ? $urandom_range(mid, 65) :
                          $urandom_range(ex_max_len, mid);
        send_one(c, size);
        sent++;
      end
    end
  endtask

  function void send_one(int c, int size);
    vg_frame f = make_frame(size, rand_uc(), 1, 3'(c));
    void'(expect_rx(f));
    pages_sent[c].push_back(frame_pages(f.data.size()));
    f.cls = 3'(c);
    fp.send_watched(f);
  endfunction

  // The worst page use first: with the host RX stalled, 64-octet frames of the lossless class
  // back to back until the class is XOFF and the partner has stopped, then 5 us for the frames
  // in flight; the highest modelled fill must stay within XOFF plus the example's headroom
  // (METRIC fc_xoff_burst_fill_pages). The host RX then drains the class.
  task burst_phase(int head);
    int c = ex_class;
    int n = 0;
    env.rx_slv.ready_pct = 0;
    while (!(gen.xoff_n[c] > 0 && partner_paused(c)) && n < 4 * pages) begin
      apply_pending();
      if (partner_paused(c) || fp.framer.q.size() > 0) begin
        env.g_rxp.wait_cycles(2);
        continue;
      end
      send_one(c, 64);
      n++;
    end
    #(5us);
    vg_report::metric("fc_xoff_burst_fill_pages", max_fill[c], "pages");
    $display("INFO  %s: burst of %0d 64-octet frames: highest modelled fill %0d pages (XOFF %0d + headroom %0d)",
             name, n, max_fill[c], ex_xoff, head);
    if (gen.xoff_n[c] == 0) fail("burst: no XOFF frame");
    if (max_fill[c] > ex_xoff + head)
      fail($sformatf("burst: modelled fill %0d pages above XOFF %0d + headroom %0d", max_fill[c],
                     ex_xoff, head));
    if (refresh_hold) refresh_hold_phase();
    env.rx_slv.ready_pct = 100;
    #(20us);
  endtask

  // With +FC_REFRESH_HOLD (fc_sensor_tx_refresh_10g): the host RX stays stalled after the
  // burst for three refresh intervals (TXFR_FC_REFRESH, the example's 600 quanta), so the class
  // stays XOFF; the block must send the XOFF frame again every interval (TX framer page,
  // "PAUSE/PFC generator", refresh timer): at least two refreshes in the hold (the third may
  // wait for a frame on the TX line beyond the hold), the class still XOFF at its end, each
  // refresh within the interval and before the pause lapses (vg_fc_gen_checker), and the
  // partner kept paused (no tail drop of the lossless class, checked at the end).
  task refresh_hold_phase();
    int c = ex_class;
    int r0 = gen.refresh_n[c];
    realtime hold = 3 * gen.refresh_time + gen.refresh_tol;
    #(hold);
    $display("INFO  %s: refresh hold of %0.1f ns: %0d refreshes of class %0d, XOFF %0b",
             name, hold / 1ns, gen.refresh_n[c] - r0, c, gen.xoff[c]);
    if (!gen.xoff[c]) fail("refresh hold: the class left XOFF with the host RX stalled");
    if (gen.refresh_n[c] - r0 < 2)
      fail($sformatf("refresh hold: %0d refreshes in three refresh intervals (%0.1f ns)",
                     gen.refresh_n[c] - r0, gen.refresh_time / 1ns));
  endtask

  // Received frames charge the fill model.
  virtual function void on_partner_end(vg_frame f);
    if (!vg_fc_model::is_mac_ctrl(f.data)) ended_n[f.cls]++;
  endfunction

  function int model_fill(int c);
    int f = 0;
    int got = env.sb_rx.per_class_matched[c] + env.sb_rx.skipped[c];
    for (int i = got; i < ended_n[c] && i < pages_sent[c].size(); i++) f += pages_sent[c][i];
    return f;
  endfunction

  // The fill rule, every 100 ns.
  task fill_checks();
    while (running) begin
      #(100ns);
      check_xoff_causes();
      for (int c = 0; c < env.num_classes; c++) begin
        int f = model_fill(c);
        if (f > max_fill[c]) max_fill[c] = f;
        hist_t[c].push_back($realtime);
        hist_f[c].push_back(f);
        while (hist_t[c].size() > 0 && hist_t[c][0] < $realtime - 3 * gen_window) begin
          void'(hist_t[c].pop_front());
          void'(hist_f[c].pop_front());
        end
        n_fill_checks++;
        if (f >= xoff_thr[c] + slack) begin
          if (high_since[c] < 0) high_since[c] = $realtime;
        end else high_since[c] = -1;
        if (f < xon_thr[c] - slack || f == 0) begin
          if (low_since[c] < 0) low_since[c] = $realtime;
        end else low_since[c] = -1;
        if (high_since[c] >= 0 && $realtime - high_since[c] > gen_window && !gen.xoff[c]) begin
          fail($sformatf("class %0d: modelled fill %0d pages (XOFF threshold %0d) since %0t, no XOFF frame",
                         c, f, xoff_thr[c], high_since[c]));
          high_since[c] = $realtime;
        end
        if (low_since[c] >= 0 && $realtime - low_since[c] > gen_window && gen.xoff[c] &&
            gen.ep_start[c] < low_since[c]) begin
          fail($sformatf("class %0d: modelled fill %0d pages (XON threshold %0d) since %0t, no XON frame",
                         c, f, xon_thr[c], low_since[c]));
          low_since[c] = $realtime;
        end
      end
    end
  endtask

  // An XOFF episode that opened at t: the modelled fill must have come within slack pages of
  // the class's XOFF threshold between t - gen_window and t + gen_window.
  function void check_xoff_causes();
    while (chk_t.size() > 0 && chk_t[0] + gen_window <= $realtime) begin
      int      c = chk_c[0];
      realtime t = chk_t[0];
      int      m = 0;
      foreach (hist_t[c][i]) if (hist_t[c][i] >= t - gen_window && hist_f[c][i] > m) m = hist_f[c][i];
      if (m < xoff_thr[c] - slack)
        fail($sformatf("class %0d: XOFF frame ending at %0t with the modelled fill at most %0d pages around it (XOFF threshold %0d)",
                       c, t, m, xoff_thr[c]));
      void'(chk_t.pop_front());
      void'(chk_c.pop_front());
    end
  endfunction

  // Host TX while the partner sends: frames of every class, three quarters of the longest and
  // up, under the paused-class rule of the TX buffer.
  task host_tx_feed();
    bit [7:0] mask = 8'((1 << env.num_classes) - 1);
    while (running) begin
      if (env.tx_drv.req.num() < 4) host_frames_fit(1, mask, ex_max_len, ex_max_len * 3 / 4);
      else env.g_host.wait_cycles(50);
    end
  endtask

  task host_rx_phases();
    while (running) begin
      env.rx_slv.ready_pct = 0;
      #(real'($urandom_range(20000, 4000)) * 1ns);
      env.rx_slv.ready_pct = 100;
      #(real'($urandom_range(20000, 4000)) * 1ns);
    end
    env.rx_slv.ready_pct = 100;
  endtask

  virtual task run();
    int ex_xoff[8];
    int ex_xon[8];
    int ex_quanta[8];
    realtime ex_refresh;
    fc_bring_up(s25g);
    gen = new("fc_gen", s25g, env.num_classes);
    gen.sa = fc_sa;
    env.sb_line.prio_check = 1'b0;
    // Tail drops are counted per class (skipped) so that the fill model stays right; a drop of
    // the lossless class fails the test below.
    env.sb_rx.allow_skip = 1'b1;
    lossless = fc_lossless();
    fc_example(ex_xoff, ex_xon, ex_quanta, ex_refresh);
    begin
      realtime oct = 8 * vg_fc_model::bit_ps(s25g) * 1ps;
      gen.refresh_tol = (ex_max_len + 24 + 84) * oct + 300ns;
      partner_delay = ex_link_resp - 2 * (ex_max_len + 20) * oct;
      gen_window = (ex_max_len + 20 + ex_max_len + 24) * oct + 500ns;
    end
    for (int c = 0; c < env.num_classes; c++) begin
      xoff_thr[c] = ex_xoff[c];
      xon_thr[c] = ex_xon[c];
      gen.cfg_quanta[c] = ex_quanta[c];
    end
    gen.refresh_time = ex_refresh;
    clear_counters();
    running = 1'b1;
    fork
      fill_checks();
      host_tx_feed();
    join_none
    begin
      real w;
      burst_phase(fc_headroom(w));
    end
    fork
      host_rx_phases();
    join_none
    feeder();
    partner_idle();
    running = 1'b0;
    env.rx_slv.ready_pct = 100;
    tx_drain(2_000_000);
    drain(40000);
    env.g_core.wait_cycles(20000);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    report_sb("xoff");
    gen.report();
    gen.expect_closed();
    for (int c = 0; c < env.num_classes; c++) begin
      $display("INFO  class %0d: %0d frames, highest modelled fill %0d pages (XOFF %0d, XON %0d)",
               c, pages_sent[c].size(), max_fill[c], xoff_thr[c], xon_thr[c]);
      if (max_fill[c] >= xoff_thr[c] + slack && gen.xoff_n[c] == 0)
        fail($sformatf("class %0d: fill above its XOFF threshold, no XOFF frame", c));
      if (lossless[c])
        vg_report::metric($sformatf("fc_xoff_fill_max_class%0d_pages", c), max_fill[c], "pages");
    end
    begin
      int any = 0;
      for (int c = 0; c < env.num_classes; c++) any += gen.xoff_n[c];
      if (any == 0) fail("no XOFF frame at all: the host back-pressure did not fill any class");
    end
    begin
      int drops = 0;
      int other = 0;
      for (int c = 0; c < env.num_classes; c++)
        if (lossless[c]) drops += env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
        else other += env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
      vg_report::metric("fc_xoff_tail_drops", drops, "frames");
      vg_report::metric("fc_xoff_other_class_drops", other, "frames");
      if (drops > 0)
        fail($sformatf("%0d frames of the lossless class tail-dropped (settings of the example)",
                       drops));
    end
    check_rx_counters("xoff");
    fc_tx_counters(gen);
  endtask
endclass
