// gcl_switch_step_25g / gcl_switch_step_10g / sensor_gcl_switch_step_10g: time steps of the
// PTP clock around a list switch, and ConfigChangeError by the state at the request (IEEE
// 802.1Q enhancements for scheduled traffic; doc/uarch/tsel.rst, "List config state machine":
// a time step in the cycle of the switch boundary comes first, the switch is not taken and the
// change stays pending and is resolved again; ConfigChangeError when the administrative base is
// before the request time while the operational schedule runs, both taken in the request's
// cycle; "Cycle timer", "Starts": a step while running with no change pending restarts the
// schedule from the operational base, at least VG_TSEL_LEAD_NS (8192 ns) ahead; registers,
// tsu window: a step takes effect in the third core cycle after the TSU_CMD request).
// Phase 1: an 8-entry list (3 to 6 ns entries), cycle 128 ns, runs; for each point a new list
// of the same kind is requested with its base T a cycle start of the running list at least
// 10 us ahead plus s ns (s = 3p mod 11, so that T moves against the register-bus edges), and a
// step of +3000 ns or -7000 ns (alternating) is written so that the bus value of the cycle
// before the step pulse falls at T + o, o from -30 to +30 ns in 2 ns steps, plus -6 to +6 ns
// in 1 ns steps. The write is aimed by the issue-to-pulse delay of the previous step. Either
// the switch came before the step (the step then restarts the new list from its base T) or
// the change is resolved again against the stepped time: in both cases the new list runs with
// base T and cycle 128 ns, from a cycle start no later than the step's time plus 8192 ns plus
// one cycle. Checks per point: one step pulse; GCL_STATUS read 3 ns after the first cycle
// start of the new list at or after the step's time + 8192 + 128 + 64 ns: RUNNING and
// OPER_VALID set, CONFIG_PENDING clear; then seven reads, one per cycle (16 to 23 and 64 ns in):
// the same status bits, the entry index one of the model's (vg_gcl_model, the new list from T)
// from 12 ns before to 4 ns after the read, at least two reads away from the last entry and at
// least two distinct indices; GCL_OPER_* of the new list. A failing point is followed by
// GATE_ENABLE 0 and a start from idle; failures are listed (INFO lines) and counted.
// Achieved offsets are listed; the test fails when no point has the cycle before its step
// pulse within 2 ns of T.
// Phase 2: ConfigChangeError. Six requests (administrative base 5000 ns in the past, cycle
// 1000 ns) made 280 to 100 ns before the first cycle start of a schedule restarted by
// GATE_ENABLE from its operational base (RUNNING clear when read before the request): each
// must leave GCL_CFG_CHANGE_ERR 0 and IRQ_CAUSE.GCL_CFG_ERR clear. RUNNING is read 600 ns after
// that start: where set, the schedule ran before the resolution ended (the race of the rule);
// the test fails unless at least one request had it (a pending change that resolves before the
// start may take the start's place, so it is not required of every point). A point whose
// status read before the request shows RUNNING is skipped and listed; all six skipped fails.
// Then two requests while running with the base 3000 ns in the past: GCL_CFG_CHANGE_ERR 1
// after each and IRQ_CAUSE.GCL_CFG_ERR set.
class vg_test_gcl_switch_step extends vg_test_gcl_switch;
  localparam longint LEAD = 8192;
  localparam bit [31:0] IRQ_GCL_CFG_ERR = 32'h1 << 15;
  longint pre_ns_step = 0;   // bus time (ns) of the cycle before the last step pulse
  longint post_ns_step = 0;  // bus time (ns) of the cycle of the last step pulse
  int     n_pulses = 0;
  longint en_ptp[$];         // PTP ns of each GCL_CTRL write of GATE_ENABLE alone
  longint step_delay = 0;    // TSU_CMD issue to the cycle before the pulse, ns
  int     n_pts = 0;
  string  bad_pts[$];
  string  offs = "";
  int     n_near = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 8_000_000;
  endfunction

  task step_mon();
    longint p = 0;
    forever begin
      @(posedge env.ptp_vif.clk);
      if (env.ptp_vif.step === 1'b1) begin
        pre_ns_step = p;
        post_ns_step = now_ns();
        n_pulses++;
      end
      if (env.ptp_vif.rb_req_tsel === 1'b1 && env.ptp_vif.rb_wr === 1'b1 &&
          env.ptp_vif.rb_addr == VG_TSEL_GCL_CTRL && env.ptp_vif.rb_wdata[1:0] == 2'b01)
        en_ptp.push_back(now_ns());
      p = now_ns();
    end
  endtask

  // TSU_CMD.STEP issued so that the cycle before the pulse shows about PTP time target.
  task step_aimed(longint target, bit neg, longint off, output bit ok);
    longint t_iss;
    int     p0;
    tsu_write(VG_TSU_OFS_NS, 32'(off));
    tsu_write(VG_TSU_OFS_SEC_LO, 32'h0);
    tsu_write(VG_TSU_OFS_SEC_HI, 32'(neg) << VG_TSU_OFS_NEG);
    while (now_ns() < target - step_delay - 40) env.g_core.wait_cycles(8);
    while (now_ns() < target - step_delay) env.g_core.wait_cycles(1);
    t_iss = now_ns();
    p0 = n_pulses;
    ptp.expect_step(neg, 0, off);
    tsu_write(VG_TSU_CMD, 32'h1 << VG_TSU_CMD_STEP);
    env.g_core.wait_cycles(8);
    ok = !ptp.step_pending && n_pulses == p0 + 1;
    if (!ok) fail("TSU_CMD.STEP: no single tsu_time_step within 8 cycles of the write");
    else step_delay = pre_ns_step - t_iss;
  endtask

  // One point: switch to l at T, step aimed at T + o.
  task step_point(vg_gcl_model::entry_t l[$], longint o, bit neg, longint off, int sh);
    longint    t;
    longint    k;
    longint    base;
    longint    cct;
    longint    r0;
    longint    ts;
    longint    got;
    bit [31:0] st;
    bit        ok;
    int        n_err0 = vg_report::errors;
    int        n_dec = 0;
    int        idx_seen[int];
    string     rds = "";
    string     what;
    n_pts++;
    write_list(l);
    gcl = new();
    gcl.merge = 1'b0;
    t = now_ns() + 10_000;
    k = (t - run_cct + run_cycle - 1) / run_cycle;
    base = run_cct + k * run_cycle + sh;
    config_change(l, base, 128, 0, cct, 1'b1);
    if (cct != base) fail($sformatf("model ConfigChangeTime %0d, base %0d", cct, base));
    step_aimed(base + o, neg, off, ok);
    got = pre_ns_step - base;
    what = $sformatf("point %0d: step %s%0d ns aimed at T + (%0d) ns, bus before the pulse at T + (%0d) ns",
                     n_pts, neg ? "-" : "+", off, o, got);
    offs = {offs, $sformatf(" %0d", got)};
    if (got >= -2 && got <= 2) n_near++;
    // The new list from T (a restart or a re-resolved change has the same phase).
    gcl = new();
    gcl.merge = 1'b0;
    gcl.admin = l;
    gcl.admin_base = base;
    gcl.admin_cycle = 128;
    gcl.admin_ext = 0;
    void'(gcl.config_change(base));
    r0 = post_ns_step + LEAD + 128 + 64;
    gcl.build(base, r0 + 20 * 128);
    k = (r0 - base + 127) / 128;
    r0 = base + k * 128;
    begin
      longint ph[8] = '{3, 16, 19, 22, 17, 20, 23, 64};
      for (int i = 0; i < 8; i++) begin
        bit    iok;
        bit    last_seen;
        string exp;
        status_at(r0 + i * 128 + ph[i], st, ts);
        index_check(ts, int'(st[23:16]), l.size() - 1, iok, last_seen, exp);
        rds = {rds, $sformatf(" 0x%05x@%0d", st[23:0], ts - base)};
        if (!st[2] || !st[3] || st[0])
          fail($sformatf("%s: GCL_STATUS 0x%08x at T + %0d ns (pending %0d, running %0d, oper valid %0d)",
                         what, st, ts - base, st[0], st[2], st[3]));
        else if (!iok)
          fail($sformatf("%s: GCL_STATUS 0x%08x at T + %0d ns: entry %0d, model entries %s",
                         what, st, ts - base, st[23:16], exp));
        if (!last_seen) n_dec++;
        idx_seen[int'(st[23:16])] = 1;
      end
    end
    if (n_dec < 2) fail($sformatf("%s: only %0d reads away from the last entry", what, n_dec));
    if (idx_seen.num() < 2) fail($sformatf("%s: entry index %0d in every read", what, st[23:16]));
    check_oper(l, base, 128, 0);
    if (vg_report::errors != n_err0) begin
      bad_pts.push_back($sformatf("%s: GCL_STATUS[23:0]@ns after T%s; %0d errors", what, rds,
                                  vg_report::errors - n_err0));
      start_idle(l, 128);
    end else begin
      run_l = l;
      run_cct = base;
      run_cycle = 128;
    end
  endtask

  // GCL_CFG_CHANGE_ERR and IRQ_CAUSE, then both cleared (RC: a write of any value clears).
  task rd_err(output bit [31:0] cnt, output bit [31:0] cause);
    tsel_read(VG_TSEL_CFG_CHANGE_ERR, cnt);
    tsel_write(VG_TSEL_CFG_CHANGE_ERR, 32'h0);
    env.reg_read(16'h0020, cause);
    env.reg_write(16'h0020, IRQ_GCL_CFG_ERR);
  endtask

  task admin_past(vg_gcl_model::entry_t l[$], longint past);
    longint b = now_ns() - past;
    write_list(l);
    tsel_write(VG_TSEL_ADMIN_LIST_LEN, 32'(l.size()));
    tsel_write(VG_TSEL_ADMIN_BASE_NS, 32'(b % 1_000_000_000));
    tsel_write(VG_TSEL_ADMIN_BASE_SEC_LO, 32'(b / 1_000_000_000));
    tsel_write(VG_TSEL_ADMIN_BASE_SEC_HI, 32'h0);
    tsel_write(VG_TSEL_ADMIN_CYCLE, 32'd1000);
    tsel_write(VG_TSEL_ADMIN_CYCLE_EXT, 32'h0);
  endtask

  task cfg_err_phase();
    vg_gcl_model::entry_t l[$];
    bit [31:0] cnt;
    bit [31:0] cause;
    bit [31:0] v;
    bit [31:0] lo;
    longint    xs[6] = '{280, 250, 200, 150, 120, 100};
    int        n_run = 0;
    int        n_skip = 0;
    longint    ctrl_delay = 0;
    make_list(8, l);
    start_idle(l, 1000);
    rd_err(cnt, cause);
    foreach (xs[i]) begin
      longint ob;
      longint s;
      longint t_iss;
      longint t_r;
      int     n_en;
      int     n_req;
      string  what;
      tsel_write(VG_TSEL_GCL_CTRL, 32'h0);
      env.g_core.wait_cycles(8);
      make_list(8, l);
      admin_past(l, 5000);
      tsel_read(VG_TSEL_OPER_BASE_NS, v);
      tsel_read(VG_TSEL_OPER_BASE_SEC_LO, lo);
      ob = longint'(lo) * 1_000_000_000 + longint'(v);
      rd_err(cnt, cause);
      n_en = en_ptp.size();
      tsel_write(VG_TSEL_GCL_CTRL, 32'h1);
      env.g_core.wait_cycles(4);
      if (en_ptp.size() != n_en + 1) begin
        fail("GATE_ENABLE write not seen on the register bus");
        continue;
      end
      s = ob + ((en_ptp[$] + LEAD - ob + 999) / 1000) * 1000;
      what = $sformatf("request %0d ns before the restart's first start %0d", xs[i], s);
      tsel_read(VG_TSEL_GCL_STATUS, v);
      if (v[2]) begin
        $display("INFO  %s: skipped, RUNNING set before the first start (GCL_STATUS 0x%08x)",
                 what, v);
        n_skip++;
        continue;
      end
      n_req = req_ptp.size();
      while (now_ns() < s - xs[i] - ctrl_delay - 40) env.g_core.wait_cycles(8);
      while (now_ns() < s - xs[i] - ctrl_delay) env.g_core.wait_cycles(1);
      t_iss = now_ns();
      tsel_write(VG_TSEL_GCL_CTRL, 32'h3);
      env.g_core.wait_cycles(4);
      if (req_ptp.size() != n_req + 1) begin
        fail($sformatf("%s: request not seen on the register bus", what));
        continue;
      end
      t_r = req_ptp[$];
      ctrl_delay = t_r - t_iss;
      $display("INFO  %s: request at start %0d ns", what, t_r - s);
      if (t_r > s - 20) fail($sformatf("%s: request came %0d ns before the start only", what, s - t_r));
      wait_ptp(s + 600);
      tsel_read(VG_TSEL_GCL_STATUS, v);
      $display("INFO  %s: GCL_STATUS 0x%08x 600 ns after the start", what, v);
      if (v[2]) n_run++;
      rd_err(cnt, cause);
      if (cnt != 0) fail($sformatf("%s (not running): GCL_CFG_CHANGE_ERR %0d, expected 0", what, cnt));
      if ((cause & IRQ_GCL_CFG_ERR) != 0)
        fail($sformatf("%s (not running): IRQ_CAUSE.GCL_CFG_ERR set", what));
    end
    $display("INFO  %s: %0d not-running requests, %0d skipped, %0d with the schedule running after the start",
             name, 6 - n_skip, n_skip, n_run);
    if (n_skip == 6) fail("every not-running request skipped");
    if (n_run == 0) fail("no not-running request with the schedule started before the resolution ended");
    tsel_write(VG_TSEL_GCL_CTRL, 32'h0);
    env.g_core.wait_cycles(8);
    make_list(8, l);
    start_idle(l, 1000);
    for (int j = 0; j < 2; j++) begin
      rd_err(cnt, cause);
      make_list(8, l);
      admin_past(l, 3000);
      tsel_read(VG_TSEL_GCL_STATUS, v);
      if (!v[2] || v[0]) fail($sformatf("running request %0d: GCL_STATUS 0x%08x before it", j, v));
      tsel_write(VG_TSEL_GCL_CTRL, 32'h3);
      env.g_core.wait_cycles(1000);
      rd_err(cnt, cause);
      if (cnt != 1)
        fail($sformatf("running request %0d, base in the past: GCL_CFG_CHANGE_ERR %0d, expected 1", j, cnt));
      if ((cause & IRQ_GCL_CFG_ERR) == 0)
        fail($sformatf("running request %0d, base in the past: IRQ_CAUSE.GCL_CFG_ERR clear", j));
      // Let the change switch before the next request.
      for (int i = 0; i < 40; i++) begin
        env.g_core.wait_cycles(400);
        tsel_read(VG_TSEL_GCL_STATUS, v);
        if (!v[0] && v[2]) break;
      end
      if (v[0] || !v[2]) fail($sformatf("running request %0d: GCL_STATUS 0x%08x after it", j, v));
    end
  endtask

  virtual task run();
    vg_gcl_model::entry_t l[$];
    longint os[$];
    bit     ok;
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    set_time(50, 200_000_000 + $urandom_range(100_000_000));
    env.sb_line.prio_check = 1'b0;
    env.reg_write(16'h0020, 32'h1f_ffff);
    fork
      req_monitor();
      rd_monitor();
      step_mon();
    join_none
    env.g_core.wait_cycles(2000);
    // Calibration of the step's issue-to-pulse delay (a zero step before any schedule).
    step_aimed(now_ns() + 100, 1'b0, 0, ok);
    $display("INFO  %s: TSU_CMD issue to the cycle before the step pulse %0d ns", name, step_delay);
    for (int o = -30; o <= 30; o += 2) os.push_back(o);
    for (int o = -6; o <= 6; o++) os.push_back(o);
    make_list(8, l);
    start_idle(l, 128);
    foreach (os[i]) begin
      make_list(8, l);
      step_point(l, os[i], i % 2 == 1, (i % 2 == 1) ? 7000 : 3000, (3 * i) % 11);
    end
    $display("INFO  %s: bus time before the step pulse, ns from T:%s", name, offs);
    $display("INFO  %s: %0d points, %0d failed, %0d within 2 ns of T", name, n_pts,
             bad_pts.size(), n_near);
    foreach (bad_pts[i]) $display("INFO  failing %s", bad_pts[i]);
    if (bad_pts.size() != 0) fail($sformatf("%0d of %0d time-step points failed", bad_pts.size(), n_pts));
    if (n_near == 0) fail("no step within 2 ns of the ConfigChangeTime");
    cfg_err_phase();
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
