// A wake event that reaches the block at or after the quiesce request is never lost
// (pwr_rev_wake_sweep_25g; amended power page, "Quiesce"). Two event kinds: a
// PWR_WAKE register write and a partner /S/ (a 64-octet frame). For each step d of a sweep over
// -10..+30 core cycles the event is aimed at the block d core cycles after the rise of
// quiesce_req at the port, from a latency calibrated per kind before the sweep (the APB path
// and the partner's PCS and rate adapter) and corrected by the mean aim error of the steps so
// far; an offset not reached is aimed at again, three times at most; the real times are
// measured, not assumed:
// - t_port: the first clk_core edge after quiesce_req rose at the port (the edge count of the
//   power probe when the bench drove it, plus one);
// - t_sync: the first clk_core edge at which the request synchronizer's output is 1 (the
//   sequencer's q_req, probe vg_pwr_rev_q_if bound into vg_pwr);
// - t_evt: the clk_core edge at which the sequencer's wake input (PWR_WAKE write pulse, or the
//   rate adapter's start-of-frame pulse after its crossing) is 1 (same probe).
// Outcome rules: for t_evt >= t_sync the answer must be deny with WAKE_PENDING among the reasons
// of PWR_Q_STATUS, or accept followed by wake (within 400 core cycles of the later of the
// accept and the event); accept without wake and without deny is allowed only for t_evt <
// t_sync. Events with t_port - 4 <= t_evt < t_sync (the 4 core cycles of ambiguity before the
// port rise, and the synchronizer's own cycles) are counted apart and printed. Every offset
// t_evt - t_port of the sweep range reached is counted per kind; fewer than 30 of the 41
// offsets reached for a kind fails (the aim did not sweep). Every partner frame reaches the
// host after the request falls, as the model predicts. METRIC quiesce_accept_cycles_max.
class vg_pwr_test_rev_wake_sweep extends vg_pwr_test_rev_base;
  localparam int D_LO = -10;
  localparam int D_HI = 30;
  virtual vg_pwr_rev_q_if qif;
  int lat[2];
  int reached[2][int];
  int n_strict[2];
  int n_ambig[2];
  int n_early[2];

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  function string kind_name(int k);
    return (k == 0) ? "PWR_WAKE write" : "partner /S/";
  endfunction

  function longint evt_edge(int k);
    return (k == 0) ? qif.wake_wr_edge : qif.sof_edge;
  endfunction

  task issue(int k);
    if (k == 0) env.reg_write(vg_pwr_model::A_WAKE, 32'h1);
    else send_rx(rx_frame(64));
  endtask

  // Core cycles from issue() to the event at the sequencer's input, mean of four.
  task calibrate(int k);
    int sum = 0;
    for (int i = 0; i < 4; i++) begin
      longint e0 = evt_edge(k);
      longint t0;
      int     n = 0;
      env.g_core.wait_cycles(1);
      t0 = qif.edges;
      fork
        issue(k);
      join_none
      while (evt_edge(k) == e0 && n < 5000) begin
        env.g_core.wait_cycles(1);
        n++;
      end
      if (evt_edge(k) == e0) fail($sformatf("calibration: no %s seen at the block", kind_name(k)));
      else sum += int'(evt_edge(k) - t0);
      wait_quiet(100_000, 100);
    end
    lat[k] = sum / 4;
    $display("INFO  %s: %s reaches the block %0d core cycles after it is issued", name,
             kind_name(k), lat[k]);
  endtask

  task step(int k, int d, output int off);
    string  when;
    longint e0 = evt_edge(k);
    longint r0 = qif.req_rise_edge;
    longint t_port;
    longint t_sync;
    longint t_evt;
    longint t_acc = -1;
    int     lead = d - lat[k];  // core cycles from the request call to the event issue
    bit     acc;
    bit     den;
    int     cyc;
    bit     ev_done = 1'b0;
    bit     woke = 1'b0;
    bit [31:0] st;
    fork
      begin
        if (lead > 0) env.g_core.wait_cycles(lead);
        issue(k);
        ev_done = 1'b1;
      end
    join_none
    if (lead < 0) env.g_core.wait_cycles(-lead);
    fork
      begin
        // The bench drives quiesce_req at a clk_host falling edge inside request().
        wait (env.misc.quiesce_req === 1'b1);
        t_port = qif.edges + 1;
      end
    join_none
    request(4 * int'(bound) + 200, acc, cyc);
    den = (env.misc.quiesce_deny === 1'b1);
    if (acc) begin
      n_acc++;
      if (cyc > acc_max) acc_max = cyc;
      if (cyc > int'(bound))
        fail($sformatf("%s d %0d: accept %0d core cycles after the request, target %0d",
                       kind_name(k), d, cyc, bound));
      t_acc = now();
    end
    // The event has reached the block (or fails below); then wake is looked for.
    begin
      int n = 0;
      while ((!ev_done || evt_edge(k) == e0) && n < 5000) begin
        env.g_core.wait_cycles(1);
        n++;
      end
    end
    if (evt_edge(k) == e0) begin
      fail($sformatf("%s d %0d: the event never reached the block", kind_name(k), d));
      off = D_HI + 100;
      release_req("sweep");
      return;
    end
    t_evt = evt_edge(k);
    t_sync = qif.req_rise_edge;
    if (t_sync == r0) fail($sformatf("%s d %0d: no synchronized request seen", kind_name(k), d));
    if (acc) begin
      int n = 0;
      while (env.misc.wake !== 1'b1 && n < 400) begin
        env.g_core.wait_cycles(1);
        n++;
      end
      woke = (env.misc.wake === 1'b1);
    end
    read_q_status(st);
    off = int'(t_evt - t_port);
    when = $sformatf("%s aimed at %0d, reached at %0d (sync output at %0d) core cycles",
                     kind_name(k), d, off, int'(t_sync - t_port));
    if (off >= D_LO && off <= D_HI) reached[k][off] = 1;
    $display("INFO  %s: %s: %s%s (PWR_Q_STATUS 0x%08x)", name, when,
             acc ? "accept" : den ? "deny" : "no answer",
             acc ? (woke ? " + wake" : " no wake") : "", st);
    if (cyc < 0) fail($sformatf("%s: no answer to the request", when));
    else if (t_evt >= t_sync) begin
      n_strict[k]++;
      if (den && !st[vg_pwr_model::R_WAKE_PENDING])
        fail($sformatf("%s: deny without WAKE_PENDING (PWR_Q_STATUS 0x%08x)", when, st));
      if (acc && !woke)
        fail($sformatf("%s: accept and no wake within 400 core cycles: the wake event was lost",
                       when));
    end else if (t_evt >= t_port - 4) n_ambig[k]++;
    else n_early[k]++;
    release_req(when);
    wait_quiet(100_000, 0);
    env.g_core.wait_cycles($urandom_range(200, 100));
  endtask

  virtual task run();
    ts_pct = 0;
    qif = vg_pwr_rev_q_probe::vif;
    setup();
    check_bound();
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    for (int k = 0; k < 2; k++) calibrate(k);
    for (int k = 0; k < 2; k++) begin
      int d[$];
      int corr = 0;  // aim correction: mean of (aimed - reached) so far, rounded
      int sum = 0;
      int cnt = 0;
      for (int i = D_LO; i <= D_HI; i++) d.push_back(i);
      d.shuffle();
      // Each offset is aimed at up to three times until it is reached; every step is judged.
      foreach (d[i])
        for (int t = 0; t < 3 && !reached[k].exists(d[i]); t++) begin
          int off;
          step(k, d[i] + corr, off);
          if (off <= D_HI + 50) begin
            sum += d[i] + corr - off;
            cnt++;
            corr = (sum >= 0) ? (sum + cnt / 2) / cnt : -((-sum + cnt / 2) / cnt);
          end
        end
      $display("INFO  %s: %s: %0d offsets of %0d..%0d reached; %0d events at or after the %s",
               name, kind_name(k), reached[k].num(), D_LO, D_HI, n_strict[k],
               "synchronizer output (checked)");
      $display("INFO  %s: %s: %0d events in the ambiguity window, %0d earlier (not checked)",
               name, kind_name(k), n_ambig[k], n_early[k]);
      vg_report::metric($sformatf("wake_sweep_offsets_reached_%0d", k), reached[k].num(),
                        "offsets");
      if (reached[k].num() < 30)
        fail($sformatf("%s: only %0d of %0d offsets reached", kind_name(k), reached[k].num(),
                       D_HI - D_LO + 1));
      if (n_strict[k] == 0) fail($sformatf("%s: no event at or after the request", kind_name(k)));
    end
    rev_end(1'b0, 1'b0, 1'b1);
  endtask
endclass
