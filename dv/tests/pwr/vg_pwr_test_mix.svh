// Constrained-random power test with preemption, automatic PFC and interrupt events under
// clock gating (pwr_mix_25g, sensor_pwr_mix_10g; doc/testplan.rst, "Power"), through the SerDes
// loopback, so that the block is its own link partner for verification and flow control.
// - Gating: PWR_CG_HOLD read as its reset value 16, then PWR_CG_EN all ones before any other
//   setting; the gating monitor (vg_pwr_checker) judges every idle gap against the 64-cycle
//   target (METRIC cg_off_cycles_max) and every gate must read stopped at the end of each gap.
// - Merge (TX MAC merge page): TSEL_PMAC_MAP random with classes of both MACs (sensor port:
//   class 0 preemptable, class 1 express), MERGE_EN with verification on: the block's verify
//   mPacket comes back, its respond comes back, TXMM_STATUS reads SUCCEEDED (model) and
//   MM_VERIFY_OK is set. Express and preemptable frames are then mixed at line rate, so that
//   express frames arrive at random points of preemptable frames (cut frames counted; at
//   25G at least one is required).
// - Flow control (integration guide, "Flow control", worked example, as the flow-control tests
//   apply it: lossless class, RXC_XOFF / RXC_XON, RXC_LIMIT of the other classes, TXQ_LIMIT
//   with the paused-class rule, TXFR_FC_CTRL PFC mode with AUTO_EN, XOFF quanta and refresh).
//   The host RX holds TREADY low in random phases; the RX fill raises XOFF, the framer's PFC
//   frames go out, come back through the loopback and pause the block's own classes. Every own
//   control frame is checked (vg_fc_gen_checker) and is a pause event for the pause checker
//   (no frame of a paused class starts after the standard's reaction time; classes resume);
//   the worst reaction must also be within the example's link response.
// - Rounds: a burst of both kinds of traffic with two-step timestamp requests, host RX
//   back-pressure phases and (in some rounds) the completion stream held not ready until its
//   FIFO overflows; then the host RX and completion streams are released, everything drains,
//   and an idle gap of random length follows in which every gate must stop.
// - Interrupt events during gating: IRQ_MASK enables RX_DROP (tail drops of the classes other
//   than the lossless one) and CPL_OVERFLOW. At the end of each idle gap, with every gate
//   stopped, irq must be high when one of them is due; IRQ_CAUSE then shows the due causes,
//   is cleared (W1C) and irq falls.
// - Closing checks: line and host RX scoreboards against the reference model (frames missing
//   at host RX only as counted tail drops, none of the lossless class), the mPacket checker,
//   completions plus TS_CPL_DROPS equal to the two-step frames sent, and statistics:
//   TX_FRAMES_OK (data and own control frames on the line), TX and RX PFC counters against
//   the control frames on the line, MM_FRAG_TX / MM_VERIFY_TX / MM_RESPOND_TX and their RX
//   twins against the mPackets on the line (statistics cleared before the verification), RX
//   tail drops per class.
// +PWR_MIX_NO_GATING leaves PWR_CG_EN at 0 and +PWR_MIX_NO_MERGE leaves MERGE_EN clear, for a
// comparison of the other checks; such a run always fails.
class vg_pwr_test_mix extends vg_fc_test_loopback;
  localparam bit [15:0] TXMM_CTRL = 16'h6000;
  localparam bit [15:0] TXMM_STATUS = 16'h6004;
  localparam bit [15:0] TXMM_VERIFY_TIME = 16'h6008;
  localparam bit [15:0] TXMM_MS_CYCLES = 16'h6010;
  localparam bit [15:0] TSEL_PMAC_MAP = 16'h5000;
  localparam bit [15:0] IRQ_MASK = 16'h0024;
  localparam int IRQ_RX_DROP = 8;
  localparam int IRQ_CPL_OVERFLOW = 10;
  localparam int IRQ_MM_VERIFY_OK = 12;
  localparam int VST_SUCCEEDED = 3;

  vg_pwr_checker chk;
  int            n_rounds = 6;
  int            n_lossless = 40;  // lossless-class frames per round
  int            n_others = 24;    // frames of the other classes per round
  int            ts_frames = 0;
  bit [7:0]      pmac_map = 8'h0;
  int            mpkt_f0 = 0;
  int            mpkt_v0 = 0;
  int            mpkt_r0 = 0;
  int            irq_checks = 0;
  int            cpl_rounds = 0;
  // Diagnosis only (+PWR_MIX_NO_GATING): PWR_CG_EN left at 0, the gating checks not run; such
  // a run reports a failure (no gating verdict) and serves to compare the other checks.
  bit            no_gating = 1'b0;
  // Diagnosis only (+PWR_MIX_NO_MERGE): MERGE_EN left clear (every class express); such a run
  // also reports a failure.
  bit            no_merge = 1'b0;

  // Diagnosis of the pause reaction (printed, not a check of its own): per class the end time
  // of the first own XOFF frame of the pause episode in force (-1: none), and the data frames
  // of a class that started more than 1 us after it.
  realtime       xoff_t[8];
  int            late_1us = 0;
  realtime       late_max = 0;

  function new(vg_env env, string name, bit s25g_i);
    super.new(env, name, s25g_i);
    foreach (xoff_t[c]) xoff_t[c] = -1;
    use_mpkt = 1'b1;
    watchdog_cycles = 8_000_000;
    if (!s25g_i) begin
      n_lossless = 60;
      n_others = 30;
    end
    void'($value$plusargs("N_ROUNDS=%d", n_rounds));
    void'($value$plusargs("N_FRAMES=%d", n_lossless));
    no_gating = $test$plusargs("PWR_MIX_NO_GATING");
    no_merge = $test$plusargs("PWR_MIX_NO_MERGE");
  endfunction

  virtual function void on_tx_ctrl(vg_frame a);
    int                 q[8];
    bit [7:0]           vec;
    vg_fc_model::kind_e k = vg_fc_model::parse(a.data, q, vec);
    super.on_tx_ctrl(a);
    if (k != vg_fc_model::FC_PFC) return;
    for (int c = 0; c < env.num_classes; c++) begin
      if (!vec[pfc_bit_of_class(c)]) continue;
      if (q[pfc_bit_of_class(c)] == 0) xoff_t[c] = -1;
      else if (xoff_t[c] < 0) xoff_t[c] = a.t_end;
    end
  endfunction

  virtual function void on_line_frame(vg_frame a, vg_frame e);
    int c = int'(e.cls);
    super.on_line_frame(a, e);
    if (xoff_t[c] < 0 || a.t_start - xoff_t[c] <= 1us) return;
    late_1us++;
    if (a.t_start - xoff_t[c] > late_max) late_max = a.t_start - xoff_t[c];
  endfunction

  // Random class map with classes of both MACs (sensor port: the fixed one).
  function bit [7:0] pick_map();
    bit [7:0] m;
    bit [7:0] all = 8'((1 << env.num_classes) - 1);
    if (env.num_classes == 2) return 8'h01;
    do m = 8'($urandom) & all; while (m == 0 || m == all);
    return m;
  endfunction

  // Power of every gate at the reset hold; the gating monitor started.
  task gating_on();
    bit [31:0] v;
    env.reg_read(vg_pwr_model::A_CG_HOLD, v);
    if (v[7:0] != vg_pwr_model::HOLD_RESET)
      fail($sformatf("PWR_CG_HOLD reads %0d, reset value %0d", v[7:0], vg_pwr_model::HOLD_RESET));
    chk = new({name, "_pwr"}, env);
    chk.run();
    chk.cg_en_mask = vg_pwr_model::CG_ALL;
    env.reg_write(vg_pwr_model::A_CG_EN, 32'(vg_pwr_model::CG_ALL));
    chk.set_mask(vg_pwr_model::closable(vg_pwr_model::CG_ALL), 200, vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    if ((chk.running() & vg_pwr_model::CG_ALL) != 0)
      fail($sformatf("after enabling the gating: %s running",
                     vg_pwr_model::mask_names(chk.running())));
  endtask

  function void sync_mpkt();
    env.mpkt.add_frag_size = env.model.add_frag_size;
    env.mpkt.preempt_active = env.model.preempt_active();
  endfunction

  // MERGE_EN with verification through the loopback, gates enabled.
  task merge_verify();
    bit [31:0] v;
    int        st;
    longint    t0;
    int        afs = $urandom_range(3);
    pmac_map = pick_map();
    env.reg_write(TXMM_MS_CYCLES, 32'd2000);
    env.reg_write(TXMM_VERIFY_TIME, 32'd1);
    env.reg_write(TSEL_PMAC_MAP, 32'(pmac_map));
    env.reg_write(TXMM_CTRL, 32'h1 | (32'(afs) << 4));  // MERGE_EN, verification on
    sync_mpkt();
    t0 = env.g_core.vif.cycles;
    forever begin
      env.g_core.wait_cycles(200);
      env.reg_read(TXMM_STATUS, v);
      st = int'(v[6:4]);
      if (st != int'(vg_ref_model::MM_VERIFYING) && st != int'(vg_ref_model::MM_INITIAL)) break;
      if (env.g_core.vif.cycles - t0 > 200_000) break;
    end
    $display("INFO  %s: PMAC map 0x%02x, ADD_FRAG_SIZE %0d, verify state %0d after %0d cycles",
             name, pmac_map, afs, st, env.g_core.vif.cycles - t0);
    if (st != VST_SUCCEEDED)
      fail($sformatf("verification in the loopback with gating on ended in state %0d (0x%08x), expected SUCCEEDED",
                     st, v));
    env.model.verify_done(1'b1);
    sync_mpkt();
    if (!v[7]) fail($sformatf("TXMM_STATUS 0x%08x: PREEMPT_ACTIVE not set after verification", v));
    if (env.mpkt.n_verify < 1 || env.mpkt.n_respond < 1)
      fail($sformatf("verification: %0d verify and %0d respond mPackets on the line",
                     env.mpkt.n_verify, env.mpkt.n_respond));
    env.reg_read(vg_pwr_model::A_IRQ_CAUSE, v);
    if (!v[IRQ_MM_VERIFY_OK]) fail($sformatf("IRQ_CAUSE 0x%08x: MM_VERIFY_OK not set", v));
    env.reg_write(vg_pwr_model::A_IRQ_CAUSE, 32'(1) << IRQ_MM_VERIFY_OK);
  endtask

  // n host frames of the classes in mask under the paused-class rule of the TX buffer (as
  // host_frames_fit), ts_pct percent with a two-step timestamp request.
  task mix_frames(int n, bit [7:0] mask, int vlan_pct, int ts_pct);
    int sent = 0;
    while (sent < n) begin
      int fit[$];
      for (int c = 0; c < env.num_classes; c++) begin
        if (!mask[c]) continue;
        if (tx_pending[c] == null)
          tx_pending[c] = host_frame_of(3'(c), ex_max_len, 64, vlan_pct);
        if (tx_out_pages[c] + tx_frame_pages(tx_pending[c]) <= txq_limit) fit.push_back(c);
      end
      if (fit.size() == 0) begin
        env.g_core.wait_cycles(8);
        continue;
      end
      begin
        int      c = fit[$urandom_range(fit.size() - 1)];
        int      p = tx_frame_pages(tx_pending[c]);
        vg_frame f = tx_pending[c];
        if ($urandom_range(99) < ts_pct) begin
          f.tscmd = 2'd1;  // two-step
          f.tsid = 8'(f.id);
          ts_frames++;
        end
        tx_out_pages[c] += p;
        tx_out_q[c].push_back(p);
        env.tx_drv.req.put(f);
        tx_pending[c] = null;
        sent++;
      end
    end
  endtask

  // Host RX back-pressure in random phases while running.
  task rx_phases();
    int sc = s25g ? 1 : 2;
    while (running) begin
      env.rx_slv.ready_pct = ($urandom_range(3) == 0) ? 30 : 0;
      #(real'($urandom_range(8000, 1000) * sc) * 1ns);
      env.rx_slv.ready_pct = $urandom_range(100, 70);
      #(real'($urandom_range(6000, 500) * sc) * 1ns);
    end
    env.rx_slv.ready_pct = 100;
  endtask

  // Frames missing at host RX so far (skipped, or still expected after the drain: tail drops).
  function int missing_total();
    int n = 0;
    for (int c = 0; c < env.num_classes; c++) n += env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
    return n;
  endfunction

  // One burst, then drained, then an idle gap with the interrupt checks.
  task round(int r, bit [7:0] lossless);
    bit [7:0] all = 8'((1 << env.num_classes) - 1);
    bit       cpl_hold = (r % 3 == 1);
    int       ts_pct = cpl_hold ? 100 : 25;
    int       cpl0 = env.cpl_frames;
    int       ts0 = ts_frames;
    int       miss0 = missing_total();
    int       cut0 = env.mpkt.n_pre_cut;
    int       gap = $urandom_range(3000, 300);
    bit [31:0] due = '0;
    bit [31:0] v;
    env.cpl_slv.ready_pct = cpl_hold ? 0 : $urandom_range(100, 60);
    others_done = 1'b0;
    running = 1'b1;
    fork
      rx_phases();
      begin
        mix_frames(n_others, all & ~lossless, 70, ts_pct);
        others_done = 1'b1;
      end
    join_none
    mix_frames(n_lossless, lossless, 100, ts_pct);
    wait (others_done);
    tx_drain(3_000_000);
    running = 1'b0;
    env.rx_slv.ready_pct = 100;
    env.wait_drained(2_000_000, 500, 20000);
    if (cpl_hold) begin
      cpl_rounds++;
      env.cpl_slv.ready_pct = 100;
      env.g_core.wait_cycles(2000);
      if (ts_frames - ts0 > 16) due[IRQ_CPL_OVERFLOW] = 1'b1;
    end
    env.wait_drained(200_000, 500, 2000);
    // Tail drops of this round are known once every later frame of their class has arrived.
    if (missing_total() > miss0) due[IRQ_RX_DROP] = 1'b1;
    $display("INFO  round %0d: %0d completions of %0d two-step frames, %0d frames missing at host RX, %0d cut, completion stream %s",
             r, env.cpl_frames - cpl0, ts_frames - ts0, missing_total() - miss0,
             env.mpkt.n_pre_cut - cut0, cpl_hold ? "held" : "open");
    // Idle gap: no stimulus; every gate stops, the interrupt stays up while they are stopped.
    env.g_core.wait_cycles(gap);
    if (!no_gating && (chk.running() & chk.expect_mask) != 0)
      fail($sformatf("round %0d: %s running after an idle gap of %0d core cycles", r,
                     vg_pwr_model::mask_names(chk.running() & chk.expect_mask), gap));
    if (due != 0 && env.misc.irq !== 1'b1)
      fail($sformatf("round %0d: irq %b with causes 0x%08x due under IRQ_MASK, gates stopped", r,
                     env.misc.irq, due));
    env.reg_read(vg_pwr_model::A_IRQ_CAUSE, v);
    if ((v & due) != due)
      fail($sformatf("round %0d: IRQ_CAUSE 0x%08x, expected bits 0x%08x set", r, v, due));
    if (due != 0) irq_checks++;
    env.reg_write(vg_pwr_model::A_IRQ_CAUSE, v & ((32'(1) << IRQ_RX_DROP) |
                                                   (32'(1) << IRQ_CPL_OVERFLOW)));
    env.g_host.wait_cycles(12);
    env.reg_read(16'h002c, v);  // IRQ_PENDING
    if (v == 0 && env.misc.irq !== 1'b0)
      fail($sformatf("round %0d: irq %b after the causes were cleared", r, env.misc.irq));
  endtask

  virtual task run();
    int       ex_xoff[8];
    int       ex_xon[8];
    int       ex_quanta[8];
    realtime  ex_refresh;
    bit [7:0] lossless;
    longint   drops;
    fc_bring_up(s25g);
    if (!no_gating) gating_on();
    gen = new("fc_gen", s25g, env.num_classes);
    gen.sa = fc_sa;
    env.sb_line.prio_check = 1'b0;
    env.sb_rx.allow_skip = 1'b1;
    env.sb_rx.status_mask = env.model.status_mask();
    env.tx_drv.gap_pct = 0;
    env.cpl_slv.ready_pct = 100;
    fc_example(ex_xoff, ex_xon, ex_quanta, ex_refresh);
    gen.refresh_tol = (ex_max_len + 24 + 84) * 8 * vg_fc_model::bit_ps(s25g) * 1ps + 300ns;
    for (int c = 0; c < env.num_classes; c++) gen.cfg_quanta[c] = ex_quanta[c];
    gen.refresh_time = ex_refresh;
    fc_config_rx(1'b1);
    env.reg_write(IRQ_MASK, (32'(1) << IRQ_RX_DROP) | (32'(1) << IRQ_CPL_OVERFLOW));
    // Statistics cleared before the verification, so that its mPackets are counted.
    clear_counters();
    mpkt_f0 = env.mpkt.n_fragments;
    mpkt_v0 = env.mpkt.n_verify;
    mpkt_r0 = env.mpkt.n_respond;
    tx_data_frames = 0;
    tx_ctrl.delete();
    if (!no_merge) merge_verify();
    env.g_core.wait_cycles(500);
    lossless = fc_lossless();
    begin
      string kind = "express";
      if (pmac_map[ex_class]) kind = "preemptable";
      $display("INFO  %s: lossless class %0d (%s), %0d rounds of %0d + %0d frames, gating %s", name,
               ex_class, kind, n_rounds, n_lossless, n_others, no_gating ? "off" : "on");
    end
    idle_check = 1'b1;
    for (int r = 0; r < n_rounds; r++) round(r, lossless);
    idle_check = 1'b0;
    env.g_core.wait_cycles(2000);
    // Closing checks.
    if (env.sb_line.report() != 0) fail("line scoreboard");
    report_sb("pwr_mix");
    env.mpkt.report();
    if (env.mpkt.open) fail("a cut preemptable frame was never continued on the line");
    gen.report();
    gen.expect_closed();
    pc.report($sformatf("pwr_mix_%0dg", s25g ? 25 : 10));
    $display("INFO  %s: %0d data frames started more than 1 us after the first own XOFF of their class's pause episode (before its XON), latest %0.1f ns after it",
             name, late_1us, late_max / 1ns);
    // The block as its own link partner keeps the example's rule (as fc_loopback_pfc_25g).
    if (pc.worst_reaction > ex_link_resp)
      fail($sformatf("worst reaction %0.1f ns above the example's link response %0.1f ns",
                     pc.worst_reaction / 1ns, ex_link_resp / 1ns));
    begin
      int any = 0;
      for (int c = 0; c < env.num_classes; c++) any += gen.xoff_n[c];
      if (any == 0) fail("no XOFF frame: the host RX back-pressure did not fill any class");
    end
    $display("INFO  %s: %0d preemptable frames cut, %0d continuation fragments", name,
             env.mpkt.n_pre_cut, env.mpkt.n_fragments - mpkt_f0);
    // A cut needs two fragments of at least 64 octets: none fits in the sensor port's example
    // frames (112 octets at most).
    if (ex_max_len >= 256 && env.mpkt.n_pre_cut == 0) fail("no preemptable frame was cut");
    for (int c = 0; c < env.num_classes; c++) begin
      int miss = env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
      if (lossless[c] && miss > 0)
        fail($sformatf("%0d frames of the lossless class tail-dropped", miss));
      stat_expect(stat_cls(STAT_RX_TAIL_DROPS0, c), miss,
                  $sformatf("RX tail drops of class %0d (frames missing at the host)", c));
    end
    stat_read(STAT_TS_CPL_DROPS, drops);
    $display("INFO  %s: %0d completions, TS_CPL_DROPS %0d, %0d two-step frames, %0d rounds with the completion stream held",
             name, env.cpl_frames, drops, ts_frames, cpl_rounds);
    if (longint'(env.cpl_frames) + drops != longint'(ts_frames))
      fail($sformatf("%0d completions + %0d dropped, %0d two-step frames sent", env.cpl_frames,
                     drops, ts_frames));
    if (cpl_rounds > 0 && drops == 0) fail("completion stream held: no completion dropped");
    if (irq_checks == 0) fail("no interrupt cause was due in any idle gap");
    stat_expect(STAT_TX_FRAMES_OK, tx_data_frames + tx_ctrl.size(),
                "TX_FRAMES_OK (data and own control frames on the line)");
    stat_expect(STAT_TX_CT_UNDERRUNS, 0, "TX_CT_UNDERRUNS");
    stat_expect(STAT_MM_FRAG_TX, env.mpkt.n_fragments - mpkt_f0, "MM_FRAG_TX");
    stat_expect(STAT_MM_VERIFY_TX, env.mpkt.n_verify - mpkt_v0, "MM_VERIFY_TX");
    stat_expect(STAT_MM_RESPOND_TX, env.mpkt.n_respond - mpkt_r0, "MM_RESPOND_TX");
    stat_expect(STAT_MM_FRAG_RX, env.mpkt.n_fragments - mpkt_f0, "MM_FRAG_RX (loopback)");
    stat_expect(STAT_MM_VERIFY_RX, env.mpkt.n_verify - mpkt_v0, "MM_VERIFY_RX (loopback)");
    stat_expect(STAT_MM_RESPOND_RX, env.mpkt.n_respond - mpkt_r0, "MM_RESPOND_RX (loopback)");
    fc_tx_counters(gen);
    begin
      int pfc_class[8];
      foreach (pfc_class[c]) pfc_class[c] = gen.class_frames[c];
      fc_rx_counters(0, pfc_class, gen.frames, 0);
    end
    if (no_merge) fail("+PWR_MIX_NO_MERGE: diagnosis run, MERGE_EN not set");
    if (no_gating) fail("+PWR_MIX_NO_GATING: diagnosis run, gating not enabled or judged");
    else chk.report(1'b1);
  endtask
endclass
