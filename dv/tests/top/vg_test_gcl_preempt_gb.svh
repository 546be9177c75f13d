// gcl_preempt_gb_25g / gcl_preempt_gb_10g / sensor_gcl_preempt_gb_10g: the guard band of a
// preemptable class (IEEE 802.1Q enhancements for scheduled traffic: a frame is not available
// for transmission if there is not enough time to transmit it before the next gate close of
// its queue; requirements' corner case "a gate closing while a fragment is in flight").
// Class 0 preemptable (TSEL_PMAC_MAP), TXMM_CTRL MERGE_EN and VERIFY_DIS (preemption active),
// GCL_HOLD_ADV and GCL_REL_ADV at their reset value 0.
// Phase 1: a list of two SetGateStates entries, every gate open for 6000 ns, then class 0
// closed for 4000 ns (cycle 10000 ns), no hold anywhere; 60 frames of class 0 of 1514 octets
// without FCS queued.
// Phase 2 (the same traffic after phase 1 has drained): Set-And-Release-MAC every gate open
// 4700 ns, Set-And-Hold-MAC every gate open 1300 ns, SetGateStates class 0 closed 4000 ns (the
// hold rises inside a frame that started in the open entry at both speeds: 4700 ns is not a
// whole number of 1518-octet frame times from the cycle start).
// Checks on the TX line (PMA TX monitor, PTP time): every mPacket of class 0 (whole frame,
// first fragment or continuation) starts and ends inside one open window of class 0 of the
// gate control list model's timeline; in phase 2 at least one frame is cut (continuation
// fragments counted by the mPacket checker); every frame delivered whole (line scoreboard
// with the mPacket checker's reassembly, host RX scoreboard).
class vg_test_gcl_preempt_gb extends vg_test_gcl;
  int n_bad = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 40_000_000;
  endfunction

  // Every line record of class 0 starting in [t0, t1) (the only traffic: continuations are of
  // class 0) inside one open window of class 0; returns the number checked.
  function int check_mpkts(longint t0, longint t1, string phase);
    int n = 0;
    foreach (sched.recs[i]) begin
      vg_sched_checker::rec_t r = sched.recs[i];
      longint o0;
      longint o1;
      bit     ok;
      if (r.t0 < t0 || r.t0 >= t1 || !(r.cont || r.cls == 0)) continue;
      n++;
      ok = gcl.open_span(r.t0, r.t0, 0, o0, o1);
      if (!ok || r.t1 > o1) begin
        n_bad++;
        if (n_bad <= 20) begin
          string kind = r.cont ? "continuation" : "mPacket";
          string what = !ok ? "starts with its gate closed" :
              $sformatf("ends %0d ns after its gate closed at %0d", r.t1 - o1, o1);
          fail($sformatf("%s: class 0 %s of %0d octets %0d..%0d ns %s", phase, kind, r.len,
                         r.t0, r.t1, what));
        end
      end
    end
    return n;
  endfunction

  task phase_traffic(int n);
    for (int i = 0; i < n; i++) send(make_frame(1514, 3'd0, VG_TSCMD_NONE));
    drain(4_000_000);
  endtask

  virtual task run();
    vg_gcl_model::entry_t l1[$];
    vg_gcl_model::entry_t l2[$];
    vg_gcl_model::entry_t e;
    int        nc = env.num_classes;
    bit [7:0]  all = 8'((1 << nc) - 1);
    longint    cct1;
    longint    cct2;
    int        frag1;
    int        frag2;
    int        n1;
    int        n2;
    gcl = new();
    bring_up($urandom_range(65), 0.0);
    chk.check_rx = 1'b0;  // RX timestamps: ptp_ts_*
    sched = new("sched_chk", env, ptp, gcl);
    set_time(40, $urandom_range(100_000_000));
    env.sb_line.prio_check = 1'b0;
    env.reg_write({VG_WIN_TSEL, VG_TSEL_PMAC_MAP}, 32'h1);
    env.reg_write(16'h6000, 32'h3);  // TXMM_CTRL: MERGE_EN, VERIFY_DIS
    env.mpkt.add_frag_size = env.model.add_frag_size;
    env.mpkt.preempt_active = env.model.preempt_active();
    if (!env.mpkt.preempt_active) fail("the reference model does not see preemption active");
    sched.preempt_active = 1'b1;
    sched.pmac_map = 8'h01;
    fork
      req_monitor();
    join_none
    env.g_core.wait_cycles(2000);
    // Phase 1: no hold before the close.
    e.op = vg_gcl_model::SET_GATES;
    e.gates = all;
    e.interval = 6000;
    l1.push_back(e);
    e.gates = all & ~8'h01;
    e.interval = 4000;
    l1.push_back(e);
    config_change(l1, now_ns() + 30_000, 10_000, 0, cct1);
    wait_ptp(cct1 + 1000);
    frag1 = env.mpkt.n_fragments;
    phase_traffic(60);
    // Phase 2: Set-And-Hold-MAC before the close, released at the cycle start.
    e.op = vg_gcl_model::SET_AND_RELEASE;
    e.gates = all;
    e.interval = 4700;
    l2.push_back(e);
    e.op = vg_gcl_model::SET_AND_HOLD;
    e.interval = 1300;
    l2.push_back(e);
    e.op = vg_gcl_model::SET_GATES;
    e.gates = all & ~8'h01;
    e.interval = 4000;
    l2.push_back(e);
    config_change(l2, now_ns() + 30_000, 10_000, 0, cct2);
    wait_ptp(cct2 + 1000);
    frag2 = env.mpkt.n_fragments;
    phase_traffic(60);
    env.g_core.wait_cycles(2000);
    gcl.build(0, now_ns() + 1_000_000);
    sched.report();
    n1 = check_mpkts(cct1, cct2, "no hold");
    n2 = check_mpkts(cct2, now_ns() + 1_000_000, "hold");
    $display("INFO  %s: class 0 mPackets checked: %0d without a hold, %0d with it; continuation fragments: %0d without the hold, %0d with it; %0d mPackets outside their window",
             name, n1, n2, frag2 - frag1, env.mpkt.n_fragments - frag2, n_bad);
    vg_report::metric("gcl_preempt_gb_outside", n_bad, "mPackets");
    if (n1 < 60) fail($sformatf("phase 1: %0d class 0 mPackets on the line, 60 frames sent", n1));
    if (n2 < 60) fail($sformatf("phase 2: %0d class 0 mPackets on the line, 60 frames sent", n2));
    if (env.mpkt.n_fragments == frag2) fail("phase 2: no class 0 frame was cut at the hold");
    if (env.mpkt.open) fail("a cut preemptable frame was never continued on the line");
    env.mpkt.report();
    ts_metrics(1'b0, 1'b0);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
