// cbs_lo_rewrite_25g / sensor_cbs_lo_rewrite_10g: a loCredit rewritten below the credit of a
// shaper whose gate is closed (doc/uarch/tsel.rst, "Credit-based shapers", "Bounds
// rewritten": a credit below the new -loCredit is set to it in the first cycle with a charge
// or with the gate open; with the gate closed and no charge it stays frozen, out of range).
// Shaper 0 on class 0 at idleSlope 5 % of the line (sendSlope = (64 - idle bits per cycle) x
// 2^16), hiCredit 12000 bits, loCredit 60000 bits. A list of two entries: every gate open for
// W ns, then class 0 closed for 30000 ns, with W = the line time of a 1518-octet frame with
// preamble and IPG + GCL_GB_MARGIN + 150 ns, so that one frame of 1514 octets without FCS,
// queued while the gate is closed, goes at the opening and ends just before the close. 1000 ns
// into the closed entry CBS_CREDIT0 is read (c0: the credit after the frame, below -3000 bits
// or the test has not reached its input); at 10000 ns loCredit is written 3000, so the gate
// opens 20 us later with class 0 idle. CBS_CREDIT0 is polled from 2000 ns before the opening
// to 2000 ns after the next close, each read bracketed by the PTP times [ta, tb] of its start
// and end on the register bus. Model (the page's rules): c0 until the opening plus the
// gate-state latency L (0 to 16 core cycles), then -3000 bits, then min(-3000 + idleSlope x t,
// 0) for the W ns of the open entry, then frozen (the recovery goes on in the next cycle). Each
// read must lie between the model at (ta, L = 16 cycles) and at (tb, L = 0), within 1 bit of
// rounding and with the accrual two core cycles short or one long (whole cycles; the clamp
// cycle accrues nothing); so a credit that recovers from c0 instead, or that is set anywhere
// but -loCredit, fails; at least five reads fall inside the open window. The bound checkers run
// throughout (the shaper checker's a_recover and a_range see the clamp); the frame lies inside
// its window (schedule checker); line and host RX scoreboards.
class vg_test_cbs_lo_rewrite extends vg_test_gcl;
  typedef struct {
    longint ta;
    longint tb;
    longint v;  // bits x 2^8
  } rd_t;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 20_000_000;
  endfunction

  virtual task run();
    vg_gcl_model::entry_t l[$];
    vg_gcl_model::entry_t e;
    int        nc = env.num_classes;
    bit [7:0]  all = 8'((1 << nc) - 1);
    real       line_bits = s25g ? 64.0 : 25.6;  // line bits per core cycle
    real       idle = line_bits * 0.05;         // idleSlope, bits per core cycle
    real       idle_ns = idle / 2.56;           // bits per ns
    int        lo_new = 3000;
    longint    w;
    longint    cyc;
    longint    cct;
    longint    s;
    longint    t_open;
    longint    c0;
    longint    lmax_ns = 41;  // 16 core cycles
    int        n_rd = 0;
    int        n_bad = 0;
    int        n_clamped = 0;
    int        n_open = 0;
    rd_t       rd[$];
    bit [31:0] v;
    bit [11:0] base = 12'(VG_TSEL_CBS_CTRL0);
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    sched = new("sched_chk", env, ptp, gcl);
    set_time(60, $urandom_range(100_000_000));
    env.sb_line.prio_check = 1'b0;
    tsel_read(VG_TSEL_GB_MARGIN, v);
    w = longint'($ceil(real'(1538) * 8.0 / (line_bits / 2.56))) + longint'(v[15:0]) + 150;
    cyc = w + 30_000;
    tsel_write(base + 12'h4, 32'(longint'(idle * 65536.0)));
    tsel_write(base + 12'h8, 32'(longint'((64.0 - idle) * 65536.0)));
    tsel_write(base + 12'hc, 32'd12000);
    tsel_write(base + 12'h10, 32'd60000);
    tsel_write(base, 32'h100);  // enable, class 0
    fork
      req_monitor();
    join_none
    e.op = vg_gcl_model::SET_GATES;
    e.gates = all;
    e.interval = w;
    l.push_back(e);
    e.gates = all & ~8'h01;
    e.interval = 30_000;
    l.push_back(e);
    config_change(l, now_ns() + 30_000, cyc, 0, cct);
    // The frame is queued in the closed entry of the first cycle and goes at the next opening.
    s = cct + cyc;
    wait_ptp(s - 10_000);
    send(make_frame(1514, 3'd0, VG_TSCMD_NONE));
    wait_ptp(s + w + 1000);
    if (env.sb_line.outstanding() != 0)
      fail("the class 0 frame is not on the line before its gate closed");
    tsel_read(VG_TSEL_CBS_CREDIT0, v);
    c0 = longint'(int'(v));
    $display("INFO  %s: W %0d ns, idleSlope %0.3f bits/cycle; credit after the frame %0.2f bits",
             name, w, idle, real'(c0) / 256.0);
    if (c0 >= -longint'(lo_new) * 256)
      fail($sformatf("credit %0.2f bits after the frame, not below -%0d: the input was not reached",
                     real'(c0) / 256.0, lo_new));
    wait_ptp(s + w + 10_000);
    tsel_write(base + 12'h10, 32'(lo_new));
    t_open = s + cyc;
    wait_ptp(t_open - 2000);
    // Poll from before the opening to 2000 ns after the next close.
    while (now_ns() < t_open + w + 2000) begin
      rd_t r;
      r.ta = now_ns();
      tsel_read(VG_TSEL_CBS_CREDIT0, v);
      r.tb = now_ns();
      r.v = longint'(int'(v));
      rd.push_back(r);
    end
    foreach (rd[i]) begin
      real lo_b;
      real hi_b;
      // model(t, L): c0 before t_open + L, else min(-lo + idle x (min(t - L, t_open + W) -
      // t_open), 0): the credit accrues from the opening to the close, each seen L late
      // The open time the shaper sees is whole cycles, and the clamp cycle accrues nothing:
      // the accrual may fall short by two cycles and exceed by one.
      real ta_l = real'(rd[i].ta - t_open - lmax_ns);
      real tb_l = real'(rd[i].tb - t_open);
      if (ta_l >= 0.0 && tb_l <= real'(w)) n_open++;
      if (ta_l > real'(w)) ta_l = real'(w);
      if (tb_l > real'(w)) tb_l = real'(w);
      lo_b = (ta_l < 0.0) ? real'(c0) / 256.0 : -real'(lo_new) + idle_ns * (ta_l - 5.12);
      hi_b = (tb_l < 0.0) ? real'(c0) / 256.0 : -real'(lo_new) + idle_ns * (tb_l + 2.56);
      if (ta_l >= 0.0 && lo_b < -real'(lo_new)) lo_b = -real'(lo_new);
      if (lo_b > 0.0) lo_b = 0.0;
      if (hi_b > 0.0) hi_b = 0.0;
      n_rd++;
      if (rd[i].v == -longint'(lo_new) * 256) n_clamped++;
      if (real'(rd[i].v) / 256.0 < lo_b - 1.0 || real'(rd[i].v) / 256.0 > hi_b + 1.0) begin
        n_bad++;
        if (n_bad <= 10)
          fail($sformatf("CBS_CREDIT0 %0.2f bits read at %0d..%0d ns from the gate opening: model %0.2f .. %0.2f",
                         real'(rd[i].v) / 256.0, rd[i].ta - t_open, rd[i].tb - t_open, lo_b,
                         hi_b));
      end
    end
    $display("INFO  %s: %0d reads of CBS_CREDIT0 around the opening (%0d inside the open window), %0d outside the model, %0d at -loCredit",
             name, n_rd, n_open, n_bad, n_clamped);
    if (n_open < 5) fail($sformatf("only %0d reads of CBS_CREDIT0 inside the open window", n_open));
    env.g_core.wait_cycles(2000);
    gcl.build(0, now_ns() + 1_000_000);
    sched.report();
    if (sched.n_frames != 1) fail($sformatf("%0d frames on the line, 1 sent", sched.n_frames));
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
