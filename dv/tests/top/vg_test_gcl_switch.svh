// gcl_switch_early_25g / gcl_switch_early_10g / sensor_gcl_switch_early_10g: schedule switches
// whose ConfigChangeTime falls early in a cycle of the running list (IEEE 802.1Q enhancements
// for scheduled traffic; doc/uarch/tsel.rst, "Cycle timer": a change whose ConfigChangeTime
// falls inside the current cycle truncates it; "Truncated cycles": the next cycle's first pair
// is queued before the boundary; "Schedule lateness": a list of entries of at least one core
// cycle is never late, so GCL_LATE stays 0, as the register page says).
// A list of short entries (3 to 6 ns each, random gate states, the first L - 1 entries at
// least 28 ns together) is started from idle with a base time 12 us ahead (GCL_CTRL = 3);
// then, for each point of a sweep, a new random list of the same kind is written to the
// administrative bank, GCL_LATE is written 0 (cleared), the administrative base is a cycle
// start of the running list at least 10 us ahead plus d ns, GCL_CTRL = 3. Sweeps (d in ns,
// from a cycle start of the running list):
// - d = 0 to 20 in 1 ns steps and d = cycle - 1, - 2, - 3: 8-entry lists, cycle 128 ns; the
//   same with 12-entry lists (gateway only);
// - d = 0 to 20 in 2 ns steps: 8-entry lists, cycle 129 ns;
// - d = 0 to 20 in 1 ns steps: 12-entry lists (sensor port: 8, its list size), cycle 1000 ns;
// - sensor port only: 27 switches at d = 12 with software reads of the operational bank
//   (six GCL_ACC_ADDR writes with BANK 1, then GCL_RD_GATES, which must hold entry 5 of the
//   old or the new list) starting from 40 ns before to 12 ns after the start of the cycle
//   that the change cuts, in 2 ns steps, each after a switch at d = 40 + p ns (p = 0 .. 26)
//   that moves the cycle starts of the running list by 1 ns against the clock edges from
//   point to point (register accesses start only at certain edges, about 10 ns apart in PTP
//   time).
// After each switch GCL_STATUS is read eight times: once 3 ns after the ConfigChangeTime and
// then once per cycle of the new list, 16 to 23 ns and 64 ns into the cycle (the read is
// timed by its request on the register bus, whose PTP time is taken as the read's time).
// Checks per switch: GCL_CCT_* equal to the model's ConfigChangeTime (the administrative base
// time); each read's entry index [23:16] is one of the entries that the model (vg_gcl_model,
// timeline of one window per entry) has in effect from 12 ns before to 4 ns after the read's
// time (the path from the time bus to the register is a few core cycles); at least two reads
// per switch where the model has no window of the last entry in that span (so a schedule
// that stands in its last entry fails) and at least two distinct indices; RUNNING and
// OPER_VALID set and CONFIG_PENDING clear from 16 ns after the ConfigChangeTime; GCL_LATE 0
// after the reads; the operational copies (list length, cycle time, base time). A switch
// that fails is followed by GATE_ENABLE 0 and a new start from idle, so that every point of
// the sweep is tried; the failing points are listed at the end (INFO lines) and each failure
// is an ERROR line.
// Then one more switch (d = 64 ns) to a list of cycle 2000 ns with six short entries, then
// 1000 ns open for one class set and the rest of the cycle for another, and 12 frames
// (60 to 400 octets) of classes that have such a window: the schedule checker checks every
// frame against the model's timeline of that switch; line and host RX scoreboards.
class vg_test_gcl_switch extends vg_test_gcl;
  longint rd_ptp[$];         // PTP ns of each GCL_STATUS read request on the register bus
  longint rd_delay = 0;      // issue-to-request delay of the last GCL_STATUS read, ns
  vg_gcl_model::entry_t run_l[$];  // the running list, its ConfigChangeTime and cycle time
  longint run_cct;
  longint run_cycle;
  int     n_steps = 0;
  string  bad_steps[$];      // one line per failing switch

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 4_000_000;
  endfunction

  task rd_monitor();
    forever begin
      @(posedge env.ptp_vif.clk);
      if (env.ptp_vif.rb_req_tsel === 1'b1 && env.ptp_vif.rb_wr === 1'b0 &&
          env.ptp_vif.rb_addr == VG_TSEL_GCL_STATUS)
        rd_ptp.push_back(now_ns());
    end
  endtask

  // A random list of n entries of 3 to 6 ns, random gate states; the first n - 1 entries at
  // least 28 ns together, so that the last entry starts after the span of the latest read
  // that must exclude it (23 ns into the cycle, with 4 ns of tolerance after it).
  function void make_list(int n, output vg_gcl_model::entry_t l[$]);
    vg_gcl_model::entry_t e;
    bit [7:0] all = 8'((1 << env.num_classes) - 1);
    longint   s;
    do begin
      l.delete();
      s = 0;
      for (int i = 0; i < n; i++) begin
        e.op = vg_gcl_model::SET_GATES;
        e.gates = 8'($urandom) & all;
        e.interval = $urandom_range(6, 3);
        l.push_back(e);
        if (i < n - 1) s += e.interval;
      end
    end while (s < 28);
  endfunction

  // A GCL_STATUS read whose register-bus request falls near PTP time target (or at once when
  // that is past); t is the request's PTP time.
  task status_at(longint target, output bit [31:0] v, output longint t);
    longint t_iss;
    int     n = rd_ptp.size();
    while (now_ns() < target - rd_delay - 40) env.g_core.wait_cycles(8);
    while (now_ns() < target - rd_delay) env.g_core.wait_cycles(1);
    t_iss = now_ns();
    tsel_read(VG_TSEL_GCL_STATUS, v);
    if (rd_ptp.size() != n + 1) begin
      fail("GCL_STATUS read: no single request seen on the register bus");
      t = -1;
      return;
    end
    t = rd_ptp[$];
    rd_delay = t - t_iss;
  endtask

  // Entries of the model's timeline in effect from t - 12 to t + 4 ns: ok when idx is one of
  // them; last_seen when the list's last entry (or the old list) is among them.
  function void index_check(longint t, int idx, int n_last, output bit ok,
                            output bit last_seen, output string exp);
    int w = gcl.win_at(t - 12);
    ok = 1'b0;
    last_seen = 1'b0;
    exp = "";
    if (w < 0) begin
      last_seen = 1'b1;
      exp = "none";
      return;
    end
    while (w < gcl.tl.size() && gcl.tl[w].t0 <= t + 4) begin
      if (gcl.tl[w].entry == idx) ok = 1'b1;
      if (gcl.tl[w].sched != gcl.sched_change.size() - 1 || gcl.tl[w].entry == n_last)
        last_seen = 1'b1;
      if (exp != "") exp = {exp, ","};
      exp = {exp, $sformatf("%0d", gcl.tl[w].entry)};
      w++;
    end
  endfunction

  // Software reads of the operational bank: six GCL_ACC_ADDR writes (BANK 1, entries 0 to 5)
  // issued from about PTP time t0 on, then GCL_RD_GATES, which must hold entry 5 of the old
  // or of the new operational list.
  task oper_bank_reads(longint t0, vg_gcl_model::entry_t l_old[$],
                       vg_gcl_model::entry_t l_new[$], string what);
    bit [31:0] v;
    bit [7:0]  all = 8'((1 << env.num_classes) - 1);
    while (now_ns() < t0 - rd_delay - 40) env.g_core.wait_cycles(8);
    while (now_ns() < t0 - rd_delay) env.g_core.wait_cycles(1);
    for (int i = 0; i < 6; i++) tsel_write(VG_TSEL_ACC_ADDR, (32'h1 << 16) | 32'(i));
    tsel_read(VG_TSEL_RD_GATES, v);
    if ((v[7:0] & all) != l_old[5].gates && (v[7:0] & all) != l_new[5].gates)
      fail($sformatf("%s: GCL_RD_GATES 0x%02x for operational entry 5, lists have 0x%02x / 0x%02x",
                     what, v[7:0], l_old[5].gates, l_new[5].gates));
  endtask

  // Start list l from idle (GATE_ENABLE 0 first), base 12 us ahead; wait until it runs.
  task start_idle(vg_gcl_model::entry_t l[$], longint cyc);
    longint    cct;
    bit [31:0] v;
    tsel_write(VG_TSEL_GCL_CTRL, 32'h0);
    env.g_core.wait_cycles(8);
    gcl = new();
    gcl.merge = 1'b0;
    write_list(l);
    config_change(l, now_ns() + 12_000, cyc, 0, cct, 1'b1);
    wait_ptp(cct + 2 * cyc);
    for (int i = 0; i < 20; i++) begin
      tsel_read(VG_TSEL_GCL_STATUS, v);
      if (v[2] && !v[0]) break;
    end
    if (!v[2] || v[0]) fail($sformatf("start from idle: GCL_STATUS 0x%08x", v));
    run_l = l;
    run_cct = cct;
    run_cycle = cyc;
  endtask

  // One switch to list l (cycle cyc) at d ns after a cycle start of the running list.
  // acc_ph: software reads of the operational bank from acc_ph ns after the start of the cut
  // cycle (none when acc_on is 0). Returns 1 when every check passed.
  task switch_step(vg_gcl_model::entry_t l[$], longint cyc, longint d, bit acc_on,
                   longint acc_ph, output bit good);
    longint    t;
    longint    base;
    longint    cct;
    longint    k;
    longint    ts[8];
    bit [31:0] st[8];
    bit [31:0] late;
    int        n_err0 = vg_report::errors;
    int        n_dec = 0;
    int        n_idx_bad = 0;
    int        n_st_bad = 0;
    int        idx_seen[int];
    string     what;
    string     rds = "";
    what = $sformatf("switch d %0d ns (%0d entries, cycle %0d ns, from cycle %0d ns%s)", d,
                     l.size(), cyc, run_cycle,
                     acc_on ? $sformatf(", operational-bank reads from %0d ns", acc_ph) : "");
    n_steps++;
    write_list(l);
    tsel_write(VG_TSEL_GCL_LATE, 32'h0);
    // The model: the running list from its ConfigChangeTime, then the new one.
    gcl = new();
    gcl.merge = 1'b0;
    gcl.admin = run_l;
    gcl.admin_base = run_cct;
    gcl.admin_cycle = run_cycle;
    void'(gcl.config_change(run_cct));
    t = now_ns() + 10_000;
    k = (t - run_cct + run_cycle - 1) / run_cycle;
    base = run_cct + k * run_cycle + d;
    config_change(l, base, cyc, 0, cct, 1'b1);
    if (cct != base) fail($sformatf("%s: model ConfigChangeTime %0d, base %0d", what, cct, base));
    gcl.build(run_cct, cct + 10 * cyc + 2000);
    if (acc_on) oper_bank_reads(cct - d + acc_ph, run_l, l, what);
    // Reads: 3 ns after the switch, then once per new cycle at 16..23 ns and 64 ns. The
    // operational-bank accesses hold the register bus for several cycles of the new list: the
    // reads then start in the first new cycle whose first read time is still ahead (c0).
    begin
      longint ph[8] = '{3, 16, 19, 22, 17, 20, 23, 64};
      longint c0 = 0;
      while (cct + c0 * cyc + ph[0] < now_ns() + rd_delay + 10) c0++;
      for (int i = 0; i < 8; i++) begin
        bit    ok;
        bit    last_seen;
        string exp;
        status_at(cct + (c0 + i) * cyc + ph[i], st[i], ts[i]);
        index_check(ts[i], int'(st[i][23:16]), l.size() - 1, ok, last_seen, exp);
        rds = {rds, $sformatf(" 0x%05x@%0d", st[i][23:0], ts[i] - cct)};
        if (!ok) n_idx_bad++;
        if (!ok)
          fail($sformatf("%s: GCL_STATUS 0x%08x at %0d ns after the ConfigChangeTime: entry %0d, model entries %s",
                         what, st[i], ts[i] - cct, st[i][23:16], exp));
        if (!last_seen) n_dec++;
        idx_seen[int'(st[i][23:16])] = 1;
        if (ts[i] >= cct + 16 && (!st[i][2] || !st[i][3] || st[i][0])) n_st_bad++;
        if (ts[i] >= cct + 16 && (!st[i][2] || !st[i][3] || st[i][0]))
          fail($sformatf("%s: GCL_STATUS 0x%08x at %0d ns after the ConfigChangeTime (pending %0d, running %0d, oper valid %0d)",
                         what, st[i], ts[i] - cct, st[i][0], st[i][2], st[i][3]));
      end
    end
    if (n_dec < 2)
      fail($sformatf("%s: only %0d reads away from the last entry (the reads missed their times)",
                     what, n_dec));
    if (idx_seen.num() < 2)
      fail($sformatf("%s: entry index %0d in every read", what, st[0][23:16]));
    tsel_read(VG_TSEL_GCL_LATE, late);
    if (late != 0) fail($sformatf("%s: GCL_LATE %0d", what, late));
    check_oper(l, base, cyc, 0);
    good = (vg_report::errors == n_err0);
    if (!good) begin
      bad_steps.push_back($sformatf(
          "%s: GCL_STATUS[23:0]@ns after CCT%s; entry index outside the model's in %0d of 8 reads, status bits wrong in %0d; GCL_LATE %0d; %0d errors",
          what, rds, n_idx_bad, n_st_bad, late, vg_report::errors - n_err0));
      // Recover: stop, and start the list again from idle.
      start_idle(l, cyc);
    end else begin
      run_l = l;
      run_cct = cct;
      run_cycle = cyc;
    end
  endtask

  // A sweep: n entries, cycle cyc, d = 0 .. 20 in steps of step ns, then the ds in tail
  // before the end of the running list's cycle.
  task sweep(int n, longint cyc, int step, longint tail[$]);
    vg_gcl_model::entry_t l[$];
    bit good;
    for (int d = 0; d <= 20; d += step) begin
      make_list(n, l);
      switch_step(l, cyc, d, 1'b0, 0, good);
    end
    foreach (tail[i]) begin
      make_list(n, l);
      // d relative to the running list's cycle
      switch_step(l, cyc, run_cycle - tail[i], 1'b0, 0, good);
    end
  endtask

  virtual task run();
    vg_gcl_model::entry_t l[$];
    vg_gcl_model::entry_t e;
    int        ne = 1 << ((env.regs.config_val >> 28) & 4'hf);
    int        nc = env.num_classes;
    bit [7:0]  all = 8'((1 << nc) - 1);
    bit [7:0]  set_a = (nc == 8) ? 8'h0a : 8'h01;
    bit [7:0]  set_b = (nc == 8) ? 8'h05 : 8'h02;
    longint    cct;
    longint    tail[$] = '{1, 2, 3};
    longint    none[$];
    bit        good;
    int        n_sent = 0;
    bit [31:0] v;
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    set_time(50, $urandom_range(100_000_000));
    env.sb_line.prio_check = 1'b0;
    env.reg_write(16'h0020, 32'h1f_ffff);
    fork
      req_monitor();
      rd_monitor();
    join_none
    env.g_core.wait_cycles(2000);
    $display("INFO  %s: %0d list entries, %0d classes", name, ne, nc);
    make_list(8, l);
    start_idle(l, 128);
    sweep(8, 128, 1, tail);
    if (ne >= 12) sweep(12, 128, 1, tail);
    sweep(8, 129, 2, none);
    sweep((ne >= 12) ? 12 : 8, 1000, 1, none);
    if (ne < 12) begin
      // Software reads of the operational bank around a switch at d = 12 ns.
      // Each point is preceded by a switch at d = 40 + p ns, so that the cycle starts of the
      // running list, and with them the reads, move against the clock edges from point to point.
      for (int p = 0; p < 27; p++) begin
        make_list(8, l);
        switch_step(l, 128, 40 + p, 1'b0, 0, good);
        make_list(8, l);
        switch_step(l, 128, 12, 1'b1, -40 + 2 * p, good);
      end
    end
    // Traffic after the last switch: cycle 2000 ns, six short entries, 1000 ns of set_a, the
    // rest of set_b.
    make_list(6, l);
    e.op = vg_gcl_model::SET_GATES;
    e.gates = set_a;
    e.interval = 1000;
    l.push_back(e);
    e.gates = set_b;
    e.interval = 1000;
    foreach (l[i]) if (i < 6) e.interval -= l[i].interval;
    l.push_back(e);
    switch_step(l, 2000, 64, 1'b0, 0, good);
    gcl.build(run_cct, now_ns() + 2_000_000);
    sched = new("sched_chk", env, ptp, gcl);
    for (int i = 0; i < 12; i++) begin
      int c;
      do c = $urandom_range(nc - 1); while (!set_a[c] && !set_b[c]);
      send(make_frame($urandom_range(400, 60), 3'(c), VG_TSCMD_NONE));
      n_sent++;
      env.g_core.wait_cycles($urandom_range(400, 20));
    end
    drain();
    sched.report();
    if (sched.n_frames != n_sent)
      fail($sformatf("%0d frames checked by the schedule checker, %0d sent", sched.n_frames,
                     n_sent));
    if (sched.n_errors != 0) fail($sformatf("%0d frames outside their window", sched.n_errors));
    tsel_read(VG_TSEL_GCL_LATE, v);
    if (v != 0) fail($sformatf("GCL_LATE %0d after the traffic", v));
    $display("INFO  %s: %0d switches, %0d failed", name, n_steps, bad_steps.size());
    foreach (bad_steps[i]) $display("INFO  failing %s", bad_steps[i]);
    if (bad_steps.size() != 0)
      fail($sformatf("%0d of %0d switches failed", bad_steps.size(), n_steps));
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
