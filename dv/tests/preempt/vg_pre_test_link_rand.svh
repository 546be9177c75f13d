// sensor_preempt_link_rand_10g (sensor port at 10G: class 0 preemptable, class 1 express),
// preempt_link_rand_25g (gateway at 25G: classes 0 to 3 preemptable, 4 to 7 express): random
// link failures during preemption through the SerDes loopback (the block answers its own verify
// mPackets), from the TX MAC merge page ("Link failure", "Selection at an mPacket boundary",
// "Verify and respond"), the interface page ("Read-context word streams, txq to txmm"), the TX
// queue manager page ("Frames the merge ended early"), the TX framer page ("Fault reaction"),
// the rate adapter page (link-fault state machine, RA_CTRL) and the register map (txq window).
// MERGE_EN with verification (TXMM_VERIFY_TIME 1, TXMM_MS_CYCLES 4000), ADD_FRAG_SIZE 0,
// MAX_FRAME_LEN 2000 (sensor port: a frame of 16 of its 32 pages) or 9216 (gateway).
// Rounds, each on a drained line, until 15 to 24 failures have been injected. A round draws:
// - its aim, the moment of the failure relative to the cut of a preemptable frame P: before any
//   cut (the express frames are queued only once LINK_STATUS shows the failure), at the cut word
//   (from the host TLAST of the first express frame), while P is suspended behind an express
//   burst, while a continuation of P is on the line, at P's resume (from the line time of a burst
//   of express frames of one length), right after P was ended (a first failure while P is
//   suspended, then a second one from 0 to 80 % of the line time that the rest of P would have
//   taken after the aborting continuation appears on the line: the read context discards that
//   rest, and the next preemptable frame may start meanwhile); each aim twice in the first 12
//   rounds, then suspended 3, after an end 2 and each other aim 1 in 9; aimed at a suspended
//   frame or its end, a burst of 1 to 3 express frames in one round in three, else 8 to 24, and
//   the injection from 0 to 30 % of the burst's line time after the cut is seen (after an end:
//   0 to 200 ns);
// - the kind of failure: pma_rx_signal_detect low (0.6 to 2 us), local-fault or remote-fault
//   ordered sets from the SerDes's link-partner encoder (2 to 4 us; the switches of the stream
//   also cost block lock), block lock lost by bit errors (rate 0.3, 1 to 3 us), hi_ber by bit
//   errors (rate 0.03 for 4 us at 25G, 8 us at 10G, PRX_BER_TIMER shortened as in
//   preempt_link_25g to 12.4 us); each at least
//   twice; the injection point is aimed with a design-independent guess of the detection time;
// - RA_CTRL.FAULT_REACT 0 or 1 (1 in the first round aimed at a suspended frame, 0 in the
//   second); TVALID gaps in the host stream in one round in five (5 to 25 %),
//   back-to-back beats otherwise;
// - P of 64 (128 for the aims that need a cut) to 1518 octets, one in seven a jumbo frame up to
//   MAX_FRAME_LEN; 0 to 2 express frames ahead of it; express bursts of 1 to 24 frames of 64 to
//   1518 octets (short, mixed or of one length), right behind P or after a random host gap;
//   1 to 4 frames of both MACs behind them, the first preemptable.
// Checks:
// - every bound checker (a firing one stops the run), the watchdog (no hang);
// - per failure: LINK_STATUS shows it (block lock lost, hi_ber, local or remote fault by kind),
//   TXMM_STATUS reads INITIAL with PREEMPT_ACTIVE low during it, a verify mPacket starts on the
//   TX line after LINK_STATUS showed it, the verification succeeds again, no fragment ends with
//   an mCRC (a cut) from 150 ns (25G) or 250 ns (10G) after LINK_STATUS showed the failure to the
//   block's first respond mPacket after that, and a frame is cut again within 20 us (25G) or
//   50 us (10G) of the success (a 1518-octet preemptable frame with a 64-octet express frame
//   queued while it is on the line);
// - on the TX line (the PMA TX monitor's mPackets, independent of the mPacket checker): the only
//   mPacket ended by a line error is a continuation (SMD-C) of at most one word (8 octets),
//   inside a failure (from the injection to the verification's success), before the first verify
//   mPacket after the failure (no verify or respond mPacket while a preemptable frame is
//   suspended: checked at every verify and respond mPacket of the run); a frame open on the line
//   (last fragment cut) when LINK_STATUS showed the failure whose next mPacket starts more than
//   the latency guard above later must be that aborting continuation (it was suspended at the
//   failure); after an aborting continuation the next preemptable mPacket is an SMD-S (a new
//   frame, never a continuation of the ended one) and that frame reaches its FCS with no line
//   error (its octets and order are the line scoreboard's: below); when it may start is not
//   checked (the merge reads no more of the ended frame, so the pages set no bound on it);
// - aborts per round: none when aimed before any cut, at most one otherwise (at most two when a
//   second failure falls behind an end);
// - TX buffer after every round, once the line has drained, and at the end (TX queue manager
//   page, "Frames the merge ended early": the context returns every page of an ended frame and
//   counts nothing; register map, txq window): TXQ_FREE equal to the pages of TXQ_PAGE_INFO,
//   every TXQ_FILL 0, every class's TXQ_TX_SPACE bit set; IRQ_CAUSE TX_CT_UNDERRUN and TX_DROP
//   clear and TX_CT_UNDERRUNS 0 after every round (a link-failure end is no underrun);
// - the line scoreboard (vg_pre_link_sb: every other frame intact, per-class order, zlib FCS; a
//   frame ended by a failure taken off while a failure is in progress), the mPacket checker's
//   Clause 99 rules (preemption taken as active throughout, as in preempt_link_25g), the host RX
//   scoreboard (intact, in order per class); frames missing at the host RX at most the frames on
//   the TX line from 1 us before an injection to 2 us after the link was seen up again;
// - MM_LINK_ABORT equal to the frames ended on the line (and to the line scoreboard's count),
//   MM_FRAG_TX equal to the continuations on the line (the aborting ones included: each loads an
//   SMD-C word), MM_VERIFY_TX and MM_RESPOND_TX equal to the mPackets on the line, MM_VERIFY_OK
//   from the successes the test saw to that plus the second failures of the after-end aim (a
//   verification may succeed between the two), MM_VERIFY_FAIL 0, TX_CT_UNDERRUNS,
//   TX_ABORT_DROPS, TX_OVERSIZE_DROPS and TX_LIMIT_DROPS 0; at least two frames ended by a
//   failure and at least one round in which the frame was seen suspended at the failure.
// METRIC preempt_link_rand_failures, preempt_link_rand_aborted,
// preempt_link_rand_suspended_at_seen, preempt_link_rand_successors (frames checked after an
// end), preempt_link_rand_reverify_cycles_max.
class vg_pre_test_link_rand extends vg_pre_test_link;
  typedef enum int {
    AIM_BEFORE_CUT,
    AIM_CUT_WORD,
    AIM_SUSPENDED,
    AIM_CONT,
    AIM_RESUME,
    AIM_AFTER_END
  } aim_e;
  typedef enum int {
    FK_SIGDET,
    FK_LFAULT,
    FK_RFAULT,
    FK_LOCK,
    FK_HIBER
  } fkind_e;
  localparam string AIM_NAME[6] = '{"before any cut", "at the cut word", "while suspended",
                                    "while a continuation is on the line", "at the resume",
                                    "right after an end"};
  localparam string FK_NAME[5] = '{"signal detect low", "local-fault ordered sets",
                                   "remote-fault ordered sets", "lock loss by bit errors",
                                   "hi_ber by bit errors"};
  localparam bit [15:0] RA_CTRL = 16'h3000;
  localparam bit [15:0] LINK_STATUS = 16'h0028;
  localparam byte unsigned SMD_E = 8'hd5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam int IRQ_TX_CT_UNDERRUN = 5;  // IRQ_CAUSE bits (register map, interrupt causes)
  localparam int IRQ_TX_DROP = 7;

  bit      sensor;
  real     oct_ns;    // line octets per ns
  real     word_ns;   // one line word slot
  // Latency guard: longer than a word takes from the merge's output register to the PMA
  // interface (IPG and preamble slots, framer, PCS transmit: about 18 cycles by the TX framer
  // and PCS transmit pages' budgets, 46 ns at 25G, about 100 ns at 10G), so that an mPacket on
  // the TX line later than that after the LINK_STATUS read that showed a failure was decided
  // by the merge after the failure had reached it (LINK_STATUS and the merge's pwr_link_ok
  // come from the same clk_core levels in pwr: TX MAC merge page, "Link failure"; interface
  // page, PCS receive to rate adapter; the register is sampled before the read returns).
  realtime lat_guard;
  int      n_fail_target;
  int      n_failures = 0;
  int      n_second = 0;  // second failures of the after-end aim
  int      n_rounds = 0;
  int      aim_hist[6];
  int      kind_hist[5];
  int      react_hist[2];
  int      aborted_hist[6];  // rounds of each aim that ended a frame
  bit      fault_react = 1'b1;
  vg_frame held[$];  // frames queued only once the failure is seen

  // Line state from the PMA TX monitor's mPackets (tap).
  byte unsigned open_q[$];  // octets of the preemptable frame open on the line
  bit      tap_open = 1'b0;
  int      open_serial = 0;  // number of the open frame (SMD-S count)
  int      n_abort_line = 0;
  realtime abort_t[$];
  int      last_abort_rest = 0;  // words of the last ended frame not sent (left to the context)
  int      succ_state = 0;  // 1 waiting for the next preemptable frame, 2 inside it
  int      n_succ_ok = 0;
  bit      fail_active = 1'b0;
  realtime inj_t = 0;  // the round's first injection
  // The failure as LINK_STATUS showed it.
  bit      seen_open = 1'b0;
  int      seen_serial = 0;
  realtime seen_t = 0;
  int      n_susp_seen = 0;  // frames suspended at the failure, ended as required
  int      n_pages = 0;  // TX buffer pages (TXQ_PAGE_INFO)
  int      n_buf_checks = 0;

  function new(vg_env env, string name, bit s25g);
    super.new(env, name, s25g);
    sensor = (env.num_classes == 2);
    max_len = sensor ? 2000 : 9216;
    map = sensor ? 8'h01 : 8'h0f;
    oct_ns = s25g ? 3.125 : 1.25;
    word_ns = 8.0 / oct_ns;
    lat_guard = s25g ? 150ns : 250ns;
    watchdog_cycles = 6_000_000;
    foreach (aim_hist[i]) begin
      aim_hist[i] = 0;
      aborted_hist[i] = 0;
    end
    foreach (kind_hist[i]) kind_hist[i] = 0;
    react_hist[0] = 0;
    react_hist[1] = 0;
  endfunction

  function int pre_cls();
    return sensor ? 0 : $urandom_range(3, 0);
  endfunction

  function int exp_cls();
    return sensor ? 1 : $urandom_range(7, 4);
  endfunction

  // Preemptable length: 64 (lo) to 1518 octets, one in seven a jumbo frame up to max_len.
  function int pre_len(int lo);
    if ($urandom_range(6) == 0) return $urandom_range(max_len, 1519);
    return $urandom_range(1518, lo);
  endfunction

  function realtime line_time(int octets);
    return real'(octets) / oct_ns * 1ns;
  endfunction

  // A guess of the time from the injection to the failure reaching the merge (for aiming only).
  function realtime detect_guess(fkind_e k);
    case (k)
      FK_SIGDET: return 20ns;
      FK_HIBER: return 1500ns;
      default: return s25g ? 100ns : 250ns;
    endcase
  endfunction

  // ---- TX line tap --------------------------------------------------------------------------

  static function bit is_smd_s(byte unsigned s);
    return s inside {8'he6, 8'h4c, 8'h7f, 8'hb3};
  endfunction

  static function bit is_smd_c(byte unsigned s);
    return s inside {8'h61, 8'h52, 8'h9e, 8'h2a};
  endfunction

  // Octets DA..payload of the host frame that begins with the octets q (the ended frame), or
  // -1 if none of the last 200 host frames does.
  function int host_len_of(byte unsigned q[$]);
    int n = env.sent_frames.size();
    for (int i = n - 1; i >= 0 && i >= n - 200; i--) begin
      vg_frame h = env.sent_frames[i];
      bit      same = (h.data.size() > q.size());
      for (int k = 0; k < q.size() && same; k++) same = (h.data[k] == q[k]);
      if (same) return h.data.size();
    end
    return -1;
  endfunction

  function void tap_put(vg_frame m);
    bit is_c = m.cont && is_smd_c(m.smd);
    bit is_s = !m.cont && is_smd_s(m.smd);
    int kind;
    if (!m.cont && (m.smd == SMD_V || m.smd == SMD_R) && tap_open)
      fail($sformatf("%s mPacket at %0t while preemptable frame %0d is suspended on the line (%0d octets sent): the merge sends verify and respond only while no preemptable frame is suspended",
                     (m.smd == SMD_V) ? "verify" : "respond", m.t_start, open_serial,
                     open_q.size()));
    if (m.line_err) begin
      if (!is_c) begin
        fail($sformatf("mPacket at %0t (SMD %02x, %0d octets) ended by a line error (%s): only a suspended preemptable frame is ended, by a continuation",
                       m.t_start, m.smd, m.data.size(), m.line_err_msg));
        return;
      end
      n_abort_line++;
      abort_t.push_back(m.t_start);
      if (m.data.size() > 8)
        fail($sformatf("continuation ended with /E/ at %0t carries %0d octets: the aborting continuation is one word",
                       m.t_start, m.data.size()));
      if (!fail_active)
        fail($sformatf("continuation ended with /E/ at %0t outside a link failure", m.t_start));
      if (!tap_open) return;  // the mPacket checker reports the continuation
      if (seen_open && seen_serial == open_serial) begin
        seen_open = 1'b0;
        if (m.t_start > seen_t + lat_guard) n_susp_seen++;
      end
      begin
        int l = host_len_of(open_q);
        int rest;
        if (l < 0) begin
          fail($sformatf("frame ended at %0t after %0d octets: no host frame begins with them",
                         m.t_start, open_q.size()));
          rest = 0;
        end else rest = (l + 7) / 8 - open_q.size() / 8 - 1;
        last_abort_rest = rest;
        // The merge reads no more of the frame; the read context discards its rest (TX MAC merge
        // page, "Link failure"). The next preemptable frame may start once this one has ended.
        $display("INFO  %s: preemptable frame %0d (%0d octets) ended at %0t after %0d octets and an aborting word of %0d octets (FAULT_REACT %0b); %0d words left to the read context to discard",
                 name, open_serial, l, m.t_start, open_q.size(), m.data.size(), fault_react, rest);
        if (succ_state != 0)
          fail($sformatf("frame ended at %0t while the frame after the previous end was pending",
                         m.t_start));
        succ_state = 1;
      end
      tap_open = 1'b0;
      open_q.delete();
      return;
    end
    if (is_s) begin
      open_serial++;
      kind = vg_mpkt_checker::crc_kind(0, m.data);
      if (succ_state == 1) begin
        succ_state = (kind == 2) ? 2 : 0;
        if (kind == 1) n_succ_ok++;
        else if (kind == 0)
          fail($sformatf("preemptable frame after an end, starting at %0t, ends with neither its FCS nor an mCRC",
                         m.t_start));
      end
      tap_open = (kind == 2);
      open_q.delete();
      if (kind == 2) for (int i = 0; i < m.data.size() - 4; i++) open_q.push_back(m.data[i]);
      return;
    end
    if (is_c) begin
      if (succ_state == 1)
        fail($sformatf("continuation at %0t is the first preemptable mPacket after an end",
                       m.t_start));
      if (!tap_open) return;
      if (seen_open && seen_serial == open_serial) begin
        seen_open = 1'b0;
        if (m.t_start > seen_t + lat_guard)
          fail($sformatf("preemptable frame %0d, suspended on the line when the failure was seen at %0t, continued at %0t instead of ended",
                         open_serial, seen_t, m.t_start));
      end
      kind = vg_mpkt_checker::crc_kind(vg_mpkt_checker::crc_of_q(open_q), m.data);
      if (kind == 2) for (int i = 0; i < m.data.size() - 4; i++) open_q.push_back(m.data[i]);
      else begin
        tap_open = 1'b0;
        open_q.delete();
        if (succ_state == 2) begin
          succ_state = 0;
          if (kind == 1) n_succ_ok++;
          else
            fail($sformatf("preemptable frame after an end: its continuation at %0t ends with neither its FCS nor an mCRC",
                           m.t_start));
        end
      end
    end
  endfunction

  task tap_task();
    forever begin
      env.g_core.wait_cycles(1);
      while (env.line_mon.tap_q.size() > 0) tap_put(env.line_mon.tap_q.pop_front());
    end
  endtask

  // ---- failures -----------------------------------------------------------------------------

  task inject(fkind_e k, bit on);
    case (k)
      FK_SIGDET: env.serdes.vif.signal_detect <= !on;
      FK_LFAULT, FK_RFAULT: begin
        env.serdes.lp.framer.send_lf = on && (k == FK_LFAULT);
        env.serdes.lp.framer.send_rf = on && (k == FK_RFAULT);
        env.serdes.set_mode(on ? vg_serdes::PARTNER : vg_serdes::LOOPBACK);
      end
      FK_LOCK: env.serdes.set_ber(on ? 0.3 : 0.0);
      default: env.serdes.set_ber(on ? 0.03 : 0.0);
    endcase
  endtask

  function int hold_ns(fkind_e k);
    case (k)
      FK_SIGDET: return $urandom_range(2000, 600);
      FK_LFAULT, FK_RFAULT: return $urandom_range(4000, 2000);
      FK_LOCK: return $urandom_range(3000, 1000);
      // About 5.8 % of the sync headers invalid: at least 16 (PRX_BER_THRESH) in a timer period
      // of 12.4 us even when the errors straddle two periods (36 expected in each at 10G).
      default: return s25g ? 4000 : 8000;
    endcase
  endfunction

  bit inj2_busy = 1'b0;

  // The second failure of the after-end aim: from 0 to 80 % of the line time of the ended
  // frame's unsent rest after the aborting continuation is on the line (at once if none comes
  // within 20 us).
  task second_failure(string tag, int ab0, fkind_e k);
    longint  c0 = env.g_core.vif.cycles;
    int      h;
    int      u = $urandom_range(800);
    realtime d;
    while (n_abort_line == ab0 && env.g_core.vif.cycles - c0 < 20 * 390)
      env.g_core.wait_cycles(1);
    d = real'(u) / 1000.0 * real'(last_abort_rest) * word_ns * 1ns;
    if (n_abort_line == ab0) d = 0;
    #(d);
    h = hold_ns(k);
    kind_hist[k]++;
    n_failures++;
    n_second++;
    $display("INFO  %s: second failure, %s for %0d ns, %0.1f ns after the aborting continuation",
             tag, FK_NAME[k], h, d / 1ns);
    inject(k, 1'b1);
    #(h * 1ns);
    inject(k, 1'b0);
    inj2_busy = 1'b0;
  endtask

  // One failure: injection, LINK_STATUS and TXMM_STATUS polled until the link has been clean on
  // three reads in a row (after the injection and any second failure have ended); the frames
  // held for the aim are queued once the failure is seen.
  task failure(string tag, fkind_e k, fkind_e k2, bit second, output realtime t_seen,
               output realtime t_up);
    realtime   t0 = $realtime;
    int        h = hold_ns(k);
    bit [31:0] v;
    bit [3:0]  bad = '0;
    bit        init_seen = 1'b0;
    bit        active = 1'b1;
    int        clean = 0;
    int        ab0 = n_abort_line;
    t_seen = -1;
    t_up = -1;
    kind_hist[k]++;
    n_failures++;
    fail_active = 1'b1;
    inj_t = t0;
    sb.abort_ok = 1'b1;
    fail_win_a.push_back(t0 - 1us);
    $display("INFO  %s: %s for %0d ns (FAULT_REACT %0b)", tag, FK_NAME[k], h, fault_react);
    inject(k, 1'b1);
    if (second) begin
      inj2_busy = 1'b1;
      fork
        second_failure(tag, ab0, k2);
      join_none
    end
    forever begin
      if (active && $realtime >= t0 + h * 1ns) begin
        inject(k, 1'b0);
        active = 1'b0;
      end
      env.reg_read(LINK_STATUS, v);
      if (!v[0] || v[1] || v[2] || v[3]) begin
        if (t_seen < 0) begin
          t_seen = $realtime;
          seen_t = t_seen;
          seen_open = tap_open;
          seen_serial = open_serial;
          while (held.size() > 0) env.tx_drv.req.put(held.pop_front());
        end
        bad |= {v[3:1], ~v[0]};
        clean = 0;
      end else if (!active && !inj2_busy && t_seen >= 0) begin
        clean++;
        if (clean == 1) t_up = $realtime;
        if (clean >= 3) break;
      end
      env.reg_read(TXMM_STATUS, v);
      if (v[6:4] == 3'(vg_ref_model::MM_INITIAL) && !v[7]) init_seen = 1'b1;
      if (!active && !inj2_busy && t_seen < 0 && $realtime > t0 + h * 1ns + 20us) break;
      if ($realtime > t0 + 400us) begin
        fail($sformatf("%s: link not clean within 400 us of the injection: LINK_STATUS 0x%02x",
                       tag, v));
        break;
      end
      #(100ns);
    end
    while (held.size() > 0) env.tx_drv.req.put(held.pop_front());
    if (t_seen < 0) begin
      fail($sformatf("%s: LINK_STATUS never showed the failure", tag));
      t_seen = t0;
    end else
      $display("INFO  %s: failure seen %0.1f ns after the injection (lock lost %0b, hi_ber %0b, local fault %0b, remote fault %0b), link clean again %0.1f ns after it",
               tag, (t_seen - t0) / 1ns, bad[0], bad[1], bad[2], bad[3], (t_up - t0) / 1ns);
    if (t_up < 0) t_up = $realtime;
    case (k)
      FK_SIGDET, FK_LOCK: if (!bad[0]) fail({tag, ": block_lock never low"});
      FK_HIBER: if (!bad[1]) fail({tag, ": hi_ber never set"});
      FK_LFAULT: if (!bad[2]) fail({tag, ": local fault never received"});
      default: if (!bad[3]) fail({tag, ": remote fault never received"});
    endcase
    if (!init_seen)
      fail($sformatf("%s: TXMM_STATUS never read INITIAL with PREEMPT_ACTIVE low during the failure",
                     tag));
    fail_win_b.push_back(t_up + 2us);
  endtask

  // After the link is back: the verification succeeds, a verify mPacket after the failure, the
  // failure's abort before it, no cut from the failure (plus the latency guard) to the first
  // respond after it.
  task reverify_rand(string tag, realtime t_seen, int ab0);
    int      st;
    longint  c0 = env.g_core.vif.cycles;
    realtime t_v = -1;
    wait_verify_end(400_000, st);
    if (st != int'(vg_ref_model::MM_SUCCEEDED)) begin
      fail($sformatf("%s: verification after the failure ended in state %0d (%s), expected SUCCEEDED",
                     tag, st, (st < 5) ? VST_NAME[st] : "?"));
      return;
    end
    env.model.verify_done(1'b1);
    n_ok++;
    begin
      real cyc = real'(env.g_core.vif.cycles - c0);
      if (cyc > reverify_max) reverify_max = cyc;
    end
    check_status({tag, ", after the new verification"});
    foreach (env.mpkt.verify_t[i])
      if (env.mpkt.verify_t[i] > t_seen) begin
        t_v = env.mpkt.verify_t[i];
        break;
      end
    if (t_v < 0) fail($sformatf("%s: no verify mPacket on the TX line after the failure", tag));
    else
      for (int i = ab0; i < abort_t.size(); i++)
        if (abort_t[i] > t_v)
          fail($sformatf("%s: frame ended at %0t, after the verify mPacket at %0t", tag,
                         abort_t[i], t_v));
    check_no_cut(tag, t_seen + lat_guard);
  endtask

  // Preemption resumes: a 1518-octet preemptable frame and a 64-octet express frame queued
  // while it is on the line; a cut within resume_us.
  task resume_check(string tag);
    int      cut0 = env.mpkt.cut_t.size();
    vg_frame p = mk_frame(pre_cls(), 1518);
    longint  c0 = env.g_core.vif.cycles;
    env.tx_drv.req.put(p);
    while (p.t_end == 0 && env.g_core.vif.cycles - c0 < 400_000) env.g_core.wait_cycles(2);
    #(s25g ? 300ns : 700ns);
    env.tx_drv.req.put(mk_frame(exp_cls(), 64));
    c0 = env.g_core.vif.cycles;
    while (env.mpkt.cut_t.size() == cut0 && env.g_core.vif.cycles - c0 < resume_us * 390)
      env.g_core.wait_cycles(20);
    if (env.mpkt.cut_t.size() == cut0)
      fail($sformatf("%s: no preemptable frame cut within %0d us of the new verification", tag,
                     resume_us));
  endtask

  // ---- rounds -------------------------------------------------------------------------------

  task wait_line_idle(string tag);
    longint c0 = env.g_core.vif.cycles;
    while ((env.sb_line.outstanding() > 0 || env.tx_drv.busy || env.tx_drv.req.num() > 0 ||
            tap_open) && env.g_core.vif.cycles - c0 < 1_000_000)
      env.g_core.wait_cycles(50);
    if (env.g_core.vif.cycles - c0 >= 1_000_000)
      fail($sformatf("%s: line not drained (%0d frames outstanding, a frame open %0b)", tag,
                     env.sb_line.outstanding(), tap_open));
    env.g_core.wait_cycles(500);
  endtask

  // TX buffer once the line has drained (TX queue manager page, "Frames the merge ended early":
  // the read context returns every page of a frame ended after a link failure, counts no
  // underrun and raises no interrupt; register map, txq window): TXQ_FREE all the pages of
  // TXQ_PAGE_INFO, every TXQ_FILL 0, every class's TXQ_TX_SPACE bit set; IRQ_CAUSE
  // TX_CT_UNDERRUN and TX_DROP clear, TX_CT_UNDERRUNS 0. The registers follow the page returns
  // by a few cycles, so they are read until they agree, for at most 2 us.
  task check_buffer(string tag);
    bit [31:0] fr;
    bit [31:0] sp;
    bit [31:0] fl;
    bit [31:0] irq;
    longint    und;
    int        busy_c;
    bit        ok = 1'b0;
    bit [7:0]  all_c = 8'((1 << env.num_classes) - 1);
    for (int n = 0; n < 20 && !ok; n++) begin
      if (n > 0) #(100ns);
      env.reg_read(16'h4008, fr);  // TXQ_FREE
      env.reg_read(16'h4070, sp);  // TXQ_TX_SPACE
      busy_c = -1;
      for (int c = env.num_classes - 1; c >= 0; c--) begin
        env.reg_read(16'h4030 + 16'(4 * c), fl);  // TXQ_FILL[c]
        if (fl[15:0] != 0) busy_c = c;
      end
      ok = (int'(fr[15:0]) == n_pages && busy_c < 0 && (sp[7:0] & all_c) == all_c);
    end
    if (!ok)
      fail($sformatf("%s: TX buffer not idle after the line drained: TXQ_FREE %0d of %0d pages, TXQ_TX_SPACE 0x%02x, first class with TXQ_FILL above 0: %0d",
                     tag, fr[15:0], n_pages, sp[7:0], busy_c));
    env.reg_read(IRQ_CAUSE, irq);
    if (irq[IRQ_TX_CT_UNDERRUN])
      fail($sformatf("%s: IRQ_CAUSE 0x%08x: TX_CT_UNDERRUN set", tag, irq));
    if (irq[IRQ_TX_DROP]) fail($sformatf("%s: IRQ_CAUSE 0x%08x: TX_DROP set", tag, irq));
    stat_read(STAT_TX_CT_UNDERRUNS, und);
    if (und != 0) fail($sformatf("%s: TX_CT_UNDERRUNS = %0d, expected 0", tag, und));
    n_buf_checks++;
  endtask

  // Number of starts on the TX line so far (probe entries with their SMD known).
  function int n_starts();
    return probe.sof_smd.size();
  endfunction

  // Waits for a start on the line at index i0 or later with an SMD of the class (0 express
  // SFD, 1 SMD-S, 2 SMD-C); idx -1 after max_cycles.
  task wait_start(int i0, int cls, longint max_cycles, output int idx);
    longint c0 = env.g_core.vif.cycles;
    idx = -1;
    forever begin
      for (int i = i0; i < probe.sof_smd.size(); i++) begin
        byte unsigned s = probe.sof_smd[i];
        if ((cls == 0 && s == SMD_E) || (cls == 1 && is_smd_s(s)) ||
            (cls == 2 && is_smd_c(s))) begin
          idx = i;
          return;
        end
      end
      if (env.g_core.vif.cycles - c0 >= max_cycles) return;
      env.g_core.wait_cycles(1);
    end
  endtask

  task wait_cut(int cut0, longint max_cycles, output bit ok);
    longint c0 = env.g_core.vif.cycles;
    while (env.mpkt.cut_t.size() == cut0 && env.g_core.vif.cycles - c0 < max_cycles)
      env.g_core.wait_cycles(1);
    ok = (env.mpkt.cut_t.size() > cut0);
  endtask

  task delay_to(realtime t);
    if (t > $realtime) #(t - $realtime);
  endtask

  task round(aim_e aim, fkind_e k);
    string   tag = $sformatf("round %0d (%s, %s)", n_rounds, AIM_NAME[aim], FK_NAME[k]);
    vg_frame p;
    vg_frame burst[$];
    vg_frame follow[$];
    int      n_e;
    int      e_mode = $urandom_range(2);
    int      e_len = $urandom_range(600, 64);
    int      host_gap_ns = ($urandom_range(3) == 0) ? $urandom_range(2000, 100) : 0;
    int      s0;
    int      cut0;
    int      ab0;
    int      idx;
    bit      ok;
    realtime t_seen;
    realtime t_up;
    realtime t_burst = 0;
    longint  max_cyc;
    int      u = $urandom_range(1000);  // the injection point within the aim's range
    realtime t_aim;
    wait_line_idle(tag);
    // The first round aimed at a suspended frame has FAULT_REACT 1 (the aborting continuation
    // then waits for the fault to clear, so the frame is on the line suspended when LINK_STATUS
    // shows the failure), the second FAULT_REACT 0; the others draw it.
    if (aim == AIM_SUSPENDED && aim_hist[aim] < 2) fault_react = (aim_hist[aim] == 0);
    else fault_react = $urandom_range(1);
    react_hist[fault_react]++;
    aim_hist[aim]++;
    env.reg_write(RA_CTRL, 32'(fault_react));
    env.tx_drv.gap_pct = ($urandom_range(4) == 0) ? $urandom_range(25, 5) : 0;
    // The frames of the round.
    p = mk_frame(pre_cls(), pre_len((aim == AIM_BEFORE_CUT) ? 64 : 128));
    n_e = (aim == AIM_RESUME) ? $urandom_range(12, 2) : $urandom_range(24, 1);
    if (aim == AIM_CONT) n_e = $urandom_range(3, 1);
    // Aimed at a suspended frame (and right after its end): a short burst in one round in three
    // (the line is free soon after the end), else 8 to 24 express frames (the host still
    // writes them, and the express context streams, while the read context discards the rest).
    if (aim == AIM_SUSPENDED || aim == AIM_AFTER_END)
      n_e = ($urandom_range(2) == 0) ? $urandom_range(3, 1) : $urandom_range(24, 8);
    for (int i = 0; i < n_e; i++) begin
      int l = (aim == AIM_RESUME) ? e_len : (e_mode == 0) ? $urandom_range(256, 64) :
          $urandom_range(1518, 64);
      burst.push_back(mk_frame(exp_cls(), l));
      t_burst += line_time(l + 20);
    end
    follow.push_back(mk_frame(pre_cls(), pre_len(64)));
    repeat ($urandom_range(3)) begin
      if ($urandom_range(1)) follow.push_back(mk_frame(pre_cls(), pre_len(64)));
      else follow.push_back(mk_frame(exp_cls(), $urandom_range(1518, 64)));
    end
    $display("INFO  %s: FAULT_REACT %0b, host gaps %0d %%, P %0d octets, %0d express (%0.1f ns of line), host gap %0d ns, %0d frames behind",
             tag, fault_react, env.tx_drv.gap_pct, p.data.size() + 4, n_e, t_burst / 1ns,
             host_gap_ns, follow.size());
    s0 = n_starts();
    cut0 = env.mpkt.cut_t.size();
    max_cyc = longint'((line_time(p.data.size()) + t_burst + 20us) / 2.56ns);
    ab0 = n_abort_line;
    repeat ($urandom_range(2)) env.tx_drv.req.put(mk_frame(exp_cls(), $urandom_range(1518, 64)));
    env.tx_drv.req.put(p);
    if (aim == AIM_BEFORE_CUT) begin
      foreach (burst[i]) held.push_back(burst[i]);
      foreach (follow[i]) held.push_back(follow[i]);
    end else if (aim == AIM_CONT) begin
      foreach (burst[i]) env.tx_drv.req.put(burst[i]);
      repeat ($urandom_range(8, 1))
        held.push_back(mk_frame(exp_cls(), $urandom_range(1518, 64)));
      foreach (follow[i]) held.push_back(follow[i]);
    end else
      fork
        begin
          if (host_gap_ns > 0 && aim != AIM_RESUME) begin
            longint c0 = env.g_core.vif.cycles;
            while (p.t_end == 0 && env.g_core.vif.cycles - c0 < 400_000)
              env.g_core.wait_cycles(1);
            #(host_gap_ns * 1ns);
          end
          foreach (burst[i]) env.tx_drv.req.put(burst[i]);
          foreach (follow[i]) env.tx_drv.req.put(follow[i]);
        end
      join_none
    // The injection point.
    case (aim)
      AIM_BEFORE_CUT: begin
        wait_start(s0, 1, max_cyc, idx);
        #(real'(u) * 0.0008 * line_time(p.data.size()));
      end
      AIM_CUT_WORD: begin
        longint c0 = env.g_core.vif.cycles;
        while (burst[0].t_end == 0 && env.g_core.vif.cycles - c0 < 400_000)
          env.g_core.wait_cycles(1);
        delay_to(burst[0].t_end + (u % 61) * 2.56ns - detect_guess(k));
      end
      AIM_SUSPENDED, AIM_AFTER_END: begin
        wait_cut(cut0, max_cyc, ok);
        if (aim == AIM_AFTER_END) #((u % 201) * 1ns);
        else delay_to($realtime + real'(u) * 0.0003 * t_burst - detect_guess(k));
      end
      AIM_CONT: begin
        wait_cut(cut0, max_cyc, ok);
        wait_start(n_starts(), 2, max_cyc, idx);
        delay_to($realtime + real'(u) * 0.0003 * line_time(p.data.size()) - detect_guess(k));
      end
      default: begin
        wait_cut(cut0, max_cyc, ok);
        wait_start(n_starts(), 0, max_cyc, idx);
        // Resume at the merge: the burst's line time after its first start, less the merge to
        // PMA latency (a design-independent guess).
        if (idx >= 0) begin
          t_aim = probe.sof_t[idx] + t_burst - (s25g ? 60ns : 100ns) - detect_guess(k);
          delay_to(t_aim + ((u % 41) - 20) * 1ns);
        end
      end
    endcase
    failure(tag, (aim == AIM_AFTER_END) ? FK_SIGDET : k, k, aim == AIM_AFTER_END, t_seen, t_up);
    env.model.link_fail();
    reverify_rand(tag, t_seen, ab0);
    resume_check(tag);
    // The frame after an end, and the end of the failure's window.
    begin
      longint c0 = env.g_core.vif.cycles;
      while (succ_state != 0 && env.g_core.vif.cycles - c0 < 400_000) env.g_core.wait_cycles(20);
      if (succ_state != 0)
        fail($sformatf("%s: the preemptable frame after the end did not reach its FCS on the line",
                       tag));
      succ_state = 0;
    end
    fail_active = 1'b0;
    sb.abort_ok = 1'b0;
    seen_open = 1'b0;
    begin
      int na = n_abort_line - ab0;
      int lim = (aim == AIM_BEFORE_CUT) ? 0 : (aim == AIM_AFTER_END) ? 2 : 1;
      if (na > 0) aborted_hist[aim]++;
      $display("INFO  %s: %0d frame(s) ended by the failure", tag, na);
      if (na > lim)
        fail($sformatf("%s: %0d frames ended by the failure, at most %0d possible", tag, na, lim));
    end
    wait_line_idle(tag);
    check_buffer(tag);
    n_rounds++;
  endtask

  virtual task run();
    aim_e   aims[$];
    fkind_e kinds[$];
    int     vtx0;
    int     rtx0;
    setup(vg_serdes::LOOPBACK);
    env.sb_line.prio_check = 1'b0;
    env.sb_line.keep_seen = 1'b1;
    env.sb_rx.allow_skip = 1'b1;
    env.tx_drv.gap_pct = 0;
    env.rx_slv.ready_pct = 100;
    env.line_mon.tap_en = 1'b1;
    fork
      tap_task();
    join_none
    env.reg_write(s25g ? 16'h200c : 16'h2008, s25g ? 32'd5000 : 32'd2000);  // PRX_BER_TIMER
    env.reg_write(TXMM_MS_CYCLES, 32'd4000);
    env.reg_write(TXMM_VERIFY_TIME, 32'd1);
    vtx0 = env.mpkt.n_verify;
    rtx0 = env.mpkt.n_respond;
    verify_loopback(map, 0);
    n_ok++;
    begin
      bit [31:0] v;
      env.reg_read(16'h400c, v);  // TXQ_PAGE_INFO: [31:16] pages
      n_pages = int'(v[31:16]);
      if (n_pages == 0) fail("TXQ_PAGE_INFO reads 0 pages");
    end
    check_buffer("after the bring-up");
    env.mpkt.preempt_active = 1'b1;
    n_fail_target = $urandom_range(24, 15);
    // The first 12 rounds: each aim twice, each kind at least twice (the kind of a round of the
    // after-end aim is that of its second failure); then random rounds.
    for (int a = 0; a < 6; a++) repeat (2) aims.push_back(aim_e'(a));
    aims.shuffle();
    for (int r = 0; r < 10; r++) kinds.push_back(fkind_e'(r % 5));
    repeat (2) kinds.push_back(fkind_e'($urandom_range(4)));
    kinds.shuffle();
    $display("INFO  %s: %0d failures", name, n_fail_target);
    while (n_failures < n_fail_target) begin
      // After the first 12: suspended 3, after an end 2, each other aim 1 in 9.
      int     w = $urandom_range(8);
      aim_e   a = (w < 3) ? AIM_SUSPENDED : (w < 5) ? AIM_AFTER_END : (w == 5) ? AIM_BEFORE_CUT :
          (w == 6) ? AIM_CUT_WORD : (w == 7) ? AIM_CONT : AIM_RESUME;
      fkind_e k;
      if (aims.size() > 0) a = aims.pop_front();
      k = (kinds.size() > 0) ? kinds.pop_front() : fkind_e'($urandom_range(4));
      round(a, k);
    end
    env.wait_drained(3_000_000, 2000, 40000);
    check_buffer("at the end");
    $display("INFO  %s: TX buffer idle with all %0d pages free at %0d checks (after the bring-up, every round and the end)",
             name, n_pages, n_buf_checks);
    // Frames missing at the host RX against the frames on the TX line during the failures.
    begin
      int at_risk = 0;
      int missing = 0;
      foreach (env.sb_line.seen[k]) begin
        vg_frame s = env.sb_line.seen[k];
        foreach (fail_win_a[w])
          if (s.t_end >= fail_win_a[w] && s.t_start <= fail_win_b[w]) begin
            at_risk++;
            break;
          end
      end
      for (int c = 0; c < 8; c++) missing += env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
      $display("INFO  %s: %0d frames missing at the host RX, %0d frames on the TX line during the failures",
               name, missing, at_risk);
      if (missing > at_risk)
        fail($sformatf("%0d frames missing at the host RX, only %0d were on the line while the link failed",
                       missing, at_risk));
      for (int c = 0; c < 8; c++) begin
        env.sb_rx.skipped[c] = 0;
        env.sb_rx.exp_q[c].delete();
      end
    end
    for (int a = 0; a < 6; a++)
      $display("INFO  %s: aim %s: %0d rounds, %0d with a frame ended", name, AIM_NAME[a],
               aim_hist[a], aborted_hist[a]);
    for (int k = 0; k < 5; k++)
      $display("INFO  %s: failure kind %s: %0d", name, FK_NAME[k], kind_hist[k]);
    $display("INFO  %s: FAULT_REACT 0: %0d rounds, 1: %0d rounds", name, react_hist[0],
             react_hist[1]);
    $display("INFO  %s: %0d rounds, %0d failures, %0d frames ended on the line (%0d by the line scoreboard), %0d seen suspended at the failure, %0d frames after an end intact, %0d verifications succeeded",
             name, n_rounds, n_failures, n_abort_line, sb.n_aborted, n_susp_seen, n_succ_ok, n_ok);
    vg_report::metric("preempt_link_rand_failures", n_failures, "events");
    vg_report::metric("preempt_link_rand_aborted", n_abort_line, "frames");
    vg_report::metric("preempt_link_rand_suspended_at_seen", n_susp_seen, "frames");
    vg_report::metric("preempt_link_rand_successors", n_succ_ok, "frames");
    vg_report::metric("preempt_link_rand_reverify_cycles_max", reverify_max, "core_cycles");
    if (n_abort_line < 2)
      fail($sformatf("%0d frames ended by a failure, at least 2 expected", n_abort_line));
    if (n_susp_seen < 1) fail("no round had the frame seen suspended at the failure");
    if (sb.n_aborted != n_abort_line)
      fail($sformatf("line scoreboard took %0d frames as ended, %0d aborting continuations on the line",
                     sb.n_aborted, n_abort_line));
    stat_expect(STAT_MM_LINK_ABORT, n_abort_line, "MM_LINK_ABORT (frames ended on the line)");
    stat_expect(STAT_MM_FRAG_TX, env.mpkt.n_fragments, "MM_FRAG_TX (continuations on the line)");
    stat_expect(STAT_MM_VERIFY_TX, env.mpkt.n_verify - vtx0, "MM_VERIFY_TX");
    stat_expect(STAT_MM_RESPOND_TX, env.mpkt.n_respond - rtx0, "MM_RESPOND_TX");
    begin
      longint v;
      stat_read(STAT_MM_VERIFY_OK, v);
      if (v < n_ok || v > n_ok + n_second)
        fail($sformatf("MM_VERIFY_OK = %0d, expected %0d to %0d", v, n_ok, n_ok + n_second));
      else $display("INFO  MM_VERIFY_OK = %0d (%0d to %0d)", v, n_ok, n_ok + n_second);
    end
    stat_expect(STAT_MM_VERIFY_FAIL, 0, "MM_VERIFY_FAIL");
    stat_expect(STAT_TX_CT_UNDERRUNS, 0, "TX_CT_UNDERRUNS");
    stat_expect(STAT_TX_ABORT_DROPS, 0, "TX_ABORT_DROPS");
    stat_expect(STAT_TX_OVERSIZE_DROPS, 0, "TX_OVERSIZE_DROPS");
    stat_expect(STAT_TX_LIMIT_DROPS, 0, "TX_LIMIT_DROPS");
    close_checks();
  endtask
endclass
