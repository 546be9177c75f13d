// Monitor of the RX start-of-frame wake (power page, "Clock gating", RX start-of-frame wake;
// rate-adapter page, "RX start-of-frame wake" and its budget), on the wake probe
// (vg_pwr_wake_if). Sampled at every clk_core edge k, before the design's registers update,
// so that a sample describes the cycle that edge k ends:
// - pwr_run_rxmac 1: the RX MAC's gated clock has an edge at k (cross-checked against the
//   gated clock's own edges one sample later); a run starts at the first such edge after a
//   cycle without one (the gate opening again).
// - ra_col_en 1 with /S/ in lane 0 or 4 of ra_xgd/ra_xgc: the first word of a frame, taken by
//   the RX MAC's first stage at k. Its margin is the number of gated edges of the current run
//   before k (k minus the run's first edge): the cycles the RX MAC's clock has run when the
//   word reaches it. A start word in a cycle without a gated edge is a lost word (margin -1).
// - Any other word with ra_col_en in a cycle without a gated edge, unless it is an all-idle
//   word, is a lost word too.
// - t_e: the flip of the start pulse synchronizer's source toggle (one per start word, in
//   order). Per start: wake latency = t_e to the first gated edge of the run that takes the
//   word, when that run began after t_e (a woken frame; the gate was closed at t_e or closed
//   after it); start word on ra_xgd (the cycle before k) after t_e; pulse latency = from the
//   clk_core edge that raised ra_rx_sof_wake to the run's first edge; the phase of t_e in the
//   core period; t_e relative to the gate's close (the first clk_core edge without a gated
//   edge), negative when the gate closed after t_e.
// Times in core cycles of the current core period. The expected figures are the
// specification's: margin at least 1 (the brief of the test plan row), design values on the
// rate-adapter page (wake latency at most 7, the word after t_e more than 10.9 at 25G and
// 11.9 at 10G), 2 edges from the pulse (power page: the enable one cycle after the wake term,
// the first gated edge one cycle later).
class vg_pwr_wake_mon;
  typedef struct {
    realtime t;         // t_e
    longint  pulse_k;   // clk_core edge that raised ra_rx_sof_wake (-1: not yet)
    int      phase_bin; // t_e in the core period, NPH bins
    longint  te_k;
  } start_t;
  typedef struct {
    int  margin;        // gated edges before the word's edge (-1: word lost)
    bit  woken;         // the run taking the word began after t_e
    real wake_lat;      // t_e to the run's first edge (woken only)
    int  pulse_lat;     // pulse edge to the run's first edge (woken only)
    real word_after_te; // t_e to the start of the cycle with the word on ra_xgd
    real rel_close;     // t_e minus the close (woken only)
    int  phase_bin;
    int  lane;          // 0 or 4
    longint k;
    longint te_k;       // sample in which t_e was seen
    longint pulse_k;    // clk_core edge that raised this start's ra_rx_sof_wake (-1: none)
  } rec_t;

  localparam int NPH = 8;
  string                 name;
  vg_env                 env;
  virtual vg_pwr_wake_if vif;
  longint                k = 0;
  bit                    run_q = 1'b1;
  longint                run_start_k = 0;
  realtime               run_start_t = 0;
  realtime               close_t = -1;  // first clk_core edge without a gated edge, last close
  realtime               edge_t_prev = 0;
  longint                te_seen = 0;
  longint                te_total = 0;
  start_t                pend[$];
  rec_t                  recs[$];
  int                    lost_words = 0;
  int                    orphan_pulses = 0;
  int                    orphan_starts = 0;
  int                    edge_mismatch = 0;
  int                    errors_left = 20;
  longint                last_pulse_k = -1;
  longint                last_close_k = -1;  // sample k of the last close (first edge missing)
  realtime               last_te_t = 0;
  bit                    on = 1'b0;

  function new(string name, vg_env env);
    this.name = name;
    this.env = env;
    vif = vg_pwr_wake_probe::vif;
  endfunction

  function void err(string msg);
    if (errors_left > 0) vg_report::error(name, msg);
    else vg_report::errors++;
    errors_left--;
  endfunction

  function real tc();
    return env.g_core.period_ps();
  endfunction

  static function bit is_idle_word(bit [63:0] d, bit [7:0] c);
    if (c != 8'hff) return 1'b0;
    for (int l = 0; l < 8; l++) if (d[8*l+:8] != 8'h07) return 1'b0;
    return 1'b1;
  endfunction

  task run();
    fork
      sample();
    join_none
  endtask

  task sample();
    realtime t_prev_edge = 0;
    longint  cnt_prev = 0;
    bit      run_prev_sample = 1'b0;
    realtime t_prev_sample = 0;
    forever begin
      realtime tk;
      bit      run;
      bit      col;
      bit [63:0] d;
      bit [7:0] c;
      @(posedge vif.clk_core);
      tk = $realtime;
      k++;
      run = (vif.run_rxmac === 1'b1);
      col = (vif.col_en === 1'b1);
      d = vif.xgd;
      c = vif.xgc;
      // Cross-check with the gated clock: the sample before said whether edge k-1 came. The
      // gated edge of this time step may already be counted; it is taken off.
      begin
        longint cnt = vif.rxmac_edges - ((vif.rxmac_edge_t == tk) ? 1 : 0);
        if (on && k > 2 && (cnt - cnt_prev) != longint'(run_prev_sample)) begin
          edge_mismatch++;
          err($sformatf("pwr_run_rxmac %0b in the cycle ending at %0t, %0d gated RX MAC edges",
                        run_prev_sample, t_prev_sample, cnt - cnt_prev));
        end
        cnt_prev = cnt;
      end
      // New start words at W2 (t_e).
      if (vif.te_count != te_seen) begin
        start_t s;
        real    x;
        if (on && vif.te_count - te_seen > 1)
          err($sformatf("%0d start pulses' toggles in one core cycle", vif.te_count - te_seen));
        te_seen = vif.te_count;
        s.t = vif.te_time;
        s.pulse_k = -1;
        s.te_k = k;
        x = (s.t - tk) / tc();
        x = x - $floor(x);
        s.phase_bin = int'($floor(x * NPH));
        if (s.phase_bin >= NPH) s.phase_bin = NPH - 1;
        if (on) begin
          pend.push_back(s);
          te_total++;
          last_te_t = s.t;
        end
      end
      // ra_rx_sof_wake high in this cycle: raised by the edge before (k - 1).
      if (vif.sof_wake === 1'b1 && on) begin
        int i;
        for (i = 0; i < pend.size(); i++) if (pend[i].pulse_k < 0) break;
        if (i < pend.size()) pend[i].pulse_k = k - 1;
        else begin
          orphan_pulses++;
          err("ra_rx_sof_wake without a start word at the rate adapter's write side");
        end
        last_pulse_k = k - 1;
      end
      // Runs of the gated clock.
      if (run && !run_q) begin
        run_start_k = k;
        run_start_t = tk;
      end
      if (!run && run_q) begin
        close_t = tk;
        last_close_k = k;
      end
      run_q = run;
      // Words at the RX MAC's input.
      if (col && on) begin
        int lane = -1;
        if (c[0] && d[7:0] == 8'hfb) lane = 0;
        else if (c[4] && d[39:32] == 8'hfb) lane = 4;
        if (lane >= 0) begin
          rec_t r;
          start_t s;
          if (pend.size() == 0) begin
            orphan_starts++;
            err($sformatf("start word at the RX MAC input at %0t without a start at W2", tk));
          end else begin
            s = pend.pop_front();
            r.k = k;
            r.te_k = s.te_k;
            r.pulse_k = s.pulse_k;
            r.lane = lane;
            r.phase_bin = s.phase_bin;
            r.margin = run ? int'(k - run_start_k) : -1;
            r.woken = run && (run_start_t > s.t);
            r.word_after_te = (t_prev_edge - s.t) / tc();
            r.wake_lat = r.woken ? (run_start_t - s.t) / tc() : -1.0;
            r.pulse_lat = (r.woken && s.pulse_k >= 0) ? int'(run_start_k - s.pulse_k) : -1;
            r.rel_close = (r.woken && close_t >= 0) ? (s.t - close_t) / tc() : 0.0;
            if (!run) begin
              lost_words++;
              err($sformatf("start word (lane %0d) at the RX MAC input at %0t in a cycle %s",
                            lane, tk, "without a gated RX MAC edge: lost"));
            end else if (r.margin < 1)
              err($sformatf("start word at %0t on the first gated edge of the run (margin %0d)",
                            tk, r.margin));
            if (r.woken && s.pulse_k < 0)
              err($sformatf("woken frame at %0t without a ra_rx_sof_wake pulse", tk));
            recs.push_back(r);
          end
        end else if (!run && !is_idle_word(d, c)) begin
          lost_words++;
          err($sformatf("word 0x%016x/%02x at the RX MAC input at %0t without a gated edge",
                        d, c, tk));
        end
      end
      t_prev_sample = tk;
      run_prev_sample = run;
      t_prev_edge = tk;
    end
  endtask
endclass
