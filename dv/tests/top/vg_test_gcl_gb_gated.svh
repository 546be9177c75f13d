// gcl_gb_gated_25g / gcl_gb_gated_10g / sensor_gcl_gb_gated_10g: the guard band (IEEE 802.1Q
// enhancements for scheduled traffic; doc/uarch/tsel.rst, "Guard band": a frame is granted only
// when its frame time fits in the time to its gate's close) for a frame that arrives while the
// selector's clock is stopped, with clock gating as the driver's initialization sets it
// (PWR_CG_EN every gate, PWR_CG_HOLD 0x10). A list of two entries, cycle 4000 ns: every gate
// open for 3000 ns, then the last class closed for 1000 ns. Sweep, one point per list cycle:
// wait until PWR_CG_STATUS shows the TSEL clock stopped, then present one frame of the last
// class, 200 to 900 octets with FCS (random), so that its last host beat (store and forward:
// the frame reaches the selector then) falls at an offset from the latest start that still
// fits in the open window, S + 3000 - its line time (octets with preamble and IPG) for the
// cycle start S; the offsets run from -900 ns to +36 ns in 9 ns steps (105 frames, one seed).
// The guard band's GCL_GB_MARGIN (256 ns at reset) covers the selector-to-line latency, so the
// frames of roughly the last 300 ns of the sweep must wait for the next window.
// The send time is corrected from the host TX monitor's last-beat time of the frames before
// (the wake-up of the host side varies), and the offset reached is what is reported.
// Checks: every frame lies wholly inside one open window of its class on the line (schedule
// checker, strict: its first block after the gate opens and its last block before it closes);
// the sweep reached offsets from at most -800 ns to at least 0 ns, and some frames went in the
// window they arrived in and some waited for the next; every frame delivered (line and host
// RX scoreboards); GCL_LATE 0.
class vg_test_gcl_gb_gated extends vg_test_gcl;
  int step_ns = 9;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 40_000_000;
  endfunction

  // Line time of a frame of hlen octets without FCS, ns: padding to 60, FCS, preamble and SFD,
  // IPG (24 octets), 0.32 ns per octet at 25G and 0.8 ns at 10G, rounded up.
  function longint line_ns(int hlen);
    int oct = ((hlen < 60) ? 60 : hlen) + 24;
    return s25g ? (longint'(oct) * 32 + 99) / 100 : (longint'(oct) * 8 + 9) / 10;
  endfunction

  // PTP ns of a simulation time (the PTP clock model).
  function longint ptp_of(realtime t);
    longint unsigned s;
    real             n;
    if (!ptp.ptp_at(t, s, n)) return -1;
    return longint'(s) * 1_000_000_000 + longint'(n);
  endfunction

  // Poll PWR_CG_STATUS until the TSEL clock (gate 2) reads stopped; 1 when it did.
  task wait_tsel_off(int max_reads);
    bit [31:0] v;
    for (int i = 0; i < max_reads; i++) begin
      env.reg_read(16'h0048, v);
      if (!v[2]) return;
    end
    fail($sformatf("PWR_CG_STATUS 0x%08x: the TSEL clock still runs after %0d reads", v,
                   max_reads));
  endtask

  virtual task run();
    vg_gcl_model::entry_t l[$];
    vg_gcl_model::entry_t e;
    int        nc = env.num_classes;
    int        lc = nc - 1;
    bit [7:0]  all = 8'((1 << nc) - 1);
    longint    cyc = 4000;
    longint    cct;
    longint    s;
    longint    extra = 100;   // send-to-last-beat delay beyond the beats, corrected per frame
    longint    off_min = 1 << 30;
    longint    off_max = -(1 << 30);
    int        n_same = 0;    // frames that started in the window they arrived in
    int        n_next = 0;    // frames that waited for the next window
    int        n_retry = 0;
    bit [31:0] v;
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    sched = new("sched_chk", env, ptp, gcl);
    set_time(30, $urandom_range(100_000_000));
    env.sb_line.prio_check = 1'b0;
    // Clock gating as the driver's initialization sets it (PWR_CG_HOLD, then PWR_CG_EN).
    env.reg_write(16'h0044, 32'h10);
    env.reg_write(16'h0040, 32'h1ff);
    fork
      req_monitor();
    join_none
    e.op = vg_gcl_model::SET_GATES;
    e.gates = all;
    e.interval = 3000;
    l.push_back(e);
    e.gates = all & ~(8'(1) << lc);
    e.interval = 1000;
    l.push_back(e);
    config_change(l, now_ns() + 30_000, cyc, 0, cct);
    wait_ptp(cct + 2 * cyc);
    s = cct + 3 * cyc;
    for (int k = 0; k <= 104; k++) begin
      int      hlen = $urandom_range(896, 196);
      longint  off = -900 + longint'(step_ns) * k;
      longint  t_fit;
      longint  target;
      longint  t_lb;
      int      n_sent;
      longint  lead;
      vg_frame f;
      // Host beats of the frame (4 ns each), then the delay learnt from the frames before.
      lead = 4 * longint'((hlen + env.host_octets - 1) / env.host_octets) + extra;
      // The next cycle whose send time leaves room for the gate-off wait.
      forever begin
        t_fit = s + 3000 - line_ns(hlen);
        target = t_fit + off;
        if (target - lead > now_ns() + 1500) break;
        s += cyc;
      end
      wait_tsel_off(400);
      if (now_ns() > target - lead - 20) begin
        // The clock stopped too late for this cycle: the same point in the next one.
        s += cyc;
        k--;
        if (++n_retry > 200) begin
          fail("the TSEL clock did not stop in time before 200 sweep points");
          break;
        end
        continue;
      end
      while (now_ns() < target - lead - 60) env.g_core.wait_cycles(16);
      while (now_ns() < target - lead) env.g_core.wait_cycles(1);
      f = make_frame(hlen, 3'(lc), VG_TSCMD_NONE);
      n_sent = env.sent_frames.size();
      send(f);
      while (env.sent_frames.size() == n_sent) env.g_core.wait_cycles(4);
      t_lb = ptp_of(env.sent_frames[$].t_end);
      if (vg_sched_checker::sa_of(env.sent_frames[$]) != vg_sched_checker::sa_of(f))
        fail("host TX monitor: the frame seen is not the one sent");
      extra += t_lb - target;  // next frame: the same delay beyond its beats
      if (extra < 0) extra = 0;
      off = t_lb - t_fit;
      if (off < off_min) off_min = off;
      if (off > off_max) off_max = off;
      // The frame is on the line before the next point is prepared.
      while (env.sb_line.outstanding() > 0) env.g_core.wait_cycles(20);
      env.g_core.wait_cycles(20);
      if (sched.recs.size() == 0 || sched.recs[$].sa != vg_sched_checker::sa_of(f))
        fail("schedule checker: the last line frame is not the one sent");
      else begin
        vg_sched_checker::rec_t r = sched.recs[$];
        if (r.t0 < s + 3000) n_same++;
        else n_next++;
      end
      s += cyc;
    end
    env.g_core.wait_cycles(2000);
    tsel_read(VG_TSEL_GCL_LATE, v);
    if (v != 0) fail($sformatf("GCL_LATE %0d", v));
    gcl.build(0, now_ns() + 1_000_000);
    sched.report();
    $display("INFO  %s: last host beat %0d .. %0d ns from the latest start that fits; %0d frames in their arrival window, %0d in the next; %0d points moved to a later cycle",
             name, off_min, off_max, n_same, n_next, n_retry);
    if (off_min > -800 || off_max < 0)
      fail($sformatf("sweep reached offsets %0d .. %0d ns, not -800 .. 0", off_min, off_max));
    if (n_same == 0 || n_next == 0)
      fail($sformatf("sweep did not cross the latest start: %0d frames in the arrival window, %0d in the next",
                     n_same, n_next));
    if (sched.n_frames != 105)
      fail($sformatf("%0d frames checked by the schedule checker, 105 sent", sched.n_frames));
    if (sched.n_errors != 0) fail($sformatf("%0d frames outside their window", sched.n_errors));
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
