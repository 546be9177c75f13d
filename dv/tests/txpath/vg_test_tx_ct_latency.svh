// tx_ct_latency: gateway at 25G, cut-through express latency. TXQ_CT_EN set for every class,
// every class express (TSEL_PMAC_MAP 0), TXQ_CT_THRESH one buffer line (32 octets, the setting
// the TX queue manager page gives for the latency target), idle line before each frame (random
// idle time so the frame meets every clock phase), host sending each frame's beats back to back.
// The latency of a frame runs from the clk_host edge that transfers its first AXI4-Stream beat
// to the clk_tx_pma edge that samples the PMA word holding the sync header of its start block
// (the 66-bit block carrying /S/), found by an independent block decoder (vg_txp_sof_probe),
// in core cycles (2560 ps). Fails if any frame's figure is above 32 core cycles (the
// requirement); prints METRIC tx_ct_latency_cycles max <v> (the checked figure). Cut-through
// must be in effect: a frame of 512 octets or more (32 host beats, 50 core cycles from its first
// to its last beat, beyond the target) must have its start block on the line before the host's
// TLAST handshake. Also printed, not checked: the figure to the launching edge of that PMA word,
// the figures with the reset threshold (64 octets) and for store-and-forward frames (which must
// start on the line after TLAST), and the PCS TX block FIFO level (PTX_STATUS) read before each
// frame, for the diagnosis of a miss. TREADY must never fall (one frame at a time). Every frame
// is checked on the wire against the model. +CT_TARGET=<cycles> replaces the target (a negative
// self-check of the latency check).
class vg_test_tx_ct_latency extends vg_txp_base;
  int  n_frames = 48;
  real target   = 32.0;
  int  len_lo   = 128;   // frame lengths drawn, octets with FCS
  int  len_hi   = 1518;

  function new(vg_env env, int tx_bytes);
    super.new("tx_ct_latency", env, tx_bytes);
    watchdog_cycles = 3_000_000;
    void'($value$plusargs("N_FRAMES=%d", n_frames));
    void'($value$plusargs("CT_TARGET=%f", target));
  endfunction

  // Hook of a derived test, after the idle time before frame k (here nothing).
  virtual task before_frame(string tag, int k);
  endtask

  // n frames on an idle line; returns the worst figure and prints the metrics under tag.
  // sf: store-and-forward frames (start block after TLAST), else cut-through ones (start block
  // before TLAST for 512 octets or more).
  task measure(string tag, bit check, bit sf, output real worst);
    real sum = 0.0;
    real lmin = 1.0e9;
    real lmax = 0.0;
    real llmax = 0.0;
    real tcore = env.g_core.period_ps();
    int  lvl_min = 255;
    int  lvl_max = 0;
    worst = 0.0;
    for (int k = 0; k < n_frames; k++) begin
      vg_frame        f = mk_frame($urandom_range(7), $urandom_range(len_hi, len_lo), 1'b1, 0);
      int             ns0 = probe.sof_t.size();
      int             nh0 = host_frames.size();
      longint         t0;
      real            lat;
      real            llat;
      bit      [31:0] st;
      // Idle line: previous frame gone, then a random idle time.
      rd(16'h1004, st);
      if (int'(st[7:0]) < lvl_min) lvl_min = int'(st[7:0]);
      if (int'(st[7:0]) > lvl_max) lvl_max = int'(st[7:0]);
      env.g_core.wait_cycles($urandom_range(300, 60));
      before_frame(tag, k);
      #($urandom_range(2560, 1) * 1ps);
      send(f);
      t0 = env.g_core.vif.cycles;
      while ((probe.sof_t.size() == ns0 || host_frames.size() == nh0) &&
             env.g_core.vif.cycles - t0 < 20_000)
      env.g_core.wait_cycles(1);
      if (probe.sof_t.size() == ns0 || host_frames.size() == nh0) begin
        fail($sformatf("%s frame %0d: no start block on the line within 20000 cycles", tag, k));
        continue;
      end
      lat = (probe.sof_t[ns0] - host_frames[nh0].t_start) / tcore;
      llat = (probe.sof_launch_t[ns0] - host_frames[nh0].t_start) / tcore;
      $display("INFO  %s frame %0d class %0d len %0d: %0.2f core cycles (launch edge %0.2f, %s)",
               tag, k, f.tx_class, f.data.size() + 4, lat, llat, $sformatf("PCS TX FIFO level %0d",
                                                                           st[7:0]));
      sum += lat;
      if (lat < lmin) lmin = lat;
      if (lat > lmax) lmax = lat;
      if (llat > llmax) llmax = llat;
      if (check && lat > target)
        fail(
            $sformatf(
            "%s frame %0d: cut-through latency %0.2f core cycles, target %0.0f", tag, k, lat, target
            ));
      wait_drained(100_000, 20);
      // Cut-through in effect: the start block leaves before the host has sent TLAST.
      if (!sf && f.data.size() + 4 >= 512 && host_frames.size() > nh0 &&
          !(probe.sof_t[ns0] < host_frames[nh0].t_end))
        fail($sformatf(
             "%s frame %0d (%0d octets): start block at %0t, not before TLAST at %0t: %s",
             tag,
             k,
             f.data.size() + 4,
             probe.sof_t[ns0],
             host_frames[nh0].t_end,
             "not sent cut-through"
             ));
      if (sf && host_frames.size() > nh0 && !(probe.sof_t[ns0] > host_frames[nh0].t_end))
        fail($sformatf(
             "%s frame %0d: store-and-forward start block at %0t before TLAST at %0t",
             tag,
             k,
             probe.sof_t[ns0],
             host_frames[nh0].t_end
             ));
      // Cross-check of the probe with the line monitor, which decodes the same block one or two
      // PMA words later (when the block's last bit has arrived).
      if (sb.seen.size() > 0 && sb.seen[sb.seen.size()-1].host == host_frames[nh0]) begin
        real d = (sb.seen[sb.seen.size()-1].obs.t_start - probe.sof_t[ns0]) / env.g_txp.period_ps();
        if (d < 0.0 || d > 2.01)
          fail($sformatf(
               "%s frame %0d: start-block probe and line monitor differ by %0.2f PMA cycles",
               tag,
               k,
               d
               ));
      end else fail($sformatf("%s frame %0d: not matched on the line", tag, k));
    end
    vg_report::metric({tag, "_max"}, lmax, "cycles");
    vg_report::metric({tag, "_min"}, lmin, "cycles");
    vg_report::metric({tag, "_avg"}, sum / n_frames, "cycles");
    vg_report::metric({tag, "_launch_max"}, llmax, "cycles");
    vg_report::metric({tag, "_ptx_fifo_level_min"}, lvl_min, "blocks");
    vg_report::metric({tag, "_ptx_fifo_level_max"}, lvl_max, "blocks");
    worst = lmax;
  endtask

  virtual task run();
    real w;
    bring_up(1'b1, 1518);
    wr(16'h4000, 32'hff);  // TXQ_CT_EN: all classes
    wr(16'h4004, 32);  // TXQ_CT_THRESH: one line
    wr(16'h5000, 0);  // TSEL_PMAC_MAP: all express
    probe.enabled = 1'b1;
    env.g_core.wait_cycles(2000);
    clear_counters();
    hmon.arm_tready();
    measure("tx_ct_latency", 1'b1, 1'b0, w);
    $display("METRIC tx_ct_latency_cycles max %0.3f cycles", w);
    $display("INFO  %s: worst %0.2f core cycles, target at most %0.0f", name, w, target);
    // Reset threshold, printed only.
    wr(16'h4004, 64);
    measure("tx_ct_latency_thresh64", 1'b0, 1'b0, w);
    // Store-and-forward reference, printed only.
    wr(16'h4000, 0);
    measure("tx_sf_latency", 1'b0, 1'b1, w);
    // One frame at a time: the buffer never fills, so TREADY must never fall.
    if (hmon.ready_low_cycles != 0)
      fail($sformatf(
           "TREADY low on %0d host cycles with one frame in the buffer at a time",
           hmon.ready_low_cycles
           ));
    check_counters("end");
    close_sb();
  endtask
endclass
