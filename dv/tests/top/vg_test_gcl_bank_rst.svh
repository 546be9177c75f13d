// gcl_bank_soft_rst_25g (gateway) / sensor_gcl_bank_soft_rst_10g (sensor port, +TEST=
// gcl_bank_soft_rst_10g): the gate control list's administrative and operational banks over a
// datapath soft reset. The register map says a soft reset (MAC_CTRL.SOFT_RST) keeps
// configuration and stops the schedule; the selector page ("Gate control list", "Reset") says
// that at each switch the banks swap roles, that the RAM banks have no reset and that software
// programs a new change after a soft reset. The bank model of the test follows those rules: a
// list write sets entries of the administrative bank, a switch swaps the roles, a soft reset
// changes neither. Two rounds, each from a stopped schedule (power-on, then a soft reset between
// the rounds):
// 1. round 1 one list switch, round 2 two: lists S (2 to 6 entries, gate states the complement
//    of list B's entry of the same index (random past B's length), intervals of 1000 to 4000 ns
//    unlike B's) started with a base time in the future (GCL_CTRL = 3); after each switch
//    GCL_STATUS, the operational copies and the operational bank (GCL_ACC_ADDR BANK 1) read back
//    as that list;
// 2. list B (2 to 6 entries of random gate states, each class open in one of them, no two
//    neighbours alike, distinct intervals of 1500 to 4000 ns; cycle the sum of the intervals)
//    written to the administrative bank with GCL_ADMIN_LIST_LEN, GCL_ADMIN_CYCLE and
//    GCL_ADMIN_CYCLE_EXT 0, no change requested, read back with BANK 0;
// 3. MAC_CTRL.SOFT_RST set for 302 ns (118 core cycles) with TX_EN and RX_EN clear, then
//    cleared; as the driver's initialization does, STATS_STATUS polled to INIT_DONE and TX_EN and
//    RX_EN set; link up again. GCL_STATUS reads CONFIG_PENDING, CCT_VALID, RUNNING and OPER_VALID
//    0, GCL_ADMIN_LIST_LEN and GCL_ADMIN_CYCLE B's values, the administrative entries list B;
// 4. a new base time in the future and GCL_CTRL = 3 only (length and cycle as kept): GCL_CCT_*
//    against the model (vg_gcl_model); after the switch GCL_STATUS and the operational copies
//    (GCL_OPER_LIST_LEN entries executed per cycle = B's length); then every class backlogged
//    with frames of 60 to 1000 octets from 200 ns after the ConfigChangeTime for six cycles of B
//    (at least 30 us) and drained while B runs: every frame wholly inside an open span of its
//    class in the model's timeline of B from the ConfigChangeTime on (schedule checker), at
//    least 3 frames of every class; GCL_STATUS read every 50 to 200 core cycles: RUNNING,
//    OPER_VALID, no change pending, the current entry index below B's length and the entry of
//    the model at a time between 100 ns before the read's start and 100 ns after its end, every
//    entry of B read so at least once;
//    GCL_LATE 0; the operational bank reads list B and the administrative bank the last list S;
//    line and host RX scoreboards of the round.
// The soft reset between the rounds checks the administrative bank before and after as well.
class vg_test_gcl_bank_rst extends vg_test_gcl;
  typedef vg_gcl_model::entry_t entry_t;
  typedef entry_t list_t[$];
  typedef entry_t bank_t[int];

  typedef struct {
    longint    t0;
    longint    t1;
    bit [31:0] v;
  } sample_t;

  bank_t    adm_m;   // administrative bank by the page's rules (entries known to the test)
  bank_t    opr_m;   // operational bank
  bit [7:0] all_g;
  int       round = 0;
  int       n_rd_bad = 0;  // entries read back unlike the bank model

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 4_000_000;
    max_len = 1000;
  endfunction

  function string ent_str(entry_t e);
    return $sformatf("gates 0x%02x op %0d interval %0d ns", e.gates, int'(e.op), e.interval);
  endfunction

  function longint list_sum(list_t l);
    longint s = 0;
    foreach (l[i]) s += l[i].interval;
    return s;
  endfunction

  // List B: n entries, every class open in at least one (each interval holds the longest frame
  // with its guard band), no two neighbours (also the last and the first) with the same gate
  // states, no two intervals alike.
  function list_t gen_b(int n);
    list_t b;
    for (int tries = 0; tries < 100_000; tries++) begin
      bit [7:0] u = 8'h00;
      bit       ok = 1'b1;
      b.delete();
      for (int i = 0; i < n; i++) begin
        entry_t e;
        e.op = vg_gcl_model::SET_GATES;
        e.gates = 8'($urandom) & all_g;
        e.interval = longint'($urandom_range(4000, 1500));
        b.push_back(e);
        u |= e.gates;
      end
      if (u != all_g) ok = 1'b0;
      for (int i = 0; i < n; i++) begin
        if (b[i].gates == b[(i+1)%n].gates) ok = 1'b0;
        for (int j = 0; j < i; j++) if (b[j].interval == b[i].interval) ok = 1'b0;
      end
      if (ok) return b;
    end
    fail("no list B with every class open found");
    return b;
  endfunction

  // A list S of n entries: gate states the complement of B's entry of the same index (random
  // past B's length), intervals unlike B's and unlike each other.
  function list_t gen_s(int n, list_t b);
    list_t s;
    for (int i = 0; i < n; i++) begin
      entry_t e;
      bit     ok;
      e.op = vg_gcl_model::SET_GATES;
      e.gates = (i < b.size()) ? (~b[i].gates & all_g) : (8'($urandom) & all_g);
      do begin
        e.interval = longint'($urandom_range(4000, 1000));
        ok = !(i < b.size() && e.interval == b[i].interval);
        foreach (s[j]) if (s[j].interval == e.interval) ok = 1'b0;
      end while (!ok);
      s.push_back(e);
    end
    return s;
  endfunction

  // A list written to the administrative bank from entry 0.
  task write_admin(list_t l);
    write_list(l);
    foreach (l[i]) adm_m[i] = l[i];
  endtask

  // A schedule switch: the banks swap roles.
  function void bank_switch();
    bank_t t = opr_m;
    opr_m = adm_m;
    adm_m = t;
  endfunction

  // Every entry of bank (0 administrative, 1 operational) that the bank model knows, read
  // through GCL_ACC_ADDR and GCL_RD_GATES / GCL_RD_INTERVAL.
  task read_bank(bit bank, string what, string lname);
    bank_t     exp;
    bit [31:0] g;
    bit [31:0] iv;
    int        bad = 0;
    string     bname = bank ? "operational" : "administrative";
    if (bank) exp = opr_m;
    else exp = adm_m;
    foreach (exp[i]) begin
      tsel_write(VG_TSEL_ACC_ADDR, (32'(bank) << 16) | 32'(i));
      tsel_read(VG_TSEL_RD_GATES, g);
      tsel_read(VG_TSEL_RD_INTERVAL, iv);
      if ((g[7:0] & all_g) != exp[i].gates || g[9:8] != 2'(exp[i].op) ||
          longint'(iv[29:0]) != exp[i].interval) begin
        bad++;
        fail({$sformatf("round %0d, %s: %s entry %0d reads ", round, what, bname, i),
              $sformatf("gates 0x%02x op %0d interval %0d ns, ", g[7:0] & all_g, g[9:8],
                        iv[29:0]),
              $sformatf("%s has %s", lname, ent_str(exp[i]))});
      end
    end
    n_rd_bad += bad;
    $display("INFO  round %0d, %s: %0d %s entries read, %0d differ from %s", round, what,
             exp.size(), bname, bad, lname);
  endtask

  // MAC_CTRL.SOFT_RST for 118 core cycles (302 ns), then the driver's steps after it. The line
  // monitors leave the line during the reset (its words are no 64b/66b stream) and lock again.
  task soft_reset(string what);
    bit [31:0] mc = 32'(s25g) << 4;
    bit [31:0] st;
    int        n = 0;
    env.discard = 1'b1;
    env.line_monitor_stop();
    env.serdes.rx_line = null;
    env.reg_write(16'h0010, mc | 32'h100);
    env.g_core.wait_cycles(118);
    env.reg_write(16'h0010, mc);
    do begin
      env.reg_read(STATS_STATUS, st);
      n++;
    end while (!st[4] && n < 2000);
    if (!st[4]) fail($sformatf("round %0d, %s: STATS_STATUS.INIT_DONE never read 1", round, what));
    env.reg_write(16'h0010, mc | 32'h3);
    env.g_core.wait_cycles(64);
    env.line_monitor_restart();
    env.discard = 1'b0;
    wait_link(300);
    rx_line.reset_lock();
    env.serdes.rx_line = rx_line;
    env.reg_write(16'h0020, 32'h1f_ffff);
    $display("INFO  round %0d: soft reset %s done at PTP %0d ns", round, what, now_ns());
  endtask

  // After a soft reset: the schedule stopped, no change pending.
  task check_stopped(string what);
    bit [31:0] v;
    tsel_read(VG_TSEL_GCL_STATUS, v);
    if (v[3:0] != 4'h0)
      fail({$sformatf("round %0d, %s: GCL_STATUS 0x%08x ", round, what, v),
            $sformatf("(pending %0d, CCT valid %0d, running %0d, oper valid %0d), ", v[0], v[1],
                      v[2], v[3]),
            "all 0 expected"});
  endtask

  // The operational copies after the switch to l (base in the future: the base is the
  // ConfigChangeTime), and the operational bank.
  task after_switch(list_t l, longint base, string lname);
    bit [31:0] v;
    check_oper(l, base, list_sum(l), 0);
    tsel_read(VG_TSEL_OPER_LIST_LEN, v);
    if (v[24:16] != l.size())
      fail($sformatf("round %0d, %s running: GCL_OPER_LIST_LEN entries per cycle %0d, %0d expected",
                     round, lname, v[24:16], l.size()));
    bank_switch();
  endtask

  // Config change after the soft reset: only the base time is written (the list, its length
  // and its cycle are as kept); GCL_CCT_* against the model gb.
  task change_kept(vg_gcl_model gb, longint base, output longint cct);
    bit [31:0] v;
    bit [31:0] lo;
    bit [31:0] hi;
    longint    got;
    int        n_req = req_ptp.size();
    tsel_write(VG_TSEL_ADMIN_BASE_NS, 32'(base % 1_000_000_000));
    tsel_write(VG_TSEL_ADMIN_BASE_SEC_LO, 32'(base / 1_000_000_000));
    tsel_write(VG_TSEL_ADMIN_BASE_SEC_HI, 32'h0);
    gb.admin_base = base;
    tsel_write(VG_TSEL_GCL_CTRL, 32'h3);
    env.g_core.wait_cycles(4);
    if (req_ptp.size() != n_req + 1) begin
      fail($sformatf("round %0d: config change request not seen on the register bus", round));
      cct = base;
      return;
    end
    cct = gb.config_change(req_ptp[$] + 8192);
    for (int i = 0; i < 200; i++) begin
      tsel_read(VG_TSEL_GCL_STATUS, v);
      if (v[1]) break;
    end
    if (!v[1]) fail($sformatf("round %0d: GCL_STATUS 0x%08x, CCT_VALID not set after the request",
                              round, v));
    tsel_read(VG_TSEL_CCT_NS, v);
    tsel_read(VG_TSEL_CCT_SEC_LO, lo);
    tsel_read(VG_TSEL_CCT_SEC_HI, hi);
    got = longint'({hi[15:0], lo}) * 1_000_000_000 + longint'(v);
    if (got != cct)
      fail($sformatf("round %0d: GCL_CCT %0d ns, model ConfigChangeTime %0d ns", round, got, cct));
  endtask

  task run_round(int n_sw);
    list_t       b = gen_b($urandom_range(6, 2));
    list_t       s;
    vg_gcl_model gb = new();
    longint      cyc_b = list_sum(b);
    longint      base;
    longint      cct;
    longint      t_end;
    sample_t     smp[$];
    int          seen[int];
    int          per_cls[int];
    bit [31:0]   v;
    int          e0 = vg_report::errors;
    int          rd0 = n_rd_bad;
    int          n_st_bad = 0;
    round++;
    gcl = new();
    foreach (b[i])
      $display("INFO  round %0d: list B entry %0d: %s", round, i, ent_str(b[i]));
    // 1. The switches before the reset, from a stopped schedule.
    for (int k = 0; k < n_sw; k++) begin
      s = gen_s($urandom_range(6, 2), b);
      foreach (s[i])
        $display("INFO  round %0d: list S%0d entry %0d: %s", round, k + 1, i, ent_str(s[i]));
      write_admin(s);
      base = now_ns() + 30_000;
      config_change(s, base, list_sum(s), 0, cct, 1'b1);
      wait_ptp(cct + 2000);
      after_switch(s, base, $sformatf("S%0d", k + 1));
      read_bank(1'b1, $sformatf("list S%0d running", k + 1), $sformatf("S%0d", k + 1));
    end
    // 2. List B into the administrative bank, no change requested.
    write_admin(b);
    tsel_write(VG_TSEL_ADMIN_LIST_LEN, 32'(b.size()));
    tsel_write(VG_TSEL_ADMIN_CYCLE, 32'(cyc_b));
    tsel_write(VG_TSEL_ADMIN_CYCLE_EXT, 32'h0);
    read_bank(1'b0, "list B written, before the soft reset", "list B");
    // 3. The soft reset.
    soft_reset($sformatf("after %0d switch(es)", n_sw));
    check_stopped("after the soft reset");
    tsel_read(VG_TSEL_ADMIN_LIST_LEN, v);
    if (v[8:0] != b.size())
      fail($sformatf("round %0d: GCL_ADMIN_LIST_LEN %0d after the soft reset, %0d written", round,
                     v[8:0], b.size()));
    tsel_read(VG_TSEL_ADMIN_CYCLE, v);
    if (longint'(v[29:0]) != cyc_b)
      fail($sformatf("round %0d: GCL_ADMIN_CYCLE %0d after the soft reset, %0d written", round,
                     v[29:0], cyc_b));
    read_bank(1'b0, "after the soft reset", "list B");
    // 4. A change with the kept list, then traffic while B runs.
    foreach (b[i]) gb.admin.push_back(b[i]);
    gb.admin_cycle = cyc_b;
    gb.admin_ext = 0;
    base = now_ns() + 30_000;
    change_kept(gb, base, cct);
    wait_ptp(cct + 200);
    after_switch(b, base, "B");
    env.sb_line = new($sformatf("sb_line_round%0d", round));
    env.sb_line.check_line = 1'b1;
    env.sb_line.prio_check = 1'b0;
    env.sb_rx = new($sformatf("sb_host_rx_round%0d", round));
    env.sb_rx.check_class = 1'b1;
    env.sb_rx.check_status = 1'b1;
    env.sb_rx.status_mask = env.model.status_mask();
    env.sb_rx.cov = env.cov;
    sched = new($sformatf("sched_chk_round%0d", round), env, ptp, gb);
    keep_busy = 1'b1;
    fork
      traffic();
    join_none
    t_end = cct + ((6 * cyc_b > 30_000) ? 6 * cyc_b : 30_000);
    while (now_ns() < t_end) begin
      sample_t r;
      r.t0 = now_ns();
      tsel_read(VG_TSEL_GCL_STATUS, r.v);
      r.t1 = now_ns();
      smp.push_back(r);
      env.g_core.wait_cycles($urandom_range(200, 50));
    end
    keep_busy = 1'b0;
    drain(150_000);
    gb.build(cct, now_ns() + 1000);
    sched.report();
    foreach (sched.recs[i]) if (sched.recs[i].cls >= 0) per_cls[sched.recs[i].cls]++;
    for (int c = 0; c < env.num_classes; c++)
      if (!per_cls.exists(c) || per_cls[c] < 3)
        fail($sformatf("round %0d: %0d frames of class %0d on the line while list B ran", round,
                       per_cls.exists(c) ? per_cls[c] : 0, c));
    foreach (smp[i]) begin
      int idx = int'(smp[i].v[23:16]);
      int w0 = gb.win_at(smp[i].t0 - 100);
      int w1 = gb.win_at(smp[i].t1 + 100);
      bit ok = 1'b0;
      bit st_ok = !smp[i].v[0] && smp[i].v[2] && smp[i].v[3];
      if (w0 >= 0 && w1 >= w0)
        for (int w = w0; w <= w1; w++) if (gb.tl[w].entry == idx) ok = 1'b1;
      if (!st_ok)
        fail($sformatf("round %0d: GCL_STATUS 0x%08x at PTP %0d ns while list B runs", round,
                       smp[i].v, smp[i].t0));
      if (idx >= b.size() || !ok)
        fail({$sformatf("round %0d: GCL_STATUS entry index %0d read at PTP %0d..%0d ns; ", round,
                        idx, smp[i].t0, smp[i].t1),
              $sformatf("list B (%0d entries) has entry %0d there", b.size(),
                        (w0 >= 0) ? gb.tl[w0].entry : -1)});
      if (!st_ok || idx >= b.size() || !ok) n_st_bad++;
      else seen[idx] = 1;
    end
    for (int i = 0; i < b.size(); i++)
      if (!seen.exists(i))
        fail($sformatf("round %0d: entry %0d of list B never read in GCL_STATUS at its time%s",
                       round, i, $sformatf(" (%0d reads)", smp.size())));
    $display("INFO  round %0d: %0d GCL_STATUS reads while list B ran, %0d line frames checked",
             round, smp.size(), sched.n_frames);
    tsel_read(VG_TSEL_GCL_LATE, v);
    if (v != 0) fail($sformatf("round %0d: GCL_LATE %0d", round, v));
    read_bank(1'b1, "list B running", "list B");
    read_bank(1'b0, "list B running", $sformatf("S%0d", n_sw));
    if (env.sb_line.report() != 0) fail($sformatf("round %0d: line scoreboard", round));
    if (env.sb_rx.report() != 0) fail($sformatf("round %0d: host RX scoreboard", round));
    $display({$sformatf("INFO  round %0d summary: %0d entries read back unlike the bank model, ",
                        round, n_rd_bad - rd0),
              $sformatf("%0d of %0d GCL_STATUS reads wrong, ", n_st_bad, smp.size()),
              $sformatf("%0d of %0d line frames outside list B's windows, ", sched.n_errors,
                        sched.n_frames),
              $sformatf("%0d error(s) in the round", vg_report::errors - e0)});
    sched = null;
  endtask

  virtual task run();
    all_g = 8'((1 << env.num_classes) - 1);
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    set_time(50, $urandom_range(100_000_000));
    env.reg_write(16'h0020, 32'h1f_ffff);
    fork
      req_monitor();
    join_none
    env.g_core.wait_cycles(2000);
    run_round(1);
    // Between the rounds: a soft reset while list B runs; the administrative bank keeps the
    // last list S, and round 2 starts from the stopped schedule.
    read_bank(1'b0, "before the soft reset between the rounds", "the last list S");
    soft_reset("between the rounds");
    check_stopped("after the soft reset between the rounds");
    read_bank(1'b0, "after the soft reset between the rounds", "the last list S");
    run_round(2);
    tsel_write(VG_TSEL_GCL_CTRL, 32'h0);
    ts_metrics(1'b0, 1'b0);
  endtask
endclass
