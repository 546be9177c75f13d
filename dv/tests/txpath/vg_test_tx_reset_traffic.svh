// tx_reset_traffic: gateway at 25G, reset under traffic, then clean traffic. Eight rounds, each
// with random frames of all classes in flight (class 7 cut-through, host TVALID gaps) when the
// reset hits at a random time:
// 1. soft reset: MAC_CTRL.SOFT_RST set and cleared. Configuration must be kept (MAX_FRAME_LEN,
//    TXQ_CT_EN, TXQ_LIMIT[1], TXFR_CTRL, MAC_CTRL);
// 2..5. one external reset alone, of the host, core, TX PMA and RX PMA domain in turn: the whole
//    datapath resets; the registers are reset only by the core reset;
// 6. all four external resets together: registers at their reset values;
// 7, 8. a soft reset and an external core reset while the buffer is full and TREADY is low
//    (TX_EN low, the host blocked mid-frame).
// The host is still sending when the reset is asserted and stops mid-frame just after it. A
// host whose own reset (rst_host_n) is asserted drops TVALID at its next edge; any other host
// keeps the AXI4-Stream rule (interface page, "Host TX stream"): it presents no new beat, and a
// beat it has presented stays until it transfers, which is after the release when TREADY is low
// (the beat then belongs to the frame's remaining beats). TREADY must be low while the
// datapath reset is asserted. Before the reset every line frame must match the model (frames in
// flight may be lost, none corrupted). After it: the link comes back, the buffer is empty
// (TXQ_FREE all pages); a host that was in the middle of a frame and was not reset itself sends
// that frame's remaining beats, which txq must discard (nothing on the line, TX_TAIL_DROPS 1);
// a held beat that was its frame's first (no beat of it transferred before the reset) starts a
// frame after the reset, which the host sends whole and the line must carry as the model
// predicts (the buffer-empty check after the release is then made once that frame has
// drained, one page being that frame's until then), except after a core reset, whose
// configuration's soft reset cuts that frame (its remaining beats are then a tail); then a
// new burst must arrive complete, in order, against the model. The statistics counters:
// every reset of each round is a datapath reset, after which the statistics unit clears every
// counter itself (the statistics unit page, "Initialization after reset"): after the reset
// STATS_STATUS.INIT_DONE reads 1 and every counter of both banks reads zero (the round's
// traffic before the reset counted frames), with no STATS_CMD.CLEAR, and the tail and the
// burst after the reset are counted from that zero.
class vg_test_tx_reset_traffic extends vg_txp_base;
  int sb_reported = 0;  // problems of the current scoreboard already reported
  vg_frame burst_q[$];  // frames given to the host driver, in order
  bit rdy_chk = 1'b0;
  int rdy_high = 0;

  function new(vg_env env, int tx_bytes);
    super.new("tx_reset_traffic", env, tx_bytes);
    watchdog_cycles = 12_000_000;
  endfunction

  // A host in reset itself: the driver stops at its next clock edge (mid-frame) and drives
  // TVALID low.
  task stop_host();
    env.tx_drv.stop = 1'b1;
    while (env.tx_drv.busy) @(posedge env.g_host.vif.clk);
    env.tx_drv.reset_outputs();
    @(posedge env.g_host.vif.clk);
  endtask

  // A host not in reset: the driver stops at its next beat boundary. It presents no new beat; a
  // beat it presents stays until it transfers (AXI4-Stream), so this returns at once and
  // finish_stop_held, after the release, waits for that beat.
  task stop_host_held();
    env.tx_drv.hold_on_stop = 1'b1;
    env.tx_drv.stop = 1'b1;
    @(posedge env.g_host.vif.clk);
  endtask

  // After the release: the beat held through the reset transfers (TREADY rises once the
  // datapath leaves reset), then TVALID goes low. Fails if it never transfers.
  task finish_stop_held(string tag);
    int n = 0;
    while (env.tx_drv.busy && n < 2000) begin
      @(posedge env.g_host.vif.clk);
      n++;
    end
    if (env.tx_drv.busy) fail({tag, ": the beat held through the reset never transferred"});
    env.tx_drv.reset_outputs();
    env.tx_drv.hold_on_stop = 1'b0;
    @(posedge env.g_host.vif.clk);
  endtask

  task apply_config();
    wr(16'h4000, 32'h80);  // TXQ_CT_EN: class 7
    // TXQ_CT_THRESH 1024 octets: the bursts leave TVALID gaps (gap_pct 10, about 23 Gb/s from
    // the host), so a cut-through frame started at the reset threshold (one buffer line) runs
    // dry at 25G and ends with /E/ (an underrun, as the TX queue page specifies), which the
    // model of this test does not predict; the threshold covers the host's deficit.
    wr(16'h4004, 1024);
    wr(16'h4014, 200);  // TXQ_LIMIT[1]
  endtask

  task burst(int n);
    env.tx_drv.gap_pct = 10;
    for (int i = 0; i < n; i++) begin
      vg_frame f = mk_frame($urandom_range(7), $urandom_range(1518, 64), 1'b1, rand_da_kind());
      burst_q.push_back(f);
      send(f);
    end
  endtask

  // Counts clk_host edges with TREADY high while rdy_chk is set (a datapath reset is asserted).
  task watch_tready();
    forever begin
      @(posedge env.g_host.vif.clk);
      if (rdy_chk && env.tx_drv.vif.tready === 1'b1) rdy_high++;
    end
  endtask

  task rdy_window_open();
    env.g_host.wait_cycles(2);
    rdy_chk = 1'b1;
  endtask

  task expect_reg(bit [15:0] addr, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] v;
    rd(addr, v);
    if ((v & mask) != (exp & mask))
      fail($sformatf("%s: 0x%04x = 0x%08x, expected 0x%08x", what, addr, v, exp));
  endtask

  // Hooks of a derived test around the reset of a round (kind and dom as in reset_round):
  // before_reset runs just before the reset is asserted (a soft reset: before its register
  // write), after_reset once the configuration has been checked after the release. Here they do
  // nothing, so the reset follows the round's random wait at once.
  virtual task before_reset(int kind, int dom);
  endtask

  virtual task after_reset(int kind, int dom, string tag);
  endtask

  // kind 0 soft, 1 one external domain (dom), 2 all external; full: the reset hits with the
  // buffer full and TREADY low (TX_EN low) instead of with frames on the line.
  task reset_round(int kind, int dom, bit full = 1'b0);
    vg_frame f;
    vg_frame in_prog;
    int got;
    int flushed;
    int nb_done = 0;
    bit mid = 1'b0;
    bit held = 1'b0;  // a beat presented and not transferred while the reset was asserted
    bit held_first = 1'b0;  // that beat was its frame's first: the frame starts after the reset
    bit host_reset = (kind == 2) || (kind == 1 && dom == 0);
    string doms[4] = '{"host", "core", "tx_pma", "rx_pma"};
    string   tag = (kind == 0) ? "soft_reset" : (kind == 1) ? {"external_reset_", doms[dom]} :
        "all_external_resets";
    longint t0;
    bit core_reset = (kind == 2) || (kind == 1 && dom == 1);
    // Frames seen on the line and taken from the host since the counters were cleared (the
    // host count read after the reset).
    int line_frames0;
    int host_frames0;
    int n_line_before;
    int n_host_before;
    clear_counters();
    line_frames0 = sb.n_line;
    host_frames0 = hmon.frames;
    if (full) begin
      tag = {tag, "_buffer_full"};
      set_tx_en(1'b0);
      hmon.arm_tready();
      burst(400);
      t0 = env.g_core.vif.cycles;
      while (hmon.first_low_beats < 0 && env.g_core.vif.cycles - t0 < 400_000)
      env.g_core.wait_cycles(20);
      if (hmon.first_low_beats < 0) fail({tag, ": buffer never full (TREADY never low)"});
      env.g_core.wait_cycles($urandom_range(2000, 100));
    end else begin
      burst(60);
      #($urandom_range(15000, 2000) * 1ns);
    end
    // Frames queued in the driver are withdrawn; the frame being driven stays on the bus until
    // the datapath reset is asserted (a beat waiting on TREADY may not be withdrawn before:
    // AXI4-Stream, and the stimulus checker of the host TX stream), then the host stops
    // mid-frame. The line is no longer observed: frames in flight may be lost.
    got = 1;
    flushed = 0;
    while (got != 0) begin
      got = env.tx_drv.req.try_get(f);
      if (got != 0) flushed++;
    end
    discard = 1'b1;
    env.line_mon.enabled = 1'b0;
    $display("INFO  %s: %s at %0t: %0d host frames, %0d line frames before it", name, tag,
             $realtime, hmon.frames, sb.n_line);
    n_line_before = sb.n_line - line_frames0;
    sb.allow_skip = 1'b1;
    // Problems counted since the last report (a failed round is not counted again).
    if (sb.report(1'b0) - sb_reported != 0) fail({tag, ": line frames before the reset"});
    // TREADY must be low while the datapath reset is asserted (checked from two clk_host
    // edges after the assertion to the release).
    rdy_high = 0;
    before_reset(kind, dom);
    case (kind)
      0: begin
        // The datapath reset is asserted once the write of SOFT_RST has completed.
        wr(16'h0010, 32'h101 | (32'(s25g) << 4));
        stop_host_held();
        rdy_window_open();
        // TREADY is low from here to the release (checked): no beat transfers in between, so
        // the monitor's frame state is the one the reset met, and TVALID high is a held beat
        // (the stopped driver presents none and drives TVALID low in its gaps).
        mid = hmon.in_frame;
        held = (env.tx_drv.vif.tvalid === 1'b1);
        env.g_core.wait_cycles($urandom_range(200, 20));
        rdy_chk = 1'b0;
        wr(16'h0010, 32'h001 | (32'(s25g) << 4));
      end
      1: begin
        vg_clk_rst_gen g = (dom == 0) ? env.g_host : (dom == 1) ? env.g_core :
            (dom == 2) ? env.g_txp : env.g_rxp;
        g.assert_reset();
        if (host_reset) stop_host();
        else stop_host_held();
        rdy_window_open();
        mid = hmon.in_frame && !host_reset;
        held = (env.tx_drv.vif.tvalid === 1'b1) && !host_reset;
        g.release_reset($urandom_range(30, 8));
        rdy_chk = 1'b0;
      end
      default: begin
        env.assert_all_resets();
        stop_host();
        mid = 1'b0;
        rdy_window_open();
        env.g_host.wait_cycles(20);
        rdy_chk = 1'b0;
        env.release_all_resets();
      end
    endcase
    if (rdy_high != 0)
      fail($sformatf(
           "%s: TREADY high on %0d clk_host edges while the datapath reset was asserted",
           tag,
           rdy_high
           ));
    if (!host_reset) finish_stop_held(tag);
    held_first = held && !mid;
    $display("INFO  %s: %s: host mid-frame %0b, beat held through the reset %0b", name, tag, mid,
             held);
    // The frame the host was in the middle of (or had presented the first beat of), and how
    // many of its beats were transferred (the held beat included); a held last beat completes
    // the tail, leaving none to send.
    if (mid || held_first) begin
      int ip = burst_q.size() - 1 - flushed;
      int nbeats;
      bit ok = (ip >= 0);
      if (ok) begin
        nbeats = (burst_q[ip].data.size() + hb - 1) / hb;
        nb_done = hmon.nb;
        ok = hmon.in_frame ? (nb_done < nbeats) : (mid && nb_done == nbeats);
      end
      if (!ok) begin
        fail({tag, ": test bookkeeping: frame in progress at the reset not found"});
        mid = 1'b0;
        held_first = 1'b0;
      end else begin
        if (hmon.in_frame)
          for (int i = 0; i < nb_done * hb; i++)
          if (burst_q[ip].data[i] != hmon.acc[i]) begin
            fail({tag, ": test bookkeeping: frame in progress does not match the host beats"});
            ok = 1'b0;
            mid = 1'b0;
            held_first = 1'b0;
            break;
          end
        if (ok) in_prog = burst_q[ip];
      end
    end
    env.g_core.wait_cycles(200);
    // A frame started after the reset (held first beat) stays in the monitor: it is completed
    // below and predicted whole.
    if (!held_first) hmon.abandon();
    env.tx_drv.stop = 1'b0;
    // Fresh checkers for the traffic after the reset.
    sb = new({"sb_txline_after_", tag});
    sb_reported = 0;
    if (core_reset) begin
      mdl = new(nc, env.has_25g, hb);
      mdl.n_pages = n_pages;
      foreach (mdl.q_limit[c]) mdl.q_limit[c] = n_pages;
      env.model = mdl;
    end
    mdl.clear_counts();
    mdl.smd_s_count = 0;
    env.line_mon.reset_lock();
    env.line_mon.enabled = 1'b1;
    discard = 1'b0;
    if (core_reset) begin
      expect_reg(16'h0010, 0, 32'h113, {tag, ": MAC_CTRL reset value"});
      expect_reg(16'h0014, 1518, 32'h3fff, {tag, ": MAX_FRAME_LEN reset value"});
      expect_reg(16'h4000, 0, 32'hff, {tag, ": TXQ_CT_EN reset value"});
      expect_reg(16'h4014, n_pages, 32'hffff, {tag, ": TXQ_LIMIT[1] reset value"});
      configure(1518);
      apply_config();
    end else begin
      expect_reg(16'h0010, 32'h001 | (32'(s25g) << 4), 32'h113, {tag, ": MAC_CTRL kept"});
      expect_reg(16'h0014, 1518, 32'h3fff, {tag, ": MAX_FRAME_LEN kept"});
      expect_reg(16'h4000, 32'h80, 32'hff, {tag, ": TXQ_CT_EN kept"});
      expect_reg(16'h4014, 200, 32'hffff, {tag, ": TXQ_LIMIT[1] kept"});
      expect_reg(16'h7000, 32'h0c01, 32'hffff, {tag, ": TXFR_CTRL kept"});
      wait_link(300);
      wr(16'h0020, 32'hfff);
    end
    // After a core reset the configuration sets the speed under a soft reset (integration
    // guide, "Resets"): a frame that the held beat started after the core reset is cut by that
    // soft reset, so its remaining beats are a tail.
    if (held_first && core_reset) begin
      mid = 1'b1;
      held_first = 1'b0;
    end
    // With a frame started after the reset, its page is taken: checked once it has drained.
    if (!held_first) check_buffer_empty({"after ", tag});
    after_reset(kind, dom, tag);
    begin
      // Every reset of the rounds resets the datapath: the counters read zero, with no clear.
      bit [31:0] st;
      n_host_before = hmon.frames - host_frames0;
      $display("INFO  %s: %s: %0d line frames before the reset, %0d host frames", name, tag,
               n_line_before, n_host_before);
      if (!full && n_line_before == 0)
        fail({tag, ": test bookkeeping: no frame counted before the reset"});
      rd(STATS_STATUS, st);
      if (st[4] !== 1'b1)
        fail($sformatf("%s: STATS_STATUS 0x%08x after the reset, INIT_DONE not set", tag, st));
      stats_expect_zero(1'b1, 1'b1, {tag, ": statistics counters after the reset"});
    end
    // The host finishes the frame it was in the middle of (unless it was reset itself): the
    // beats to TLAST are that frame's tail, discarded by txq and counted in TX_TAIL_DROPS
    // (TX queue manager page, "Frame tail after a reset"). The host monitor's view of the tail
    // is not predicted; the line is still checked (a tail sent as a frame is unexpected).
    if ((mid || held_first) && in_prog.data.size() > nb_done * hb) begin
      vg_frame t = in_prog.copy();
      int      nf = hmon.frames;
      t.data = new[in_prog.data.size() - nb_done * hb];
      foreach (t.data[i]) t.data[i] = in_prog.data[nb_done*hb+i];
      t.abort = 1'b0;
      $display("INFO  %s: %s: the host sends the %s of its frame (%0d of %0d octets)", name, tag,
               mid ? "tail" : "rest", t.data.size(), in_prog.data.size());
      if (mid) skip_host_frames++;
      send(t);
      while (hmon.frames == nf) env.g_host.wait_cycles(10);
      env.g_core.wait_cycles(50);
    end
    if (mid) mdl.n_tail = 1;
    if (held_first) begin
      wait_drained(2_000_000);
      check_buffer_empty({"after ", tag, " and the frame started after it"});
    end
    // Clean traffic after the reset, counted from zero.
    burst(40);
    wait_drained(2_000_000);
    if (sb.report() != 0) fail({tag, ": line frames after the reset"});
    sb_reported = sb.n_mismatch + sb.n_unexpected + sb.n_order;
    check_counters({"after ", tag});
    check_buffer_empty({"after the traffic following ", tag});
  endtask

  virtual task run();
    fork
      watch_tready();
    join_none
    bring_up(1'b1, 1518);
    apply_config();
    reset_round(0, 0);
    for (int d = 0; d < 4; d++) reset_round(1, d);
    reset_round(2, 0);
    reset_round(0, 0, 1'b1);
    reset_round(1, 1, 1'b1);
  endtask
endclass
