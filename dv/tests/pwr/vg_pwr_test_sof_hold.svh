// pwr_sof_hold_25g / pwr_sof_hold_10g (gateway), sensor_pwr_sof_hold_10g: the RX start-of-frame
// hold of the power page ("Implementation", the RX start-of-frame hold: 36 core cycles on the
// gateway at 25G, 84 at 10G, 44 on the sensor port) against the time a start word really
// stays in the rate adapter at +-100 ppm. The hold is a follow term of RXMAC that starts with
// ra_rx_sof_wake and must cover the FIFO's words, its two output registers, the cycle in which
// the /S/ word is presented and one of margin; this test measures, for every start word, the
// core edges from the edge that raised its ra_rx_sof_wake to the edge at which the RX MAC takes
// it (the wake monitor vg_pwr_wake_mon pairs pulse and word in order), and its slack: the hold
// minus that wait, required at least 1 (the margin cycle). The rate-adapter FIFO is driven to
// its highest level: partner (RX PMA) clock +100 ppm and core clock -100 ppm, so that the
// level climbs to the high mark (idle deletion) and stays there through idle; then 0/0 and
// -100/+100 ppm (the lowest level, for the spread). Per setting: a train of back-to-back
// frames (64 to 9000 octets at the minimum IPG, 60 frames; on the sensor port, whose buffer is
// 4 KB, 120 frames of 64 to 1518 octets; the level rises by one word in 5,000 at 200 ppm),
// then trials of one woken frame after every gate closed, followed by zero
// to three frames at the minimum IPG. The wake monitor's own checks hold throughout (no word
// lost, margin at least one gated edge); host RX scoreboard, RX statistics. METRIC
// rx_sof_wait_max_cycles (pulse to start word, all starts; woken starts apart),
// rx_sof_hold_slack_min_cycles, per setting as INFO lines.
class vg_pwr_test_sof_hold extends vg_pwr_test_wake;
  int hold;
  int trials = 40;
  int train = 60;
  int long_max = 9000;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 20_000_000;
    max_len = 9216;
    void'($value$plusargs("SOF_TRIALS=%d", trials));
  endfunction

  // Waits and slack of the starts recorded from r0 on.
  function void part(int r0, string what, ref int wmax, ref int wmax_woken, ref int smin);
    int n = 0;
    int nw = 0;
    int lw = -1;
    for (int i = r0; i < mon.recs.size(); i++) begin
      vg_pwr_wake_mon::rec_t r = mon.recs[i];
      int w;
      if (r.pulse_k < 0) begin
        fail($sformatf("%s: start word at edge %0d without its ra_rx_sof_wake", what, r.k));
        continue;
      end
      w = int'(r.k - r.pulse_k);
      n++;
      if (w > lw) lw = w;
      if (w > wmax) wmax = w;
      if (r.woken) begin
        nw++;
        if (w > wmax_woken) wmax_woken = w;
      end
      if (hold - w < smin) smin = hold - w;
      if (hold - w < 1)
        fail($sformatf("%s: start word %0d edges after its wake pulse, hold %0d: slack %0d < 1",
                       what, w, hold, hold - w));
    end
    $display("INFO  %s: %0d starts (%0d woken), wait from the pulse max %0d edges, hold %0d, %s %0d",
             what, n, nw, lw, hold, "slack min", hold - lw);
    if (nw == 0) fail($sformatf("%s: no woken start", what));
  endfunction

  task run();
    real rx_p[3] = '{100.0, 0.0, -100.0};
    real co_p[3] = '{-100.0, 0.0, 100.0};
    int  wmax = -1;
    int  wmax_woken = -1;
    int  smin = 1 << 30;
    hold = (env.num_classes == 2) ? 44 : (s25g ? 36 : 84);
    // The sensor port's 4 KB buffer takes no 9000-octet frame: its trains use frames of up
    // to 1518 octets, twice as many.
    if (env.num_classes == 2) begin
      long_max = 1518;
      train = 2 * train;
    end
    setup();
    env.reg_write(16'h0018, 32'd9728);  // JABBER_LEN at its reset value
    stats_clear();
    set_gating(vg_pwr_model::CG_ALL);
    mon = new({name, "_wake"}, env);
    mon.run();
    env.g_core.wait_cycles(300);
    mon.on = 1'b1;
    for (int p = 0; p < 3; p++) begin
      int    r0 = mon.recs.size();
      string what = $sformatf("RX PMA %0.0f ppm, core %0.0f ppm", rx_p[p], co_p[p]);
      env.g_rxp.set_ppm(rx_p[p]);
      env.g_core.set_ppm(co_p[p]);
      for (int i = 0; i < train; i++) begin
        int k = $urandom_range(9);
        push_rx(rx_frame(k < 2 ? 64 : (k < 5 ? 1518 : $urandom_range(long_max, 65))), 1'b0);
      end
      wait_quiet(4_000_000);
      for (int t = 0; t < trials; t++) begin
        wait_all_closed(what);
        env.g_core.wait_cycles($urandom_range(400, 0));
        push_rx(rx_frame(b_len()), $urandom_range(1));
        repeat ($urandom_range(3)) push_rx(rx_frame(b_len()), 1'b0);
        wait_quiet();
      end
      part(r0, what, wmax, wmax_woken, smin);
    end
    env.g_rxp.set_ppm(0.0);
    env.g_core.set_ppm(0.0);
    final_checks(1'b0, 1'b0);
    check_stats();
    vg_report::metric("rx_sof_wait_max_cycles", real'(wmax), "cycles");
    vg_report::metric("rx_sof_wait_woken_max_cycles", real'(wmax_woken), "cycles");
    vg_report::metric("rx_sof_hold_slack_min_cycles", real'(smin), "cycles");
  endtask
endclass
