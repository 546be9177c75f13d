// cbs_25g / cbs_10g / sensor_cbs_10g (and cbs_preempt_25g / sensor_cbs_preempt_10g with
// +CBS_PREEMPT): credit-based shapers (IEEE 802.1Q credit-based shaper algorithm,
// doc/uarch/tsel.rst "Credit-based shapers") at the top level. The shapers charge the medium:
// every mPacket of a shaped class costs its line octets, data plus padding to 60 plus
// CBS_LINE_OVH (reset 24: preamble and SFD or SMD, FCS or mCRC, IPG). Every shaper on its own
// class (gateway: classes 6, 5, 4, 3 at 8, 12, 16 and 4 % of the line; sensor port: class 0 at
// 15 %), every shaped class kept backlogged, and an unshaped class of higher priority than
// every shaped class (gateway class 7, sensor port class 1) sending at random about 10 % of the
// line (higher-priority interference); on the gateway the unshaped classes 0..2 take the rest.
// idleSlope, sendSlope = (64 - idle bits per cycle) x 2^16, hiCredit 12000 bits, loCredit the
// largest frame of the phase in line bits x sendSlope / portRate + 64 (register page).
// Size phases, each measured over its own window: every shaped class with line frames of 64,
// 128, 1518 and 9216 octets (gateway; the sensor port's 4 KB TX buffer cannot hold a 9216-octet
// frame, so there 64, 128, 508 and 1518), then a random mix (64..1518, on the gateway one frame
// in twenty of 9216). Measured from the TX line in PTP time: the line bits of each shaped class,
// 8 x (max(D, 60) + 24) per mPacket of D octets before its FCS or mCRC (a continuation
// fragment counts for the class of the preemptable frame it continues), for mPackets starting
// in the window of W core cycles. Checks: the line bits within hiCredit + loCredit + one frame
// of the phase of idleSlope x W; every burst of consecutive frames of a shaped class at most
// hiCredit + idleSlope x its duration plus its last frame and 16 words of pipeline; without
// +CBS_PREEMPT a last phase with a gate control list that opens the shaped classes' gates half
// of every 10 us cycle (mix up to 1518 octets: a 9216-octet frame does not fit 5 us at 10G): the line bits within the same bound of idleSlope x the open
// cycles (credit frozen while the gate is closed), and no frame outside an open window
// (schedule checker). +CBS_PREEMPT: MERGE_EN with verification disabled, the shaped classes
// but the highest and the unshaped low classes preemptable (gateway classes 0..5; sensor port
// class 0), the interference express, so that it cuts the shaped frames (each fragment pays
// its overhead); size phases 1518 and 9216 (sensor port: 508 and 1518) and the mix; no gate
// phase. METRIC cbs_bw_err_max_pct: the largest deviation from idleSlope in percent of
// idleSlope over every phase (and per size: cbs_bw_err_pct_<size>).
class vg_test_cbs extends vg_test_ptp_base;
  vg_gcl_model gcl;
  bit          keep_busy = 1'b1;
  int          shaped_cls[$];
  real         pct[$];
  real         idle[$];       // bits per core cycle
  int          hi_c = 12000;
  int          ovh = 24;      // CBS_LINE_OVH
  int          phase_len = 508;  // line octets of the shaped classes' frames; 0: random mix
  int          intf_cls = -1;
  real         intf_pct = 10.0;
  bit          preempt = 1'b0;
  bit [7:0]    pmap = 8'h00;
  bit          jumbo = 1'b1;  // the mix may hold 9216-octet frames (gateway)
  real         worst_pct = 0.0;
  real         line_bits;
  int          dump_cls = -1;  // +CBS_DUMP=<class>: every measured mPacket of it printed

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 200_000_000;
    preempt = $test$plusargs("CBS_PREEMPT");
    void'($value$plusargs("CBS_DUMP=%d", dump_cls));
  endfunction

  function longint now_ns();
    return longint'(env.ptp_vif.sec) * 1_000_000_000 + longint'(env.ptp_vif.ns);
  endfunction

  // PTP time of the GCL_CTRL write that stops the schedule (register bus probe).
  longint t_stop = 0;

  task stop_monitor();
    forever begin
      @(posedge env.ptp_vif.clk);
      if (env.ptp_vif.rb_req_tsel === 1'b1 && env.ptp_vif.rb_wr === 1'b1 &&
          env.ptp_vif.rb_addr == VG_TSEL_GCL_CTRL && env.ptp_vif.rb_wdata[0] == 1'b0)
        t_stop = now_ns();
    end
  endtask

  function bit is_shaped(int c);
    foreach (shaped_cls[k]) if (shaped_cls[k] == c) return 1'b1;
    return 1'b0;
  endfunction

  // Line octets (with FCS) of the next frame of a shaped class in the current phase.
  function int shaped_len();
    if (phase_len > 0) return phase_len;
    if (jumbo && env.num_classes == 8 && $urandom_range(19) == 0) return 9216;
    return $urandom_range(1518, 64);
  endfunction

  // Frames kept outstanding per class (handed to the host driver and not yet matched on the
  // line, so frames still waiting in the driver's queue count): one for frames above 600 octets
  // on the sensor port (4 KB TX buffer) and above 2000 on the gateway; else three, and for a
  // shaped class as many as its idleSlope sends in 2 us if that is more, so that the class
  // stays backlogged while its refill waits behind the other classes' frames in the single
  // host stream (a 64-octet frame of a class at 16 % of 25G leaves every 66 cycles).
  function int depth(int c, int len);
    int n = 3;
    if (env.num_classes < 8 && len > 600) return 1;
    if (env.num_classes == 8 && len > 2000) return 1;
    foreach (shaped_cls[k])
      if (shaped_cls[k] == c) begin
        int nr = int'($ceil(781.25 * idle[k] / line_cost(len)));
        if (nr > n) n = nr;
      end
    return n;
  endfunction

  int sent_n[8];   // frames of each class handed to the driver by traffic()
  int base_m[8];   // frames of each class matched on the line before traffic() started

  function int outstanding(int c);
    return sent_n[c] - (env.sb_line.per_class_matched[c] - base_m[c]);
  endfunction

  // Every 40 cycles (at most two frames a class, the driver's queue at most six deep): the
  // shaped classes first, highest first, then the unshaped ones below, so that the unshaped
  // classes, which take what the line leaves, never keep a shaped class from its refill. The
  // outstanding frames of a class include those still in the driver's queue: counting only
  // the frames the host bus has passed let a slow shaped class (and the interference) pile
  // frames up in the queue while the driver was stalled, and 9216-octet frames of the slowest
  // class then filled the TX buffer and held the single host stream (TREADY low) for tens of
  // microseconds, so that the other classes ran dry.
  task traffic();
    int last_len[8];
    foreach (last_len[c]) begin
      last_len[c] = 64;
      sent_n[c]   = 0;
      base_m[c]   = env.sb_line.per_class_matched[c];
    end
    while (keep_busy) begin
      begin
        for (int c = env.num_classes - 1; c >= 0; c--) begin
          int len;
          if (c == intf_cls) continue;
          for (int j = 0; j < 2; j++) begin
            if (env.tx_drv.req.num() >= 6) break;
            if (outstanding(c) >= depth(c, last_len[c])) break;
            len = is_shaped(c) ? shaped_len() : $urandom_range(508, 64);
            last_len[c] = len;
            sent_n[c]++;
            send(make_frame(len - 4, 3'(c), VG_TSCMD_NONE));
          end
        end
        // Interference: about intf_pct of the line in frames of up to 1518 octets (508 on
        // the sensor port with large shaped frames, so that the buffer holds both).
        if (intf_cls >= 0 && outstanding(intf_cls) < 2) begin
          int  len = $urandom_range((env.num_classes < 8 && phase_len > 600) ? 508 : 1518, 64);
          real p = intf_pct / 100.0 * 40.0 * line_bits / (8.0 * (len + 20));
          if ($urandom_range(9999) < int'(p * 10000.0)) begin
            sent_n[intf_cls]++;
            send(make_frame(len - 4, 3'(intf_cls), VG_TSCMD_NONE));
          end
        end
      end
      env.g_core.wait_cycles(40);
    end
  endtask

  // Line bits the shaper charges for one mPacket of len octets (with FCS or mCRC).
  function real line_cost(int len);
    int d = len - 4;
    return 8.0 * real'(((d < 60) ? 60 : d) + ovh);
  endfunction

  // Line bits of class c for mPackets starting in [t0, t1) (PTP ns), and the burst check.
  function real charged(int c, longint t0, longint t1, real idle_bits, real last_max,
                        bit check_burst);
    real    b = 0.0;
    longint burst_t0 = -1;
    real    burst_bits = 0.0;
    longint prev_t1 = -1;
    real    prev_bits = 0.0;
    int     pre_cls = -1;
    foreach (sched.recs[i]) begin
      vg_sched_checker::rec_t r = sched.recs[i];
      int  rc = r.cls;
      real w;
      if (r.cont) rc = pre_cls;
      else if (preempt && rc >= 0 && pmap[rc]) pre_cls = rc;
      if (r.t0 < t0 || r.t0 >= t1) continue;
      if (rc != c) begin
        if (r.t0 > prev_t1) burst_t0 = -1;
        continue;
      end
      w = line_cost(r.len);
      b += w;
      if (dump_cls == c)
        $display("INFO  class %0d mPacket %0d..%0d ns, %0d octets%s", c, r.t0, r.t1, r.len,
                 r.cont ? " (continuation)" : "");
      if (check_burst) begin
        if (burst_t0 < 0) begin
          burst_t0 = r.t0;
          burst_bits = 0.0;
        end else begin
          real cyc = real'(r.t0 - burst_t0) / 2.56;
          if (burst_bits > real'(hi_c) + idle_bits * cyc + prev_bits + 64.0 * 16)
            fail($sformatf("class %0d burst of %0.0f line bits before the frame at %0d ns over %0.0f cycles: above hiCredit %0d + idleSlope x time",
                           c, burst_bits, r.t0, cyc, hi_c));
        end
        burst_bits += w;
        prev_bits = w;
        prev_t1 = r.t1;
      end
    end
    return b;
  endfunction

  // loCredit for the largest frame of max_len line octets: its line bits x sendSlope /
  // portRate, + 64.
  function int lo_of(real ib, int max_len);
    return int'(line_cost(max_len) * (1.0 - ib / line_bits)) + 64;
  endfunction

  function void check_bw(string phase, int k, longint t0, longint t1, real open_frac,
                         int max_len);
    real w_cyc = real'(t1 - t0) / 2.56 * open_frac;
    real exp_b = idle[k] * w_cyc;
    real b = charged(shaped_cls[k], t0, t1, idle[k], line_cost(max_len), open_frac == 1.0);
    real tol = real'(hi_c) + real'(lo_of(idle[k], max_len)) + line_cost(max_len);
    real e = (b - exp_b) / exp_b * 100.0;
    real ae = (e < 0 ? -e : e);
    if (ae > worst_pct) worst_pct = ae;
    $display("INFO  %s class %0d: %0.0f line bits, idleSlope x %0.0f cycles = %0.0f (%0.2f %%, bound %0.2f %%)",
             phase, shaped_cls[k], b, w_cyc, exp_b, e, tol / exp_b * 100.0);
    if (b > exp_b + tol || b < exp_b - tol)
      fail($sformatf("%s class %0d: %0.0f line bits, idleSlope gives %0.0f +- %0.0f", phase,
                     shaped_cls[k], b, exp_b, tol));
  endfunction

  // Shaper k's registers for phases whose largest frame is max_len line octets.
  task program_shaper(int k, int max_len, bit en = 1'b1);
    bit [11:0] base = 12'(VG_TSEL_CBS_CTRL0 + k * VG_TSEL_CBS_STRIDE);
    real       ib = idle[k];
    // +CBS_LO_LEN=<octets>: loCredit for frames of that length instead (a diagnostic run).
    void'($value$plusargs("CBS_LO_LEN=%d", max_len));
    tsel_write(base + 12'h4, 32'(longint'(ib * 65536.0)));
    tsel_write(base + 12'h8, 32'(longint'((64.0 - ib) * 65536.0)));
    tsel_write(base + 12'hc, 32'(hi_c));
    tsel_write(base + 12'h10, 32'(lo_of(ib, max_len)));
    tsel_write(base, (en ? 32'h100 : 32'h0) | 32'(shaped_cls[k]));
  endtask

  // Common set-up: bring-up, shaped classes, interference class, preemption.
  task setup();
    int nc;
    gcl = new();
    line_bits = s25g ? 64.0 : 25.6;
    bring_up($urandom_range(65), 0.0);
    nc = env.num_classes;
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    sched = new("sched_chk", env, ptp, gcl);
    set_time(20, 0);
    env.sb_line.prio_check = 1'b0;
    env.reg_write(16'h0014, 32'd9216);  // MAX_FRAME_LEN
    if (nc == 8) begin
      shaped_cls = '{6, 5, 4, 3};
      pct = '{8.0, 12.0, 16.0, 4.0};
      intf_cls = 7;
      pmap = 8'h3f;
    end else begin
      shaped_cls = '{0};
      pct = '{15.0};
      intf_cls = nc - 1;
      pmap = 8'h01;
    end
    foreach (shaped_cls[k]) idle.push_back(line_bits * pct[k] / 100.0);
    if (preempt) begin
      env.reg_write({VG_WIN_TSEL, VG_TSEL_PMAC_MAP}, 32'(pmap));
      env.reg_write(16'h6000, 32'h3);  // TXMM_CTRL: MERGE_EN, VERIFY_DIS
      env.mpkt.add_frag_size = env.model.add_frag_size;
      env.mpkt.preempt_active = env.model.preempt_active();
      if (!env.mpkt.preempt_active) fail("the reference model does not see preemption active");
      sched.preempt_active = 1'b1;
      sched.pmac_map = pmap;
    end
    begin
      bit [31:0] v;
      tsel_read(VG_TSEL_CBS_LINE_OVH, v);
      if (v[7:0] != 8'(ovh)) fail($sformatf("CBS_LINE_OVH reads %0d, reset value %0d", v, ovh));
    end
  endtask

  // One size phase: shapers for its largest frame, settle, measure over win ns.
  task size_phase(int len, longint win, ref longint t0s[$], ref longint t1s[$],
                  ref int lens[$]);
    int max_len = (len > 0) ? len : ((env.num_classes == 8) ? 9216 : 1518);
    // The shapers take the phase's loCredit before its frames are queued (the phases grow in
    // frame size, so loCredit only grows and is never below a queued frame's charge).
    foreach (shaped_cls[k]) program_shaper(k, max_len);
    phase_len = len;
    // Frames of the previous phase leave first.
    env.g_core.wait_cycles(4000 + 4 * max_len);
    t0s.push_back(now_ns());
    while (now_ns() < t0s[$] + win) env.g_core.wait_cycles(100);
    t1s.push_back(now_ns());
    lens.push_back(len);
  endtask

  virtual task run();
    longint                t0s[$];
    longint                t1s[$];
    int                    lens[$];
    int                    sizes[$];
    longint                wins[$];
    longint                cct;
    vg_gcl_model::entry_t  l[$];
    vg_gcl_model::entry_t  e;
    bit [7:0]              all;
    bit [7:0]              shaped_mask = 0;
    longint                p2_0 = 0;
    longint                p2_1 = 0;
    longint                win = 150_000;
    void'($value$plusargs("CBS_WINDOW_NS=%d", win));
    setup();
    all = 8'((1 << env.num_classes) - 1);
    foreach (shaped_cls[k]) shaped_mask[shaped_cls[k]] = 1'b1;
    if (env.num_classes == 8) sizes = preempt ? '{1518, 9216, 0} : '{64, 128, 1518, 9216, 0};
    else sizes = preempt ? '{508, 1518, 0} : '{64, 128, 508, 1518, 0};
    // +CBS_SIZE=<octets>: that size phase alone (a shorter run for a look at one size).
    begin
      int one;
      if ($value$plusargs("CBS_SIZE=%d", one)) sizes = '{one};
    end
    fork
      traffic();
      stop_monitor();
    join_none
    foreach (sizes[i])
      size_phase(sizes[i], (sizes[i] == 9216) ? 4 * win : ((sizes[i] >= 1518 || sizes[i] == 0) ?
                 2 * win : win), t0s, t1s, lens);
    if (!preempt) begin
      // Gate phase (mix without 9216-octet frames, which do not fit a 5 us window at 10G):
      // shaped classes' gates open half of every 10 us cycle.
      // loCredit stays that of the mix phase (frames of it may still be queued).
      phase_len = 0;
      jumbo = 1'b0;
      e.op = vg_gcl_model::SET_GATES;
      e.gates = all;
      e.interval = 5000;
      l.push_back(e);
      e.gates = all & ~shaped_mask;
      l.push_back(e);
      tsel_write(VG_TSEL_ACC_ADDR, 0);
      foreach (l[i]) begin
        tsel_write(VG_TSEL_ACC_GATES, 32'(l[i].gates));
        tsel_write(VG_TSEL_ACC_INTERVAL, 32'(l[i].interval));
        tsel_write(VG_TSEL_ACC_CMD, 32'h1);
      end
      tsel_write(VG_TSEL_ADMIN_LIST_LEN, 2);
      cct = (now_ns() / 1_000_000 + 1) * 1_000_000 + 50_000;
      tsel_write(VG_TSEL_ADMIN_BASE_NS, 32'(cct % 1_000_000_000));
      tsel_write(VG_TSEL_ADMIN_BASE_SEC_LO, 32'(cct / 1_000_000_000));
      tsel_write(VG_TSEL_ADMIN_CYCLE, 10_000);
      tsel_write(VG_TSEL_ADMIN_CYCLE_EXT, 0);
      gcl.admin = l;
      gcl.admin_base = cct;
      gcl.admin_cycle = 10_000;
      tsel_write(VG_TSEL_GCL_CTRL, 3);
      void'(gcl.config_change(now_ns()));
      p2_0 = cct + 20_000;
      p2_1 = p2_0 + 2 * win;
      while (now_ns() < p2_1) env.g_core.wait_cycles(100);
    end
    keep_busy = 1'b0;
    if (!preempt) begin
      tsel_write(VG_TSEL_GCL_CTRL, 0);
      env.g_core.wait_cycles(4);
      if (t_stop == 0) fail("GCL_CTRL stop request not seen on the register bus");
      gcl.build(0, t_stop);
      gcl.add_win(t_stop, t_stop + 1_000_000_000, all, 1'b0, -1, -1);
    end else begin
      gcl.build(0, now_ns());
      gcl.add_win(now_ns(), now_ns() + 1_000_000_000, all, 1'b0, -1, -1);
    end
    drain();
    sched.report();
    foreach (lens[i]) begin
      real w0 = worst_pct;
      int  ml = (lens[i] > 0) ? lens[i] : ((env.num_classes == 8) ? 9216 : 1518);
      string ph = (lens[i] > 0) ? $sformatf("size %0d", lens[i]) : "mix";
      worst_pct = 0.0;
      foreach (shaped_cls[k]) check_bw(ph, k, t0s[i], t1s[i], 1.0, ml);
      vg_report::metric((lens[i] > 0) ? $sformatf("cbs_bw_err_pct_%0d", lens[i]) :
                        "cbs_bw_err_pct_mix", worst_pct, "percent");
      if (w0 > worst_pct) worst_pct = w0;
    end
    if (!preempt) foreach (shaped_cls[k]) check_bw("gate phase", k, p2_0, p2_1, 0.5,
                                                   (env.num_classes == 8) ? 9216 : 1518);
    vg_report::metric("cbs_bw_err_max_pct", worst_pct, "percent");
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
