// stats_pfc_rate_25g: gateway at 25G, each statistics counter pipe at its worst legal event
// rate (statistics unit page, "Worst legal event rate per pipe"), every counter against the
// statistics model (vg_stats_model).
// - RX pipe B: the link partner sends back-to-back 64-octet PFC frames with class-enable vector
//   0xFF and a 12-octet average IPG (deficit idle count; 84 octets, 10.5 core cycles a frame);
//   RXM_CTRL FC_EN and PFC_MODE, RXC_CTRL FWD_MAC_CTRL and MCAST_ALL, so every frame gives the
//   size bin, eight RX_PFC_CLASS updates and the stored class frame and octets (11 updates of
//   RX pipe B). The frames are the Scapy set's PFC frames with vector 0xFF
//   (dv/tests/cases/pfc_frames.hex; FCS checked against the DPI zlib crc32), sent in turn; each
//   is forwarded to the host (host RX scoreboard, reference model). No software access touches
//   an RX counter during the bursts.
// - TX pipe B: at the same time the framer sends back-to-back PFC frames of every class: the
//   automatic flow control (TXFR_FC_CTRL PFC_MODE and AUTO_EN) with every class at XOFF
//   (RXC_XOFF 0: the fill is always at or above it) and TXFR_FC_REFRESH one quantum, shorter
//   than a frame, so a refresh is due again as each frame starts (TX framer page, "PAUSE/PFC
//   generator"); each frame gives the size bin, the class frame and eight TX_PFC_CLASS updates
//   (10 updates of TX pipe B). The burst ends with AUTO_EN cleared (one last frame, quanta 0).
//   The block's control frames are taken from the TX line and counted by the model. Software
//   reads low words of TX pipe B counters back to back over APB through the burst (each a
//   pipeline operation of TX pipe B); the interval between reads is printed.
// The test checks that the bursts are what they should be: the partner's average gap and the
// spacing of the block's PFC frames on the line, at most 10.5 x 1.05 core cycles a frame.
// Three bursts:
// 1. counters cleared at idle; the burst; then every counter of both banks exact;
// 2. STATS_CMD.SNAPSHOT written about a third into the burst: SNAP_DONE must be read back
//    while the burst still runs (the sweeps need free slots of every pipe); after the burst the
//    snapshot bank (STATS_CTRL.SNAP_SEL) holds one instant: every counter that each RX frame
//    record updates once (RX_PKTS, RX_FRAMES_OK, RX_MCAST, RX_PFC, the 64-octet bin, the eight
//    RX_PFC_CLASS) reads the same count n with RX_OCTETS 64 n, likewise the TX record's counters
//    (TX_FRAMES, TX_FRAMES_OK, TX_MCAST, TX_PFC, the bin, class 0 frames, the eight
//    TX_PFC_CLASS) and the stored class frames with their octets; each count lies between the
//    counts before and after the burst; then every live counter exact;
// 3. STATS_CMD.CLEAR written about a third into the burst: CLEAR_BUSY must fall while the burst
//    still runs; after it every counter at most the model's count of that burst, the
//    per-frame counters above not zero (the frames after the clear count).
// Every burst: STATUS.OVERFLOW clear and STATS_OVF_COUNT 0; the statistics unit's bound checker
// a_no_src_overflow (dv/sva/vg_stats_sva.sv: no event record meets a full source FIFO) fails
// the run at once. +N_RX=<frames> sets the frames of each RX burst.
class vg_fc_test_stats_rate extends vg_fc_test_base;
  int            n_rx = 600;
  vg_stats_model sm;
  vg_frame       pfc_set[$];
  bit            reading = 1'b0;
  longint        n_reads = 0;
  realtime       reads_t0;
  realtime       reads_t1;
  int            tx_ctrl_seen = 0;  // control frames of tx_ctrl already given to the model
  bit [63:0]     last_rd[bit [11:0]];

  localparam bit [15:0] STATS_CTRL = 16'hb000;
  localparam bit [15:0] STATS_OVF = 16'hb00c;

  function new(vg_env env, string name);
    super.new(name, env);
    watchdog_cycles = 6_000_000;
    void'($value$plusargs("N_RX=%d", n_rx));
  endfunction

  // The Scapy frames with vector 0xFF, FCS checked against the DPI zlib value.
  task load_frames();
    vg_case_reader rd = new();
    vg_frame       fr[$];
    void'(rd.read("dv/tests/cases/pfc_frames.hex", fr));
    foreach (fr[i]) begin
      int                 q[8];
      bit [7:0]           vec;
      vg_frame            f = fr[i];
      vg_fc_model::kind_e k;
      if (vg_crc::crc32(f.data) != rd.fcs_file[f.id]) begin
        fail($sformatf("pfc_frames.hex frame %0d: file FCS %08x, DPI zlib %08x", i,
                       rd.fcs_file[f.id], vg_crc::crc32(f.data)));
        continue;
      end
      vg_crc::append_fcs(f.data);
      k = vg_fc_model::parse(f.data, q, vec);
      if (k == vg_fc_model::FC_PFC && vec == 8'hff && f.data.size() == 64) begin
        f.smd = 8'hd5;
        pfc_set.push_back(f);
      end
    end
    if (pfc_set.size() == 0) fail("pfc_frames.hex: no 64-octet PFC frame with vector 0xFF");
    $display("INFO  %s: %0d Scapy PFC frames with vector 0xFF", name, pfc_set.size());
  endtask

  // The statistics events of the partner's frame f (received by rxm, forwarded by rxc in the
  // class the reference model gives).
  function void model_rx(vg_frame f, vg_frame r);
    bit [15:0] fl = '0;
    bit [15:0] fc = '0;
    fl[0] = 1'b1;   // OK
    fl[2] = 1'b1;   // MCAST (01-80-C2-00-00-01)
    fl[4] = 1'b1;   // MAC_CTRL
    fl[14] = 1'b1;  // PFC, vector 0xFF
    sm.apply(vg_stats_model::SRC_RXM, f.data.size(), 0, fl, 8'hff);
    if (r == null) begin
      fail("reference model: a forwarded PFC frame is not predicted at the host");
      return;
    end
    fc[0] = 1'b1;
    sm.apply(vg_stats_model::SRC_RXC, f.data.size(), int'(r.cls), fc, 8'h0);
  endfunction

  // The block's control frames seen on the TX line since the last call, into the model.
  function int model_tx();
    int n = 0;
    while (tx_ctrl_seen < tx_ctrl.size()) begin
      vg_frame            a = tx_ctrl[tx_ctrl_seen];
      int                 q[8];
      bit [7:0]           vec;
      bit [15:0]          fl = '0;
      vg_fc_model::kind_e k = vg_fc_model::parse(a.data, q, vec);
      tx_ctrl_seen++;
      if (k != vg_fc_model::FC_PFC) begin
        fail($sformatf("TX line: control frame of kind %s, expected PFC",
                       vg_fc_model::kind_name(k)));
        continue;
      end
      if (vec != 8'hff) fail($sformatf("TX line: PFC frame with vector %02x, expected ff", vec));
      if (!vg_crc::fcs_ok(a.data)) fail("TX line: PFC frame with a bad FCS");
      fl[0] = 1'b1;
      fl[2] = 1'b1;
      fl[4] = 1'b1;
      fl[9] = 1'b1;
      sm.apply(vg_stats_model::SRC_TXFR, a.data.size(), 0, fl, vec);
      n++;
    end
    return n;
  endfunction

  // Low words of TX pipe B counters read back to back while reading is set.
  task read_txb();
    bit [11:0] offs[$];
    int        i = 0;
    for (int n = 0; n < 7; n++) offs.push_back(12'h500 + 12'(8 * n));
    for (int c = 0; c < env.num_classes; c++) begin
      offs.push_back(12'h500 + 12'(8 * (16 + c)));
      offs.push_back(12'h500 + 12'(8 * (32 + c)));
    end
    reads_t0 = $realtime;
    while (reading) begin
      bit [31:0] v;
      env.reg_read(16'hb000 | 16'(offs[i]), v);
      n_reads++;
      i = (i + 1) % offs.size();
    end
    reads_t1 = $realtime;
  endtask

  // One burst: the TX PFC frames start, the RX frames follow back to back; the action (1
  // snapshot, 2 clear) is written about a third into it, its done flag polled. Returns the
  // time its flag was seen (0: never) and the TX spacing.
  task burst(int phase, output realtime t_done, output realtime t_cmd);
    realtime t_rx0;
    realtime t_rx_end;
    longint  gap0;
    int      gaps0;
    longint  fs0 = fp.framer.frames_sent;
    int      c0 = tx_ctrl.size();
    real     spacing;
    real     avg_gap;
    t_done = 0;
    t_cmd = 0;
    env.reg_write(TXFR_FC_CTRL, 32'h3);  // PFC mode, automatic
    env.g_core.wait_cycles(200);
    reading = (phase == 0);
    if (reading) begin
      fork
        read_txb();
      join_none
    end
    t_rx0 = $realtime;
    for (int i = 0; i < n_rx; i++) begin
      vg_frame w = pfc_set[i % pfc_set.size()].copy();
      vg_frame r = send(w);
      model_rx(w, r);
    end
    // The partner's gaps from its first frame of the burst on (the gap before it is the idle
    // time since the last burst).
    while (fp.framer.frames_sent == fs0) env.g_rxp.wait_cycles(1);
    gap0 = fp.framer.gap_sum;
    gaps0 = fp.framer.gaps;
    if (phase != 0) begin
      bit [31:0] v;
      string     what = "snapshot";
      #((n_rx * 84 * 8 * vg_fc_model::bit_ps(1'b1) / 3.0) * 1ps);
      t_cmd = $realtime;
      env.reg_write(STATS_CMD, (phase == 1) ? 32'h1 : 32'h2);
      forever begin
        env.reg_read(STATS_STATUS, v);
        if ((phase == 1) ? v[0] : !v[2]) begin
          t_done = $realtime;
          break;
        end
        if (lp.framer.idle()) break;
      end
      if (phase == 2) what = "clear";
      if (!lp.framer.idle() && t_done > 0)
        $display("INFO  %s: burst %0d: %s done %0.0f core cycles after the command, during the burst",
                 name, phase + 1, what, (t_done - t_cmd) / env.g_core.period_ps());
      else
        fail($sformatf("burst %0d: %s not done while the burst ran (STATS_STATUS 0x%08x)",
                       phase + 1, what, v));
    end
    while (!lp.framer.idle()) env.g_rxp.wait_cycles(16);
    t_rx_end = $realtime;
    reading = 1'b0;
    env.reg_write(TXFR_FC_CTRL, 32'h1);  // AUTO_EN off: the last frame releases every class
    drain();
    env.g_core.wait_cycles(3000);
    avg_gap = real'(fp.framer.gap_sum - gap0) / real'(fp.framer.gaps - gaps0);
    vg_report::metric($sformatf("stats_pfc_rate_b%0d_rx_avg_ipg", phase + 1), avg_gap, "octets");
    if (avg_gap < 11.9 || avg_gap > 12.1)
      fail($sformatf("burst %0d: partner average IPG %0.3f octets, expected 12", phase + 1,
                     avg_gap));
    // Spacing of the block's PFC frames inside the RX burst.
    begin
      int n_in = 0;
      realtime tf = 0;
      realtime tl = 0;
      for (int k = c0; k < tx_ctrl.size(); k++) begin
        if (tx_ctrl[k].t_start < t_rx0 || tx_ctrl[k].t_start > t_rx_end) continue;
        if (n_in == 0) tf = tx_ctrl[k].t_start;
        tl = tx_ctrl[k].t_start;
        n_in++;
      end
      spacing = (n_in > 1) ? (tl - tf) / (n_in - 1) / env.g_core.period_ps() : 1.0e9;
      $display("INFO  %s: burst %0d: %0d RX PFC frames, %0d TX PFC frames during them, %0.3f core cycles apart",
               name, phase + 1, n_rx, n_in, spacing);
      vg_report::metric($sformatf("stats_pfc_rate_b%0d_tx_pfc_spacing", phase + 1), spacing,
                        "cycles");
      if (spacing > 10.5 * 1.05)
        fail($sformatf("burst %0d: block PFC frames %0.3f core cycles apart, not back to back",
                       phase + 1, spacing));
    end
    void'(model_tx());
    if (phase == 0) begin
      real iv = (reads_t1 - reads_t0) / real'(n_reads) / env.g_core.period_ps();
      $display("INFO  %s: %0d TX pipe B reads, one every %0.2f core cycles", name, n_reads, iv);
      vg_report::metric("stats_pfc_rate_txb_read_interval", iv, "cycles");
    end
  endtask

  task read_all(bit snap, output bit [63:0] v[bit [11:0]]);
    bit [31:0] lo;
    bit [31:0] hi;
    env.reg_write(STATS_CTRL, snap ? 32'h2 : 32'h0);
    foreach (sm.all_offs[i]) begin
      bit [11:0] off = sm.all_offs[i];
      env.reg_read(16'hb000 | 16'(off), lo);
      env.reg_read(16'hb000 | 16'(off + 12'h4), hi);
      v[off] = {hi, lo};
    end
    env.reg_write(STATS_CTRL, 32'h0);
  endtask

  task check_exact(string what);
    bit [63:0] v[bit [11:0]];
    int        bad = 0;
    read_all(1'b0, v);
    foreach (sm.all_offs[i]) begin
      bit [11:0] off = sm.all_offs[i];
      if (v[off] != sm.expected(off)) begin
        bad++;
        fail($sformatf("%s: %s = %0d, model %0d", what, vg_stats_model::name(off), v[off],
                       sm.expected(off)));
      end
    end
    $display("INFO  %s: %s: %0d counters compared with the model, %0d differ", name, what,
             sm.all_offs.size(), bad);
    check_ovf(what);
  endtask

  task check_ovf(string what);
    bit [31:0] v;
    env.reg_read(STATS_STATUS, v);
    if (v[3]) fail({what, ": STATS_STATUS.OVERFLOW set"});
    env.reg_read(STATS_OVF, v);
    if (v != 0) fail($sformatf("%s: STATS_OVF_COUNT = %0d", what, v));
  endtask

  // The counters one record updates once each, for the snapshot instant check.
  function void groups(output bit [11:0] rx_g[$], output bit [11:0] tx_g[$]);
    rx_g = '{12'h800, 12'h810, 12'h830, 12'h888, 12'h900};
    for (int c = 0; c < env.num_classes; c++) rx_g.push_back(12'h900 + 12'(8 * (40 + c)));
    tx_g = '{12'h400, 12'h410, 12'h430, 12'h448, 12'h500, 12'h580};
    for (int c = 0; c < env.num_classes; c++) tx_g.push_back(12'h500 + 12'(8 * (32 + c)));
  endfunction

  task check_snapshot(bit [63:0] prior[bit [11:0]]);
    bit [63:0] s[bit [11:0]];
    bit [11:0] rx_g[$];
    bit [11:0] tx_g[$];
    int        dc;
    read_all(1'b1, s);
    groups(rx_g, tx_g);
    foreach (rx_g[i])
      if (s[rx_g[i]] != s[rx_g[0]])
        fail($sformatf("snapshot: %s = %0d, RX_PKTS %0d (one RX record each)",
                       vg_stats_model::name(rx_g[i]), s[rx_g[i]], s[rx_g[0]]));
    if (s[12'h808] != 64 * s[12'h800])
      fail($sformatf("snapshot: RX_OCTETS %0d, RX_PKTS %0d x 64", s[12'h808], s[12'h800]));
    foreach (tx_g[i])
      if (s[tx_g[i]] != s[tx_g[0]])
        fail($sformatf("snapshot: %s = %0d, TX_FRAMES %0d (one TX record each)",
                       vg_stats_model::name(tx_g[i]), s[tx_g[i]], s[tx_g[0]]));
    if (s[12'h408] != 64 * s[12'h400])
      fail($sformatf("snapshot: TX_OCTETS %0d, TX_FRAMES %0d x 64", s[12'h408], s[12'h400]));
    dc = int'(env.model.default_class);
    if (s[12'h900+12'(8*(24+dc))] != 64 * s[12'h900+12'(8*(16+dc))])
      fail($sformatf("snapshot: class %0d octets %0d, frames %0d x 64", dc,
                     s[12'h900+12'(8*(24+dc))], s[12'h900+12'(8*(16+dc))]));
    foreach (sm.all_offs[i]) begin
      bit [11:0] off = sm.all_offs[i];
      if (s[off] < prior[off] || s[off] > sm.expected(off))
        fail($sformatf("snapshot: %s = %0d, outside %0d .. %0d (before and after the burst)",
                       vg_stats_model::name(off), s[off], prior[off], sm.expected(off)));
    end
    $display("INFO  %s: snapshot: RX_PKTS %0d, TX_FRAMES %0d, class %0d frames %0d", name,
             s[12'h800], s[12'h400], dc, s[12'h900+12'(8*(16+dc))]);
  endtask

  virtual task run();
    realtime   t_done;
    realtime   t_cmd;
    bit [63:0] prior[bit [11:0]];
    bit [11:0] rx_g[$];
    bit [11:0] tx_g[$];
    sm = new(env.num_classes);
    load_frames();
    fc_bring_up(1'b1);
    env.sb_rx.allow_skip = 1'b0;
    env.rx_slv.ready_pct = 100;
    fc_config_rx(1'b1);
    env.reg_write(RXC_CTRL, 32'h18);  // MCAST_ALL, FWD_MAC_CTRL, DEFAULT_CLASS 0
    for (int c = 0; c < env.num_classes; c++) begin
      env.reg_write(RXC_XOFF0 + 16'(4 * c), 32'h0);
      env.reg_write(RXC_XON0 + 16'(4 * c), 32'h0);
    end
    env.reg_write(TXFR_FC_XOFF_QUANTA, 32'hffff);
    env.reg_write(TXFR_FC_REFRESH, 32'h1);
    // Burst 1: exact counts.
    fc_clear_counters();
    sm.clear_all();
    check_ovf("after the clear");
    burst(0, t_done, t_cmd);
    if (env.sb_rx.report() != 0) fail("host RX scoreboard, burst 1");
    check_exact("burst 1");
    // Burst 2: a snapshot during it.
    foreach (sm.all_offs[i]) prior[sm.all_offs[i]] = sm.expected(sm.all_offs[i]);
    burst(1, t_done, t_cmd);
    if (env.sb_rx.report() != 0) fail("host RX scoreboard, burst 2");
    check_snapshot(prior);
    check_exact("burst 2");
    // Burst 3: a clear during it; every counter at most the burst's count.
    sm.clear_all();
    burst(2, t_done, t_cmd);
    if (env.sb_rx.report() != 0) fail("host RX scoreboard, burst 3");
    begin
      bit [63:0] v[bit [11:0]];
      read_all(1'b0, v);
      groups(rx_g, tx_g);
      foreach (sm.all_offs[i]) begin
        bit [11:0] off = sm.all_offs[i];
        if (v[off] > sm.expected(off))
          fail($sformatf("burst 3: %s = %0d after the clear, above the burst's %0d",
                         vg_stats_model::name(off), v[off], sm.expected(off)));
      end
      foreach (rx_g[i])
        if (v[rx_g[i]] == 0)
          fail($sformatf("burst 3: %s = 0: the frames after the clear not counted",
                         vg_stats_model::name(rx_g[i])));
      foreach (tx_g[i])
        if (v[tx_g[i]] == 0)
          fail($sformatf("burst 3: %s = 0: the frames after the clear not counted",
                         vg_stats_model::name(tx_g[i])));
      check_ovf("burst 3");
    end
  endtask
endclass
