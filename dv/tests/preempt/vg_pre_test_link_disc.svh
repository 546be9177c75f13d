// sensor_preempt_link_disc_10g (sensor port), preempt_link_disc_10g and preempt_link_disc_25g
// (gateway): a suspended preemptable frame ended at a link failure while express frames keep
// the line and the host keeps writing; the merge sends one aborting word of it and pulses
// txmm_pre_abort, and the read context discards the rest of the frame itself (TX MAC merge
// page, "Link failure"; Unit-to-unit interfaces page, "Read-context word streams, txq to txmm";
// TX queue manager page, "Frames the merge ended early" and "Packet-buffer arbitration").
// Through the SerDes loopback (the block answers its own verify mPackets): MERGE_EN with
// verification SUCCEEDED (TXMM_VERIFY_TIME 1, TXMM_MS_CYCLES 2000), TSEL_PMAC_MAP with one class
// preemptable and the others express (sensor port: class 0 preemptable, class 1 express;
// gateway: one preemptable class and one express class drawn per seed), ADD_FRAG_SIZE 0,
// RA_CTRL.FAULT_REACT 0 (the TX side does not react to a received fault, so express frames keep
// going out during the failure), the PTP clock set to a drawn time (TSU_CMD.SET, so that the
// clock model is anchored). Each round puts on the host TX stream one 1514-octet preemptable
// frame, right behind it 24 express frames, then one more 1514-octet preemptable frame (the
// next one after the end); every frame carries a two-step timestamp request. The first express
// frame cuts the preemptable frame; after the cut is seen on the TX line and a drawn offset
// inside the time the express frames keep the line (stratified over the rounds of a phase, so
// that the failure falls at varied points of the suspended window), the link fails:
// - phase A: pma_rx_signal_detect low for 800 ns (the PCS RX lock state machine is held in
//   LOCK_INIT, block lock is lost), 200-octet express frames;
// - phase B: the SerDes switches to its link-partner encoder sending local-fault (even rounds)
//   or remote-fault (odd rounds) ordered sets for 2.5 us, then back to the loopback;
//   200-octet express frames. The stream switch itself costs block lock (the partner's block
//   boundary is not the TX stream's), so the link is down from the lock loss on and the fault
//   is received once the receiver has locked to the partner; the bench has no way to put
//   ordered sets into the loopback stream with the lock kept;
// - phase C: the failures of A and B in turn, 1514-octet express frames (on the sensor port
//   the cut then falls at about 970 octets).
// ROUNDS (plusarg, default 3) rounds per phase. After the link is back (LINK_STATUS clean) the
// verification must succeed again.
// Checks:
// - every bound checker (the read-context stream checker on txq_pre with its no-gap rule for a
//   frame of known length and its txmm_pre_abort rules, the merge-control checker with its
//   pace, done and grant accounting, the mPacket stream checkers): a checker that fires fails
//   the run;
// - the frame of each round is cut (the mPacket checker's open frame at the failure) and ended
//   on the line by a continuation whose data is at most one word (vg_pre_link_sb: the octets
//   seen are the first octets of that frame and it is not delivered); no cut on the line from
//   the failure until the first respond mPacket after the link's return; every other frame on
//   the TX line intact (line scoreboard, zlib FCS), the next preemptable frame after the end
//   included, and the line drained at the end of each round;
// - host RX: every frame delivered intact and in order (host RX scoreboard, zlib FCS); the
//   frames missing there at most the frames on the TX line while the link failed;
// - the end, from the probe of vg_tsn_mac (vg_pre_disc_if), one record per round, opened in
//   the first cycle of the aborting word in the merge's output register: the frame's eof word
//   not taken before it (the frame is 1514 octets, the first fragment at most about 1000), so
//   txmm_pre_abort and txmm_pre_done in that cycle and txmm_pre_ready low in it; the words of
//   the frame taken from the context before it at least the first fragment's words and the
//   aborting word and at most one more (the word left in the lane); after that cycle no word
//   of the ended frame presented on txq_pre (txq_pre_valid only with txq_pre_sof until the next
//   frame's sof), and the next frame's eof word taken (that frame read to its end); one
//   txmm_pre_abort per frame ended, none outside the cycle of an aborting word, no
//   txmm_pre_drop; the merge's pace on the preemptable context (interface page: over any run
//   since the last txmm_pre_drop, txmm_pre_ret or txmm_pre_abort, at most three words more
//   than cycles with txfr_ready high) over the record's window and over the whole run; an
//   express frame started on the line after the aborting word (the end came beside express
//   frames);
// - buffer and events after each round (TX queue manager page, "Frames the merge ended early":
//   every page returned, nothing counted, no interrupt): TXQ_FREE back to all pages
//   (TXQ_PAGE_INFO), every TXQ_FILL 0 and TXQ_TX_SPACE set for every class once the line has
//   drained; IRQ_CAUSE TX_CT_UNDERRUN and TX_DROP not set;
// - statistics: MM_LINK_ABORT equal to the frames ended, MM_FRAG_TX, MM_VERIFY_TX and
//   MM_RESPOND_TX equal to the mPackets on the line, MM_VERIFY_OK the verifications that
//   succeeded, MM_VERIFY_FAIL 0, TX_CT_UNDERRUNS 0, TX_ABORT_DROPS, TX_OVERSIZE_DROPS,
//   TX_LIMIT_DROPS, TX_CT_TRUNC and TX_TAIL_DROPS 0, TS_CPL_DROPS 0; TX_FRAMES, TX_OCTETS,
//   TX_FRAMES_OK, TX_OCTETS_OK, TX_FRAMES_ERR, TX_UCAST, the size bins and the class counters
//   from the frames on the line (an ended frame counts as the octets of its fragments and the
//   aborting word: TX framer page, "Statistics and register window"); RX_FRAMES_OK and the
//   per-class stored frames equal to the frames the host received, no RX tail drop;
// - timestamp completions (vg_ts_checker's comparison): one per frame in the order the frames
//   ended on the line, ID, VALID, ABORTED set only for the ended frame, and the two-step time
//   of the other frames within one core cycle of the PTP time at which their /S/ block left
//   the PMA interface.
// METRIC preempt_link_disc_ended: frames ended by a failure; METRIC
// preempt_link_disc_abort_pulses: txmm_pre_abort pulses; METRIC preempt_link_disc_lane_words_max:
// the most words of an ended frame taken beyond its first fragment and aborting word; METRIC
// preempt_link_disc_pace_max: the largest pace excess on the preemptable context over the run;
// METRIC preempt_link_disc_next_sof_cycles_max: core cycles from the aborting word to the next
// preemptable frame's first word presented.
class vg_pre_test_link_disc extends vg_pre_test_base;
  `include "vg_sideband.vh"
  `include "vg_regmap.vh"
  typedef enum int {
    F_SIGDET,
    F_LFAULT,
    F_RFAULT
  } fail_e;
  localparam string F_NAME[3] = '{"signal detect low 800 ns", "local fault 2.5 us",
                                  "remote fault 2.5 us"};
  // MM_LINK_ABORT: TX pipe A counter 23 (statistics page, counter map).
  localparam bit [15:0] STAT_MM_LINK_ABORT = 16'hb4b8;
  localparam int PRE_LEN = 1514;  // octets with FCS
  localparam int N_EXP = 24;

  bit                sensor;
  vg_pre_link_sb     sb;
  vg_ptp_model       ptp;
  vg_ts_checker      tsc;
  int                pre_cls;
  int                exp_cls;
  bit [7:0]          map;
  int                rounds = 3;
  int                n_ok = 0;
  int                next_tsid = 0;
  vg_frame           host_by_sa[bit [47:0]];
  realtime           sof_t[bit [47:0]];
  int                sof_ph[bit [47:0]];
  realtime           fail_win_a[$];
  realtime           fail_win_b[$];
  int                ended_n1[$];  // first-fragment octets of each frame ended, in order
  int                n_ended_used = 0;
  // Expected TX counters from the line.
  longint            tx_frames = 0;
  longint            tx_octets = 0;
  longint            tx_ok = 0;
  longint            tx_ok_octets = 0;
  longint            tx_err = 0;
  longint            tx_ucast = 0;
  longint            tx_bin[7];
  longint            tx_cls[8];
  // Figures.
  int                lane_max = 0;
  longint            next_sof_max = 0;
  int                n_rec = 0;
  // TX buffer pages (TXQ_PAGE_INFO), read after the bring-up.
  int                n_pages = 0;

  function new(vg_env env, string name, bit s25g, bit sensor);
    super.new(name, env, s25g);
    this.sensor = sensor;
    watchdog_cycles = 8_000_000;
    max_len = 1518;
    void'($value$plusargs("ROUNDS=%d", rounds));
    sb = new("sb_line");
    sb.check_line = 1'b1;
    sb.keep_order = 1'b1;
    env.sb_line = sb;
    foreach (tx_bin[i]) tx_bin[i] = 0;
    foreach (tx_cls[i]) tx_cls[i] = 0;
  endfunction

  virtual vg_pre_disc_if probe_vif;

  // A host frame with a two-step timestamp request (IDs in turn) and a unique source address.
  function vg_frame mk_ts_frame(int cls, int octets);
    vg_frame   f;
    bit [47:0] sa;
    do begin
      f = mk_frame(cls, octets);
      sa = vg_ts_checker::sa_of(f);
    end while (host_by_sa.exists(sa));
    f.tscmd = VG_TSCMD_TWO_STEP;
    f.tsid = 8'(next_tsid++);
    host_by_sa[sa] = f;
    return f;
  endfunction

  // PTP clock set to a drawn time (tsu window: TSU_SET_*, TSU_CMD.SET), so that the clock
  // model is anchored.
  task set_ptp_time();
    longint unsigned sec = {$urandom_range(65535), $urandom};
    longint unsigned ns = $urandom_range(999_000_000, 0);
    env.reg_write({VG_WIN_TSU, VG_TSU_SET_NS}, 32'(ns));
    env.reg_write({VG_WIN_TSU, VG_TSU_SET_SEC_LO}, 32'(sec));
    env.reg_write({VG_WIN_TSU, VG_TSU_SET_SEC_HI}, 32'(sec >> 32));
    ptp.expect_set(sec, ns);
    env.reg_write({VG_WIN_TSU, VG_TSU_CMD}, 32'h1 << VG_TSU_CMD_SET);
    env.g_core.wait_cycles(8);
    if (ptp.set_pending) fail("TSU_CMD.SET: no tsu_time_step within 8 cycles of the write");
  endtask

  // Line time and phase of the /S/ block of every first mPacket (express frame or SMD-S).
  task tap_pump();
    forever begin
      @(posedge env.line_mon.vif.tx_clk);
      while (env.line_mon.tap_q.size() > 0) begin
        vg_frame   f = env.line_mon.tap_q.pop_front();
        bit [47:0] sa;
        if (f.cont || f.data.size() < 12) continue;
        sa = vg_ts_checker::sa_of(f);
        if (!host_by_sa.exists(sa)) continue;
        sof_t[sa] = env.line_mon.octet_block_time(f.octet_start);
        sof_ph[sa] = env.line_mon.octet_block_phase(f.octet_start);
      end
    end
  endtask

  // Frames in the order they ended on the line: expected completions and TX counters.
  task order_pump();
    forever begin
      #(20ns);
      while (sb.order_q.size() > 0) begin
        vg_frame                e = sb.order_q.pop_front();
        bit [47:0]              sa = vg_ts_checker::sa_of(e);
        vg_frame                h;
        vg_ts_checker::exp_cpl_t x;
        int                     len;
        if (!host_by_sa.exists(sa)) begin
          fail($sformatf("frame %0d on the line: no host frame with its source address", e.id));
          continue;
        end
        h = host_by_sa[sa];
        if (e.line_err) begin
          if (n_ended_used >= ended_n1.size()) begin
            fail("a frame ended on the line without a recorded first fragment");
            len = e.data.size();
          end else len = ended_n1[n_ended_used++] + 8;
          tx_err++;
        end else begin
          len = e.data.size();
          tx_ok++;
          tx_ok_octets += len;
          if (e.data[0][0] == 1'b0) tx_ucast++;
        end
        tx_frames++;
        tx_octets += len;
        tx_bin[vg_stats_model::size_bin(len)]++;
        tx_cls[h.tx_class]++;
        x.id = h.tsid;
        x.onestep = 1'b0;
        x.not_ptp = 1'b0;
        x.aborted = e.line_err;
        x.valid = !e.line_err;
        x.line = e;
        x.host = h;
        x.phase = sof_ph.exists(sa) ? sof_ph[sa] : -1;
        x.sec = 0;
        x.ns = 0.0;
        if (!sof_t.exists(sa) || sof_t[sa] < 0.0 || !ptp.ptp_at(sof_t[sa], x.sec, x.ns))
          fail($sformatf("frame %0d (timestamp ID %0d): no PMA or PTP time for its /S/ block",
                         e.id, h.tsid));
        if (sof_t.exists(sa)) sof_t.delete(sa);
        host_by_sa.delete(sa);
        tsc.exp_q.push_back(x);
        tsc.match_cpl();
      end
    end
  endtask

  // No cut on the TX line in [t_a, first respond mPacket started after t_a).
  function void check_no_cut(string tag, realtime t_a);
    realtime t_r = -1;
    foreach (env.mpkt.respond_t[i])
      if (env.mpkt.respond_t[i] > t_a) begin
        t_r = env.mpkt.respond_t[i];
        break;
      end
    if (t_r < 0) begin
      fail($sformatf("%s: no respond mPacket on the TX line after %0t", tag, t_a));
      t_r = $realtime;
    end
    foreach (env.mpkt.cut_t[i])
      if (env.mpkt.cut_t[i] > t_a && env.mpkt.cut_t[i] < t_r)
        fail($sformatf("%s: preemptable frame cut at %0t, before the verification had succeeded again (from %0t, respond mPacket at %0t)",
                       tag, env.mpkt.cut_t[i], t_a, t_r));
  endfunction

  task inject(fail_e f);
    case (f)
      F_SIGDET: begin
        env.serdes.vif.signal_detect <= 1'b0;
        #(800ns);
        env.serdes.vif.signal_detect <= 1'b1;
      end
      default: begin
        env.serdes.lp.framer.send_lf = (f == F_LFAULT);
        env.serdes.lp.framer.send_rf = (f == F_RFAULT);
        env.serdes.set_mode(vg_serdes::PARTNER);
        #(2.5us);
        env.serdes.lp.framer.send_lf = 1'b0;
        env.serdes.lp.framer.send_rf = 1'b0;
        env.serdes.set_mode(vg_serdes::LOOPBACK);
      end
    endcase
  endtask

  // Words of a frame of `octets` (without FCS) on the read-context stream.
  static function int words_of(int octets);
    return (octets + 7) / 8;
  endfunction

  // TX buffer idle once the line has drained (TX queue manager page, "Frames the merge ended
  // early": every page of an ended frame returned): TXQ_FREE all pages, every TXQ_FILL 0, every
  // class's TXQ_TX_SPACE bit set. The registers follow the page returns by a few cycles, so
  // they are polled for up to 2000 core cycles.
  task check_buffer_idle(string tag);
    bit [31:0] fr;
    bit [31:0] sp;
    bit [31:0] fl;
    int        busy_c;
    longint    c0 = env.g_core.vif.cycles;
    forever begin
      env.reg_read(16'h4008, fr);  // TXQ_FREE
      env.reg_read(16'h4070, sp);  // TXQ_TX_SPACE
      busy_c = -1;
      for (int c = 0; c < env.num_classes; c++) begin
        env.reg_read(16'h4030 + 16'(4 * c), fl);  // TXQ_FILL[c]
        if (fl[15:0] != 0 && busy_c < 0) busy_c = c;
      end
      if (int'(fr[15:0]) == n_pages && busy_c < 0 &&
          sp[7:0] == 8'((1 << env.num_classes) - 1))
        break;
      if (env.g_core.vif.cycles - c0 > 2000) begin
        fail($sformatf("%s: TX buffer not idle after the line drained: TXQ_FREE %0d of %0d pages, TXQ_TX_SPACE 0x%02x, first class with TXQ_FILL above 0: %0d",
                       tag, fr[15:0], n_pages, sp[7:0], busy_c));
        break;
      end
      env.g_core.wait_cycles(100);
    end
  endtask

  // No underrun interrupt (TX_CT_UNDERRUN) and no drop interrupt (TX_DROP) from the ended
  // frames (TX queue manager page, "Frames the merge ended early").
  task check_irq(string tag);
    bit [31:0] v;
    env.reg_read(IRQ_CAUSE, v);
    if (v[VG_IRQ_TX_CT_UNDERRUN])
      fail($sformatf("%s: IRQ_CAUSE 0x%08x: TX_CT_UNDERRUN set", tag, v));
    if (v[VG_IRQ_TX_DROP]) fail($sformatf("%s: IRQ_CAUSE 0x%08x: TX_DROP set", tag, v));
  endtask

  task run_round(string ph, int k, fail_e fk, int exp_len);
    string                 tag = $sformatf("phase %s round %0d (%s, express frames of %0d octets)",
                                           ph, k, F_NAME[fk], exp_len);
    int                    cut0 = env.mpkt.cut_t.size();
    int                    ab0 = sb.n_aborted;
    int                    rec0 = probe_vif.done_q.size();
    int                    exp0 = env.mpkt.exp_start_t.size();
    real                   gbps = s25g ? 25.0 : 10.0;
    real                   frame_ns = real'(exp_len + 20) * 8.0 / gbps;
    real                   win_ns = N_EXP * frame_ns;
    real                   detect_ns = (fk == F_SIGDET) ? 100.0 : (s25g ? 200.0 : 400.0);
    real                   lo_ns;
    real                   hi_ns;
    real                   off_ns;
    int                    n1;
    int                    rest;
    longint                c0;
    realtime               t_fail;
    realtime               t_up;
    vg_frame               p1;
    vg_frame               p2;
    longint                r_load_edge;
    realtime               r_load_t;
    bit                    r_abort;
    bit                    r_done;
    bit                    r_ready;
    bit                    r_eof_taken;
    int                    r_words;
    int                    r_stale;
    int                    r_stale_x;
    longint                r_sof_edge;
    longint                r_eof_edge;
    int                    r_pace;
    int                    st;
    p1 = mk_ts_frame(pre_cls, PRE_LEN);
    env.tx_drv.req.put(p1);
    for (int i = 0; i < N_EXP; i++) env.tx_drv.req.put(mk_ts_frame(exp_cls, exp_len));
    p2 = mk_ts_frame(pre_cls, PRE_LEN);
    env.tx_drv.req.put(p2);
    // The cut on the line: the frame is suspended behind the express frames.
    c0 = env.g_core.vif.cycles;
    while (env.mpkt.cut_t.size() == cut0 && env.g_core.vif.cycles - c0 < 200_000)
      env.g_core.wait_cycles(1);
    if (env.mpkt.cut_t.size() == cut0) begin
      fail($sformatf("%s: the preemptable frame was not cut", tag));
      env.wait_drained(2_000_000, 500, 4000);
      return;
    end
    n1 = env.mpkt.asm_q.size();
    rest = words_of(PRE_LEN - 4) - n1 / 8 - 1;
    lo_ns = 50.0;
    hi_ns = win_ns - detect_ns - frame_ns - 300.0;
    if (hi_ns > 8000.0) hi_ns = 8000.0;
    if (hi_ns < lo_ns) hi_ns = lo_ns;
    off_ns = lo_ns + (hi_ns - lo_ns) * (real'(k) + real'($urandom_range(999)) / 1000.0) /
             real'(rounds);
    $display("INFO  %s: first fragment %0d octets (with its mCRC %0d), rest %0d words; failure %0.0f ns after the cut seen on the line (window %0.0f..%0.0f ns)",
             name, n1, n1 + 4, rest, off_ns, lo_ns, hi_ns);
    #(off_ns * 1ns);
    if (!env.mpkt.open) begin
      fail($sformatf("%s: the preemptable frame is no longer suspended at the failure", tag));
    end
    n1 = env.mpkt.asm_q.size();
    rest = words_of(PRE_LEN - 4) - n1 / 8 - 1;
    ended_n1.push_back(n1);
    t_fail = $realtime;
    fail_win_a.push_back(t_fail - 1us);
    sb.abort_ok = 1'b1;
    inject(fk);
    wait_link(300);
    t_up = $realtime;
    fail_win_b.push_back(t_up + 2us);
    env.model.link_fail();
    wait_verify_end(400_000, st);
    if (st != int'(vg_ref_model::MM_SUCCEEDED))
      fail($sformatf("%s: verification after the link's return ended in state %0d (%s), expected SUCCEEDED",
                     tag, st, (st < 5) ? VST_NAME[st] : "?"));
    else begin
      env.model.verify_done(1'b1);
      n_ok++;
    end
    sync_checker();
    env.mpkt.preempt_active = 1'b1;  // the cut rule around the failure: check_no_cut
    check_status({tag, ", after the new verification"});
    env.wait_drained(2_000_000, 500, 4000);
    sb.abort_ok = 1'b0;
    check_no_cut(tag, t_fail);
    if (sb.exp_q[pre_cls].size() != 0)
      fail($sformatf("%s: %0d preemptable frame(s) not on the line after the round (the next preemptable frame after the end)",
                     tag, sb.exp_q[pre_cls].size()));
    if (sb.n_aborted != ab0 + 1) begin
      fail($sformatf("%s: %0d frame(s) ended on the line with the aborting word, expected 1", tag,
                     sb.n_aborted - ab0));
      // The first fragment recorded for this round has no ended frame.
      if (sb.n_aborted == ab0 && ended_n1.size() > 0) void'(ended_n1.pop_back());
    end else begin
      int d = sb.ended_octets[sb.ended_octets.size()-1] - n1;
      if (d < 0 || d > 8)
        fail($sformatf("%s: the ending continuation carried %0d octets on the line, expected one word (at most 8)",
                       tag, d));
    end
    check_buffer_idle(tag);
    check_irq(tag);
    // The end of the frame, from the probe.
    if (probe_vif.done_q.size() != rec0 + 1) begin
      if (probe_vif.open && probe_vif.done_q.size() == rec0)
        fail($sformatf("%s: the aborting word was loaded at %0t, but the next preemptable frame's eof word was never taken (%0s)",
                       tag, probe_vif.cur.load_t, (probe_vif.cur.sof_edge < 0) ?
                       "no sof presented after it" : "its sof presented"));
      else
        fail($sformatf("%s: %0d records of an aborting word loaded, expected 1", tag,
                       probe_vif.done_q.size() - rec0));
      return;
    end
    r_load_edge = probe_vif.done_q[rec0].load_edge;
    r_load_t = probe_vif.done_q[rec0].load_t;
    r_abort = probe_vif.done_q[rec0].abort;
    r_done = probe_vif.done_q[rec0].done;
    r_ready = probe_vif.done_q[rec0].ready;
    r_eof_taken = probe_vif.done_q[rec0].eof_taken;
    r_words = probe_vif.done_q[rec0].words;
    r_stale = probe_vif.done_q[rec0].stale_cycles;
    r_stale_x = probe_vif.done_q[rec0].stale_xfers;
    r_sof_edge = probe_vif.done_q[rec0].sof_edge;
    r_eof_edge = probe_vif.done_q[rec0].eof_edge;
    r_pace = probe_vif.done_q[rec0].pace_max;
    n_rec++;
    begin
      int sent_w = (n1 + 7) / 8 + 1;  // first fragment and the aborting word
      int after = 0;
      for (int i = exp0; i < env.mpkt.exp_start_t.size(); i++)
        if (env.mpkt.exp_start_t[i] > r_load_t) after++;
      $display("INFO  %s: aborting word loaded at %0t: txmm_pre_abort %0b, txmm_pre_done %0b, txmm_pre_ready %0b, eof taken before %0b; %0d words of the frame taken (first fragment and aborting word %0d); %0d cycles presenting a word of the ended frame after it; next sof %0d cycles, its eof %0d cycles after it; pace excess at most %0d; %0d express frames started after it",
               name, r_load_t, r_abort, r_done, r_ready, r_eof_taken, r_words, sent_w, r_stale,
               r_sof_edge - r_load_edge, r_eof_edge - r_load_edge, r_pace, after);
      if (r_eof_taken)
        fail($sformatf("%s: the ended frame's eof word was taken before the aborting word (%0d words taken)",
                       tag, r_words));
      if (!r_abort)
        fail($sformatf("%s: no txmm_pre_abort in the cycle after the aborting word was loaded (its eof word not taken)",
                       tag));
      if (!r_done) fail($sformatf("%s: no txmm_pre_done with the aborting word", tag));
      if (r_ready) fail($sformatf("%s: txmm_pre_ready high in the cycle of the abort", tag));
      if (r_words < sent_w || r_words > sent_w + 1)
        fail($sformatf("%s: %0d words of the ended frame taken from the context, expected the first fragment and the aborting word (%0d) and at most the one word left in the lane",
                       tag, r_words, sent_w));
      if (r_stale != 0)
        fail($sformatf("%s: the context presented a word of the ended frame in %0d cycles after the abort (%0d of them taken)",
                       tag, r_stale, r_stale_x));
      if (r_pace > 3)
        fail($sformatf("%s: the merge took words from the preemptable context %0d ahead of the txfr_ready cycles around the end (at most 3)",
                       tag, r_pace));
      if (after == 0)
        fail($sformatf("%s: no express frame started on the line after the aborting word: the round did not end the frame beside express frames (the test's failure offset)",
                       tag));
      if (r_words - sent_w > lane_max) lane_max = r_words - sent_w;
      if (r_sof_edge - r_load_edge > next_sof_max) next_sof_max = r_sof_edge - r_load_edge;
    end
  endtask

  // TX and RX counters against the frames on the line and at the host.
  task check_stats();
    longint rx_cls_total = 0;
    stat_expect(STAT_TX_FRAMES, tx_frames, "TX_FRAMES");
    stat_expect(STAT_TX_OCTETS, tx_octets, "TX_OCTETS");
    stat_expect(STAT_TX_FRAMES_OK, tx_ok, "TX_FRAMES_OK");
    stat_expect(STAT_TX_OCTETS_OK, tx_ok_octets, "TX_OCTETS_OK");
    stat_expect(STAT_TX_FRAMES_ERR, tx_err, "TX_FRAMES_ERR");
    stat_expect(STAT_TX_UCAST, tx_ucast, "TX_UCAST");
    stat_expect(STAT_TX_MCAST, 0, "TX_MCAST");
    stat_expect(STAT_TX_BCAST, 0, "TX_BCAST");
    for (int b = 0; b < 7; b++)
      stat_expect(STAT_TX_BIN0 + 16'(8 * b), tx_bin[b], $sformatf("TX size bin %0d", b));
    for (int c = 0; c < env.num_classes; c++)
      stat_expect(stat_cls(STAT_TX_CLASS0, c), tx_cls[c], $sformatf("TX_CLASS_FRAMES %0d", c));
    stat_expect(STAT_TX_CT_UNDERRUNS, 0, "TX_CT_UNDERRUNS");
    stat_expect(STAT_TX_ABORT_DROPS, 0, "TX_ABORT_DROPS");
    stat_expect(STAT_TX_OVERSIZE_DROPS, 0, "TX_OVERSIZE_DROPS");
    stat_expect(STAT_TX_LIMIT_DROPS, 0, "TX_LIMIT_DROPS");
    stat_expect(STAT_TX_CT_TRUNC, 0, "TX_CT_TRUNC");
    stat_expect(STAT_TX_TAIL_DROPS, 0, "TX_TAIL_DROPS");
    stat_expect(STAT_TS_CPL_DROPS, 0, "TS_CPL_DROPS");
    stat_expect(STAT_RX_FRAMES_OK, env.sb_rx.n_matched, "RX_FRAMES_OK (frames at the host RX)");
    for (int c = 0; c < env.num_classes; c++) begin
      stat_expect(stat_cls(STAT_RX_CLASS0, c), env.sb_rx.per_class_matched[c],
                  $sformatf("RX class %0d stored frames", c));
      stat_expect(stat_cls(STAT_RX_TAIL_DROPS0, c), 0, $sformatf("RX class %0d tail drops", c));
    end
  endtask

  virtual task run();
    int vtx0;
    int rtx0;
    probe_vif = vg_pre_disc_probe::vif;
    if (probe_vif == null) begin
      fail("the discard probe (vg_pre_disc_if) is not bound");
      return;
    end
    if (sensor) begin
      pre_cls = 0;
      exp_cls = 1;
    end else begin
      pre_cls = $urandom_range(7, 0);
      do exp_cls = $urandom_range(7, 0); while (exp_cls == pre_cls);
    end
    map = 8'(1 << pre_cls);
    sb.pre_map = map;
    $display("INFO  %s: class %0d preemptable, class %0d express (TSEL_PMAC_MAP 0x%02x), %0d rounds per phase",
             name, pre_cls, exp_cls, map, rounds);
    ptp = new("ptp_model", env.ptp_vif);
    env.line_mon.track_time = 1'b1;
    env.line_mon.tap_en = 1'b1;
    tsc = new("ts_chk", env, ptp, null);
    tsc.check_rx = 1'b0;
    env.ts_chk = tsc;
    setup(vg_serdes::LOOPBACK);
    fork
      ptp.run();
      tap_pump();
      order_pump();
    join_none
    env.sb_line.prio_check = 1'b0;
    env.sb_line.keep_seen = 1'b1;
    env.sb_rx.allow_skip = 1'b1;
    env.tx_drv.gap_pct = 0;
    env.rx_slv.ready_pct = 100;
    env.reg_write(16'h3000, 32'h0);  // RA_CTRL.FAULT_REACT 0
    set_ptp_time();
    begin
      bit [31:0] v;
      env.reg_read(16'h400c, v);  // TXQ_PAGE_INFO [31:16] pages
      n_pages = int'(v[31:16]);
    end
    check_buffer_idle("after the bring-up");
    vtx0 = env.mpkt.n_verify;
    rtx0 = env.mpkt.n_respond;
    verify_loopback(map, 0);
    n_ok++;
    env.g_core.wait_cycles(500);
    for (int k = 0; k < rounds; k++) run_round("A", k, F_SIGDET, 200);
    for (int k = 0; k < rounds; k++) run_round("B", k, (k % 2 == 0) ? F_LFAULT : F_RFAULT, 200);
    for (int k = 0; k < rounds; k++) run_round("C", k, fail_e'(k % 3), PRE_LEN);
    env.wait_drained(2_000_000, 2000, 8000);
    // Frames missing at the host RX against the frames on the TX line during the failures.
    begin
      int at_risk = 0;
      int missing = 0;
      foreach (env.sb_line.seen[i]) begin
        vg_frame s = env.sb_line.seen[i];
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
    $display("INFO  %s: %0d rounds, %0d frames ended on the line, %0d aborting words, %0d txmm_pre_abort pulses (%0d outside an aborting word's cycle), %0d txmm_pre_drop, %0d verifications succeeded; pace excess on the preemptable context at most %0d",
             name, 3 * rounds, sb.n_aborted, probe_vif.n_abort_words, probe_vif.n_abort_pulses,
             probe_vif.n_abort_stray, probe_vif.n_drop, n_ok, probe_vif.pace_max_all);
    vg_report::metric("preempt_link_disc_ended", real'(sb.n_aborted), "frames");
    vg_report::metric("preempt_link_disc_abort_pulses", real'(probe_vif.n_abort_pulses),
                      "pulses");
    vg_report::metric("preempt_link_disc_lane_words_max", real'(lane_max), "words");
    vg_report::metric("preempt_link_disc_pace_max", real'(probe_vif.pace_max_all), "words");
    vg_report::metric("preempt_link_disc_next_sof_cycles_max", real'(next_sof_max),
                      "core_cycles");
    if (n_rec != 3 * rounds)
      fail($sformatf("%0d ends of a frame recorded, expected %0d", n_rec, 3 * rounds));
    if (probe_vif.n_abort_words != sb.n_aborted)
      fail($sformatf("%0d aborting words loaded by the merge, %0d frames ended on the line",
                     probe_vif.n_abort_words, sb.n_aborted));
    if (probe_vif.n_abort_pulses != sb.n_aborted)
      fail($sformatf("%0d txmm_pre_abort pulses, %0d frames ended on the line (eof word not taken)",
                     probe_vif.n_abort_pulses, sb.n_aborted));
    if (probe_vif.n_abort_stray != 0)
      fail($sformatf("%0d txmm_pre_abort pulses outside the cycle of a just-loaded aborting word",
                     probe_vif.n_abort_stray));
    if (probe_vif.n_drop != 0)
      fail($sformatf("%0d txmm_pre_drop pulses (no underrun expected)", probe_vif.n_drop));
    if (probe_vif.pace_max_all > 3)
      fail($sformatf("the merge took words from the preemptable context %0d ahead of the txfr_ready cycles (at most 3)",
                     probe_vif.pace_max_all));
    check_buffer_idle("at the end");
    check_irq("at the end");
    stat_expect(STAT_MM_LINK_ABORT, sb.n_aborted, "MM_LINK_ABORT (frames ended with /E/ on the line)");
    stat_expect(STAT_MM_FRAG_TX, env.mpkt.n_fragments, "MM_FRAG_TX (continuations)");
    stat_expect(STAT_MM_VERIFY_TX, env.mpkt.n_verify - vtx0, "MM_VERIFY_TX");
    stat_expect(STAT_MM_RESPOND_TX, env.mpkt.n_respond - rtx0, "MM_RESPOND_TX");
    stat_expect(STAT_MM_VERIFY_OK, n_ok, "MM_VERIFY_OK");
    stat_expect(STAT_MM_VERIFY_FAIL, 0, "MM_VERIFY_FAIL");
    check_stats();
    if (ptp.mismatches != 0)
      fail($sformatf("PTP time bus against the clock model: %0d mismatches", ptp.mismatches));
    tsc.report(1'b1);
    close_checks();
  endtask
endclass
