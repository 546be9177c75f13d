// Base of the RX-path tests: the environment's agents, reference model and scoreboards with a link
// partner (vg_rxp_partner: DIC framer, the environment's 64b/66b encoder and scrambler, gearbox)
// driving the RX PMA input in place of the SerDes model, and the TX line monitor on the TX PMA
// output. Host RX frames go to the environment's host RX scoreboard after two checks of this class:
// the FCS_ERR status bit against the rule of the RX MAC microarchitecture (FCS_ERR exactly when the
// delivered octets fail zlib crc32 and the frame was neither ended by a control character or link
// loss nor cut at JABBER_LEN: CODE_ERR, LINK_ERR, JABBER clear), and frames that may arrive cut at
// an unpredictable octet (victims of a link loss), which must be a prefix of the sent frame with
// one of the given status bits. The scoreboard compares the other status bits, class (TDEST) and
// octets with the reference model.
class vg_rxp_test_base extends vg_test_base;
  vg_rxp_partner lp;
  bit s25g = 1'b1;
  int pages;
  int page_octets;
  int line_octets;
  longint rx_frames = 0;
  // Frames expected at the host that may be cut: octets, the status bits of which one must be
  // set, and how many arrived.
  vg_frame victims[$];
  bit [15:0] victim_bits[$];
  int victim_prefix[$];  // octets that must match (the rest may be line garbage)
  // While set, host frames with a bad status that match nothing expected are counted, not
  // failed (a receiver that has lost block alignment may decode random blocks as a frame).
  bit tolerate_bad = 1'b0;
  // While set (with env.discard), host frames are kept in reset_frames instead of being
  // dropped: the frames that complete across a reset are checked by the test.
  bit reset_window = 1'b0;
  vg_frame reset_frames[$];
  int junk_frames = 0;
  int victims_seen = 0;
  int victims_whole = 0;
  // Counts of what the partner sent, by kind, for the counter checks.
  longint n_good = 0;
  longint oct_good = 0;
  longint n_bcast = 0;
  longint n_mcast = 0;
  longint n_filtered = 0;
  longint n_fcs = 0;
  longint n_runt = 0;
  longint n_runt_fcs = 0;  // runts with a bad FCS and no /E/ (RX_FRAGMENTS)
  longint n_fcs_over = 0;  // frames over MAX_FRAME_LEN, up to JABBER_LEN, with a bad FCS
  longint n_jabber = 0;
  longint n_oversize = 0;
  longint n_code = 0;
  longint n_bad_forwarded = 0;
  longint n_bad_drop = 0;
  longint n_sent = 0;
  longint match_seen[4];  // accepted frames by match kind (for the log)

  // The rate-adapter and RX PCS counters (cleared by a write); the per-frame counters are in
  // the statistics window (cleared by STATS_CMD.CLEAR).
  localparam bit [15:0] RX_COUNTERS[8] = '{
      16'h3010,
      16'h3014,
      16'h3018,
      16'h2020,
      16'h2024,
      16'h2028,
      16'h202c,
      16'h2030
  };

  function new(string name, vg_env env);
    super.new(name, env);
    lp = new("partner", env.serdes.vif);
    // Buffer geometry of the RX classifier microarchitecture (buffer organisation table).
    if (env.regs.config_val[27:24] == 4'd6) begin
      pages = 256;
      page_octets = 256;
      line_octets = 32;
    end else begin
      pages = 32;
      page_octets = 128;
      line_octets = 16;
    end
  endfunction

  // env.start() with the link partner in place of the SerDes model and the host RX frames
  // through connect_rx() of this class.
  task start_env();
    fork
      env.tx_drv.run();
      env.tx_mon.run();
      env.rx_slv.run();
      env.rx_mon.run();
      env.cpl_slv.run();
      env.cpl_mon.run();
      env.line_mon.run();
      env.connect_tx();
      env.connect_line();
      connect_rx();
      env.connect_cpl();
      lp.run();
    join_none
  endtask

  function bit is_prefix(vg_frame a, vg_frame v, int n);
    if (n > a.data.size()) n = a.data.size();
    if (n < 20 || a.data.size() > v.data.size()) return 1'b0;
    for (int i = 0; i < n; i++) if (a.data[i] != v.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void check_fcs_bit(vg_frame a);
    bit exp = !vg_crc::fcs_ok(a.data) && !a.status[1] && !a.status[3] && !a.status[10];
    if (a.status[0] != exp)
      fail($sformatf(
           "host RX frame len %0d status %04x: FCS_ERR %0d, expected %0d (zlib FCS %s)",
           a.data.size(),
           a.status,
           a.status[0],
           exp,
           vg_crc::fcs_ok(
               a.data
           ) ? "good" : "bad"
           ));
  endfunction

  function bit expected(vg_frame a);
    foreach (env.sb_rx.exp_q[c])
    foreach (env.sb_rx.exp_q[c][i]) if (env.sb_rx.exp_q[c][i].same_data(a)) return 1'b1;
    return 1'b0;
  endfunction

  virtual task connect_rx();
    vg_frame a;
    forever begin
      bit hit = 1'b0;
      env.rx_mon.out.get(a);
      rx_frames++;
      if (env.discard) begin
        if (reset_window) reset_frames.push_back(a);
        continue;
      end
      check_fcs_bit(a);
      foreach (victims[i]) begin
        if (is_prefix(a, victims[i], victim_prefix[i])) begin
          victims_seen++;
          if (a.data.size() == victims[i].data.size()) begin
            victims_whole++;
            fail($sformatf(
                 "frame %0d arrived whole (len %0d, status %04x), expected cut by the link loss",
                 victims[i].id,
                 a.data.size(),
                 a.status
                 ));
          end
          if ((a.status & victim_bits[i]) == 0)
            fail($sformatf(
                 "frame %0d cut at %0d of %0d octets with status %04x, expected one of %04x",
                 victims[i].id,
                 a.data.size(),
                 victims[i].data.size(),
                 a.status,
                 victim_bits[i]
                 ));
          else
            $display(
                "INFO  frame %0d arrived cut at %0d of %0d octets, status %04x, class %0d",
                victims[i].id,
                a.data.size(),
                victims[i].data.size(),
                a.status,
                a.cls
            );
          victims.delete(i);
          victim_bits.delete(i);
          victim_prefix.delete(i);
          hit = 1'b1;
          break;
        end
      end
      if (!hit && tolerate_bad && (a.status & 16'h2c1b) != 0 && !expected(a)) begin
        junk_frames++;
        // One literal per call: a concatenation of literals would be printed as a number.
        $write("INFO  bad frame len %0d status %04x while the receiver has no block lock: ",
               a.data.size(), a.status);
        $display("not expected, counted");
        hit = 1'b1;
      end
      if (!hit) void'(env.sb_rx.check(a));
    end
  endtask

  // Power-on with the link partner: clocks at the speed's rates (RX PMA clock rx_ppm off
  // nominal), resets, agents, speed under soft reset, receive enable, link wait.
  task bring_up(bit s25g_i, real rx_ppm = 0.0, real core_ppm = 0.0, bit tx_en = 1'b0);
    s25g = s25g_i;
    env.loopback_predict = 1'b0;
    env.set_clocks(s25g, core_ppm, 0.0);
    env.g_rxp.set_ppm(rx_ppm);
    env.assert_all_resets();
    lp.bit_offset = $urandom_range(65);
    lp.set_signal_detect(1'b1);
    start_env();
    env.g_host.wait_cycles(20);
    env.release_all_resets();
    env.g_core.wait_cycles(50);
    $display("INFO  %s: %0dG, RX PMA clock %0.1f ppm, core clock %0.1f ppm, partner bit offset %0d",
             name, s25g ? 25 : 10, rx_ppm, core_ppm, lp.bit_offset);
    if (s25g) set_speed(1'b1);
    env.reg_write(16'h0010, 32'h2 | (32'(tx_en) << 0) | (32'(s25g) << 4));
    env.sb_rx.status_mask = env.model.status_mask() & ~16'h1;  // bit 0: check_fcs_bit()
    wait_link(300);
    env.reg_write(16'h0020, 32'hfff);
  endtask

  // A host frame's octets as they are to be sent (DA .. FCS): size octets with FCS, DA, tag
  // (0 none, 1 802.1Q, 2 802.1ad outer tag) with PCP.
  function vg_frame make_frame(int size, bit [47:0] da, int tag = 0, bit [2:0] pcp = 0);
    vg_frame f = new();
    f.has_vlan = (tag != 0);
    f.vlan_pcp_is_class = 1'b0;
    f.pcp = pcp;
    f.da_kind = 0;
    f.tx_class = 0;
    if (size >= 26) f.build(size - 4);
    else begin
      f.build(22);
      f.data = new[(size > 4) ? size - 4 : size] (f.data);
    end
    for (int k = 0; k < 6 && k < f.data.size(); k++) f.data[k] = da[8*k+:8];
    if (tag == 2) begin
      f.data[12] = 8'h88;
      f.data[13] = 8'ha8;
    end
    if (size > 4) vg_crc::append_fcs(f.data);
    f.smd = 8'hd5;
    return f;
  endfunction

  function bit [47:0] rand_uc();
    bit [47:0] a = 48'({$urandom, $urandom});
    a[0] = 1'b0;
    return a;
  endfunction

  function bit [47:0] rand_mc();
    bit [47:0] a = 48'({$urandom, $urandom});
    a[0] = 1'b1;
    if (a == '1) a[8] = 1'b0;
    return a;
  endfunction

  // A multicast DA whose hash bin (low 8 bits of zlib crc32) is set (want = 1) or clear.
  function bit [47:0] mc_with_bin(bit want);
    for (int t = 0; t < 10000; t++) begin
      bit [47:0] a = rand_mc();
      if (env.model.hash_hit(a) == want) return a;
    end
    fail("no multicast address found for the hash setting");
    return rand_mc();
  endfunction

  // Expect at the host what the model predicts for rx, the octets the RX MAC receives, and
  // count the kinds the RX MAC and the classifier count. The FCS_ERR bit of the expectation
  // follows the expected octets (the status compare leaves it to check_fcs_bit()). Returns the
  // expected host frame or null.
  function vg_frame expect_rx(vg_frame rx, bit code_err = 1'b0);
    vg_frame        r;
    bit      [ 1:0] kind;
    bit      [47:0] da;
    int             n = rx.data.size();
    r = env.model.predict_rx(rx, code_err);
    env.sample_rx_cov(rx, r);
    if (r != null) begin
      r.status[0] = !vg_crc::fcs_ok(r.data);
      env.sb_rx.add_expected(r);
    end
    for (int i = 0; i < 6; i++) da[8*i+:8] = (i < n) ? rx.data[i] : 8'h0;
    // Drops by the classifier count once: filtered first, then tail drop, then bad.
    if (n >= 6 && env.model.filter(da, kind)) match_seen[kind]++;
    if (n < 6 || !env.model.filter(da, kind)) n_filtered++;
    else if (n < 64 || ((code_err || !vg_crc::fcs_ok(
            rx.data
        ) || n > int'(env.model.max_frame_len)) && !env.model.fwd_bad))
      n_bad_drop++;
    if (n < 64) begin
      n_runt++;
      if (!code_err && !vg_crc::fcs_ok(rx.data)) n_runt_fcs++;
    end else begin
      if (code_err) n_code++;
      else if (!vg_crc::fcs_ok(rx.data) && n <= int'(env.model.jabber_len)) begin
        n_fcs++;
        if (n > int'(env.model.max_frame_len)) n_fcs_over++;
      end
      if (n > int'(env.model.jabber_len)) n_jabber++;
      else if (n > int'(env.model.max_frame_len)) n_oversize++;
      if (!code_err && vg_crc::fcs_ok(rx.data) && n <= int'(env.model.max_frame_len)) begin
        n_good++;
        oct_good += longint'(n);
        if (da == '1) n_bcast++;
        else if (da[0]) n_mcast++;
      end
      if (r != null && (r.status & 16'h2c1b) != 0) n_bad_forwarded++;
    end
    n_sent++;
    return r;
  endfunction

  // Send w (line octets) and expect what arrives for rx (w itself unless the line changes it).
  function vg_frame send(vg_frame w, vg_frame rx = null, bit code_err = 1'b0);
    vg_frame r = expect_rx((rx == null) ? w : rx, code_err);
    lp.framer.push(w);
    return r;
  endfunction

  // Wait while the partner holds more than n frames.
  task throttle(int n = 4);
    while (lp.framer.q.size() > n) env.g_rxp.wait_cycles(8);
  endtask

  // Wait until the partner is idle and every expected frame arrived, or no host frame arrived
  // for quiet_cycles (frames may be missing as tail drops); fail after max_cycles.
  task drain(int quiet_cycles = 40000, longint max_cycles = 4_000_000);
    longint t0 = env.g_core.vif.cycles;
    longint last_n = rx_frames;
    longint t_last = t0;
    while (!lp.framer.idle()) env.g_rxp.wait_cycles(32);
    forever begin
      env.g_core.wait_cycles(200);
      if (rx_frames != last_n) begin
        last_n = rx_frames;
        t_last = env.g_core.vif.cycles;
      end
      if (env.sb_rx.outstanding() == 0 && victims.size() == 0) break;
      if (env.g_core.vif.cycles - t_last > longint'(quiet_cycles)) break;
      if (env.g_core.vif.cycles - t0 > max_cycles) begin
        fail(
            $sformatf(
            "drain: %0d frames still expected after %0d cycles", env.sb_rx.outstanding(), max_cycles
            ));
        break;
      end
    end
    env.g_core.wait_cycles(500);
  endtask

  // stats 0: the statistics counters are not cleared (right after a datapath reset, which
  // cleared them, so that they count from that zero).
  task clear_counters(bit stats = 1'b1);
    foreach (RX_COUNTERS[i]) env.reg_write(RX_COUNTERS[i], 32'h0);
    if (stats) stats_clear();
    n_good = 0;
    oct_good = 0;
    n_bcast = 0;
    n_mcast = 0;
    n_filtered = 0;
    n_fcs = 0;
    n_runt = 0;
    n_runt_fcs = 0;
    n_fcs_over = 0;
    n_jabber = 0;
    n_oversize = 0;
    n_code = 0;
    n_bad_forwarded = 0;
    n_bad_drop = 0;
    n_sent = 0;
    foreach (match_seen[i]) match_seen[i] = 0;
  endtask

  task counter(bit [15:0] addr, longint exp, string what);
    bit [31:0] v;
    env.reg_read(addr, v);
    if (longint'(v) != exp) fail($sformatf("%s (0x%04x) = %0d, expected %0d", what, addr, v, exp));
    else $display("INFO  %s = %0d", what, v);
  endtask

  task read_counter(bit [15:0] addr, output bit [31:0] v, input string what);
    env.reg_read(addr, v);
    $display("INFO  %s = %0d", what, v);
  endtask

  // RX statistics counters against the counts of what was sent (bad-frame drops: every bad
  // frame that is not forwarded, runts included; tail drops: the frames missing at the host).
  // The RX MAC's error kinds are counted by the RMON rules of the statistics unit page: a frame
  // with a bad FCS is RX_CRC_ALIGN from 64 octets to MAX_FRAME_LEN, RX_FRAGMENTS under 64 and
  // RX_JABBERS over MAX_FRAME_LEN; a runt with a good FCS (or ended by /E/, which has no FCS
  // error) is RX_UNDERSIZE; a frame over MAX_FRAME_LEN without an FCS error is RX_OVERSIZE up
  // to JABBER_LEN and RX_JABBERS above.
  task check_rx_counters(string phase);
    $write("INFO  %s: sent %0d: good %0d (filtered %0d) fcs %0d runt %0d oversize %0d ", phase,
           n_sent, n_good, n_filtered, n_fcs, n_runt, n_oversize);
    $display("jabber %0d code %0d, bad forwarded %0d", n_jabber, n_code, n_bad_forwarded);
    $write("INFO  %s: accepted by match kind: unicast %0d, multicast %0d, ", phase, match_seen[0],
           match_seen[1]);
    $display("broadcast %0d, promiscuous %0d", match_seen[2], match_seen[3]);
    stat_expect(STAT_RX_FRAMES_OK, n_good, "RX_FRAMES_OK");
    stat_expect(STAT_RX_OCTETS_OK, oct_good, "RX_OCTETS_OK");
    stat_expect(STAT_RX_CRC_ALIGN, n_fcs - n_fcs_over, "RX_CRC_ALIGN");
    stat_expect(STAT_RX_FRAGMENTS, n_runt_fcs, "RX_FRAGMENTS");
    stat_expect(STAT_RX_UNDERSIZE, n_runt - n_runt_fcs, "RX_UNDERSIZE");
    stat_expect(STAT_RX_JABBERS, n_jabber + n_fcs_over, "RX_JABBERS");
    stat_expect(STAT_RX_OVERSIZE, n_oversize - n_fcs_over, "RX_OVERSIZE");
    stat_expect(STAT_RX_CODE_ERR, n_code, "RX_CODE_ERR");
    stat_expect(STAT_RX_SFD_ERR, 0, "RX_SFD_ERR");
    stat_expect(STAT_RX_BCAST, n_bcast, "RX_BCAST");
    stat_expect(STAT_RX_MCAST, n_mcast, "RX_MCAST");
    stat_expect(STAT_RX_FILTER_DROPS, n_filtered, "RX_FILTER_DROPS");
    stat_expect(STAT_RX_BAD_DROPS, n_bad_drop, "RX_BAD_DROPS");
    for (int c = 0; c < env.num_classes; c++) begin
      stat_expect(stat_cls(STAT_RX_TAIL_DROPS0, c),
                  longint'(env.sb_rx.skipped[c]) + longint'(env.sb_rx.exp_q[c].size()),
                  $sformatf("RX tail drops of class %0d (frames missing at the host)", c));
    end
  endtask

  // The buffer is empty: every fill zero, RXC_FREE = pages - 2 (one spare page per write
  // context, RX classifier microarchitecture, buffer organisation).
  task check_buffer_empty(string when);
    bit [31:0] v;
    env.reg_read(16'h9074, v);
    if (v[15:0] != 16'(pages - 2))
      fail($sformatf("%s: RXC_FREE = %0d, expected %0d (pages - 2)", when, v[15:0], pages - 2));
    for (int c = 0; c < env.num_classes; c++) begin
      env.reg_read(16'h9030 + 16'(4 * c), v);
      if (v[15:0] != 0) fail($sformatf("%s: RXC_FILL%0d = %0d, expected 0", when, c, v[15:0]));
    end
  endtask

  function void report_sb(string phase);
    if (env.sb_rx.report() != 0) fail({phase, ": host RX scoreboard"});
    if (victims.size() > 0) begin
      foreach (victims[i])
      $display("INFO  frame %0d (cut by a link loss) did not reach the host", victims[i].id);
    end
  endfunction

  // Fresh scoreboards and a fresh model with the register state of the old one.
  function void renew_checkers(string suffix);
    vg_ref_model old = env.model;
    bit          skip = env.sb_rx.allow_skip;
    env.new_checkers(suffix);
    env.model.mac_ctrl = old.mac_ctrl;
    env.model.max_frame_len = old.max_frame_len;
    env.model.jabber_len = old.jabber_len;
    env.model.promisc = old.promisc;
    env.model.fwd_bad = old.fwd_bad;
    env.model.bcast_en = old.bcast_en;
    env.model.mcast_all = old.mcast_all;
    env.model.default_class = old.default_class;
    env.model.pcp_map = old.pcp_map;
    env.model.uc_addr = old.uc_addr;
    env.model.uc_valid = old.uc_valid;
    env.model.mc_hash = old.mc_hash;
    env.sb_rx.status_mask = env.model.status_mask() & ~16'h1;
    env.sb_rx.allow_skip = skip;
  endfunction
endclass
