// preempt_rx_errors_25g, sensor_preempt_rx_errors_10g: the receive side of frame preemption (IEEE
// 802.3 Clause 99), gateway at 25G or sensor port at 10G (PRX_BER_TIMER_10G then shortened to 2000
// cycles in place of PRX_BER_TIMER_25G). The SerDes model is a link partner (vg_lp_encoder) that
// sends crafted mPackets: each fragment carries the frame's octets and, when not final, the mCRC of
// the frame octets so far (zlib crc32 XOR 0xFFFF0000 in the zlib form, the Clause 99 rule), the
// final one the frame's FCS. The host RX scoreboard expects exactly the frames the model delivers:
// whole frames and correctly reassembled ones (PMAC status), never an octet of a discarded one.
// Cases, in order, each followed by whole frames that must arrive intact:
//  good three-fragment frame with an express frame between its fragments; whole SMD-S frame;
//  a dropped fragment (frag_count skips one); an SMD-S fragment with a corrupted mCRC (the
//  mPacket then ends with neither CRC: an FCS error frame, dropped, and its continuation has no
//  open reassembly); an mPacket with an unknown SMD between two fragments (then a wrong
//  frag_count); an SMD-C with no open reassembly; an SMD-S while a reassembly is open (the
//  open one discarded, the new one delivered); an SMD-C with the frame count of another frame;
//  a first fragment under 64 octets with its mCRC; loss of block lock in the middle of a
//  continuation fragment (40 consecutive invalid sync headers), the last fragment sent after
//  the relock; hi_ber while a reassembly is open, between its fragments (an invalid sync header
//  every fifth block, 20 in all, with PRX_BER_TIMER_25G shortened to 5000 cycles), the last
//  fragment sent after hi_ber has cleared. Counters from the register map and the RX MAC page
//  ("Merge and reassembly"): the statistics counters MM_ASM_OK, MM_ASM_ERR, MM_SMD_ERR,
//  MM_FRAG_RX, and their sum ASM_ERR + SMD_ERR (the RX MAC's former FRAG_ERR count, one per
//  ASM_ERR or SMD_ERR event), PRX_LOCK_LOSSES and PRX_HI_BER_EVENTS at
//  least 1.
// preempt_rx_hiber_frag_25g (hiber_frag set): only hi_ber inside a continuation fragment of an
//  open reassembly (15 invalid sync headers, one in five blocks, while it waits between
//  fragments, below the PRX_BER_THRESH of 16, hi_ber checked clear; the 16th 20 blocks into the
//  continuation, with PRX_BER_TIMER_25G at 20000 cycles): the fragment discarded, the next
//  frames whole, PRX_HI_BER_EVENTS 0 before and exactly 1 after, the same counters.
class vg_pre_test_rx extends vg_pre_test_base;
  bit hiber_frag;
  int asm_ok = 0;
  int asm_err = 0;
  int smd_err = 0;
  int frag_rx = 0;
  int n_deliver = 0;
  int n_exp[8] = '{default: 0};  // frames expected at the host RX, per class of the model

  localparam byte unsigned SMD_S[4] = '{8'he6, 8'h4c, 8'h7f, 8'hb3};
  localparam byte unsigned SMD_C[4] = '{8'h61, 8'h52, 8'h9e, 8'h2a};
  localparam byte unsigned FCNT[4] = '{8'he6, 8'h4c, 8'h7f, 8'hb3};

  function new(vg_env env, string name = "preempt_rx_errors_25g", bit s25g = 1'b1);
    super.new(name, env, s25g);
    hiber_frag = name == "preempt_rx_hiber_frag_25g";
    watchdog_cycles = 4_000_000;
  endfunction

  // A frame as it is to arrive (DA to FCS), class cls (VLAN PCP cls), len octets.
  function vg_frame full(int cls, int len);
    vg_frame f = mk_frame(cls, len, 1'b1);
    vg_crc::append_fcs(f.data);
    return f;
  endfunction

  // mPacket of frame f: octets [a, b) and the mCRC of octets [0, b), or (fin) octets [a, end).
  function vg_frame frag(vg_frame f, int a, int b, byte unsigned smd, bit cont,
                         byte unsigned fcnt, bit fin, bit bad_crc = 1'b0);
    vg_frame     m = new(1'b0);
    int          e = fin ? f.data.size() : b;
    int unsigned c;
    m.data = new[e - a + (fin ? 0 : 4)];
    for (int i = a; i < e; i++) m.data[i-a] = f.data[i];
    if (!fin) begin
      c = vg_crc::crc32(f.data, b) ^ vg_mpkt_checker::MCRC_XOR;
      for (int i = 0; i < 4; i++) m.data[e-a+i] = 8'(c >> (8 * i));
    end
    if (bad_crc) m.data[m.data.size()-1] ^= 8'h40;
    m.smd = smd;
    m.cont = cont;
    m.fcnt = fcnt;
    return m;
  endfunction

  function void send(vg_frame m);
    env.serdes.lp.framer.push(m);
  endfunction

  // The host must receive f (pmac: as a preemptable frame).
  function void deliver(vg_frame f, bit pmac);
    vg_frame w = f.copy();
    vg_frame r;
    w.smd = pmac ? 8'he6 : 8'hd5;
    r = env.model.predict_rx(w);
    if (r == null) begin
      fail($sformatf("test frame %0d not delivered by the model (%s)", f.id,
                     env.model.last_drop_reason));
      return;
    end
    env.sb_rx.add_expected(r);
    n_exp[r.cls]++;
    n_deliver++;
  endfunction

  // Whole express and preemptable frames that must pass after an error case.
  function void whole_pair(int k);
    vg_frame e = full(7, 64 + 37 * k % 200);
    vg_frame p = full(1, 128 + 53 * k % 400);
    send(e);
    deliver(e, 1'b0);
    send(frag(p, 0, 0, SMD_S[k%4], 1'b0, 0, 1'b1));
    deliver(p, 1'b1);
  endfunction

  // A frame in three fragments with an express frame between the first two.
  function void good_three(int k);
    vg_frame p = full(2, 600);
    vg_frame e = full(6, 80);
    send(frag(p, 0, 200, SMD_S[k], 1'b0, 0, 1'b0));
    send(e);
    deliver(e, 1'b0);
    send(frag(p, 200, 400, SMD_C[k], 1'b1, FCNT[0], 1'b0));
    send(frag(p, 400, 0, SMD_C[k], 1'b1, FCNT[1], 1'b1));
    deliver(p, 1'b1);
    asm_ok++;
    frag_rx += 2;
  endfunction

  task wait_partner_idle(int max_cycles = 200_000);
    longint t0 = env.g_core.vif.cycles;
    while (!env.serdes.lp.framer.idle() && env.g_core.vif.cycles - t0 < max_cycles)
      env.g_core.wait_cycles(20);
    // The last frame through the receiver.
    env.g_core.wait_cycles(400);
  endtask

  // Wait until the partner encoder is n blocks past the start of the k-th frame it sends from
  // now (k = 0: the next).
  task wait_into_frame(int k, int n);
    int     f0 = env.serdes.lp.framer.frames_sent;
    longint b0;
    while (env.serdes.lp.framer.frames_sent < f0 + k + 1) @(posedge env.serdes.vif.rx_clk);
    b0 = env.serdes.lp.blocks;
    while (env.serdes.lp.blocks < b0 + n) @(posedge env.serdes.vif.rx_clk);
  endtask

  task cases_a();
    vg_frame p;
    vg_frame q;
    // Good reassembly and whole frames.
    good_three(0);
    whole_pair(1);
    // Dropped fragment: frag_count 1 where 0 is expected.
    p = full(3, 600);
    send(frag(p, 0, 200, SMD_S[2], 1'b0, 0, 1'b0));
    send(frag(p, 400, 0, SMD_C[2], 1'b1, FCNT[1], 1'b1));
    asm_err++;
    whole_pair(2);
    // Corrupted mCRC on the first fragment, then its continuation.
    p = full(3, 500);
    send(frag(p, 0, 200, SMD_S[0], 1'b0, 0, 1'b0, 1'b1));
    send(frag(p, 200, 0, SMD_C[0], 1'b1, FCNT[0], 1'b1));
    smd_err++;
    whole_pair(3);
    // Unknown SMD between two fragments, then the next fragment with frag_count 1.
    p = full(4, 600);
    send(frag(p, 0, 200, SMD_S[2], 1'b0, 0, 1'b0));
    send(frag(p, 200, 400, 8'hab, 1'b0, 0, 1'b0));
    send(frag(p, 400, 0, SMD_C[2], 1'b1, FCNT[1], 1'b1));
    smd_err++;
    asm_err++;
    whole_pair(4);
    // SMD-C with no open reassembly.
    p = full(4, 300);
    send(frag(p, 100, 0, SMD_C[1], 1'b1, FCNT[0], 1'b1));
    smd_err++;
    whole_pair(5);
    // SMD-S while a reassembly is open: the open one is discarded, the new one delivered.
    p = full(5, 500);
    q = full(5, 300);
    send(frag(p, 0, 200, SMD_S[0], 1'b0, 0, 1'b0));
    send(frag(q, 0, 0, SMD_S[1], 1'b0, 0, 1'b1));
    deliver(q, 1'b1);
    asm_err++;
    whole_pair(6);
    // SMD-C of another frame count.
    p = full(3, 400);
    send(frag(p, 0, 200, SMD_S[2], 1'b0, 0, 1'b0));
    send(frag(p, 200, 0, SMD_C[3], 1'b1, FCNT[0], 1'b1));
    asm_err++;
    whole_pair(7);
    // First fragment of 44 octets with its mCRC, then its continuation.
    p = full(3, 300);
    send(frag(p, 0, 40, SMD_S[3], 1'b0, 0, 1'b0));
    send(frag(p, 40, 0, SMD_C[3], 1'b1, FCNT[0], 1'b1));
    asm_err++;
    smd_err++;
    whole_pair(8);
    good_three(1);
    wait_partner_idle();
  endtask

  // Loss of block lock inside a continuation fragment.
  task case_lock_loss();
    vg_frame p = full(2, 900);
    send(frag(p, 0, 200, SMD_S[1], 1'b0, 0, 1'b0));
    send(frag(p, 200, 600, SMD_C[1], 1'b1, FCNT[0], 1'b0));
    wait_into_frame(1, 10);
    env.serdes.lp.force_bad_sh = 40;
    asm_err++;
    wait_partner_idle();
    wait_link(300);
    send(frag(p, 600, 0, SMD_C[1], 1'b1, FCNT[1], 1'b1));
    smd_err++;
    good_three(2);
    whole_pair(9);
    wait_partner_idle();
  endtask

  // hi_ber while a reassembly is open, between its fragments.
  task case_hi_ber();
    vg_frame   p = full(2, 700);
    bit [31:0] v;
    if (s25g) env.reg_write(16'h200c, 32'd5000);  // PRX_BER_TIMER_25G
    else env.reg_write(16'h2008, 32'd2000);  // PRX_BER_TIMER_10G
    env.g_core.wait_cycles(200);
    send(frag(p, 0, 300, SMD_S[3], 1'b0, 0, 1'b0));
    wait_partner_idle();
    for (int i = 0; i < 20; i++) begin
      longint b0 = env.serdes.lp.blocks;
      env.serdes.lp.force_bad_sh = 1;
      while (env.serdes.lp.blocks < b0 + 5) @(posedge env.serdes.vif.rx_clk);
    end
    env.g_core.wait_cycles(200);
    env.reg_read(16'h0028, v);
    if (!v[1]) fail($sformatf("LINK_STATUS 0x%02x: hi_ber not set after 20 invalid headers", v));
    if (!v[0]) fail($sformatf("LINK_STATUS 0x%02x: block lock lost (one header in five)", v));
    asm_err++;
    wait_link(300);
    send(frag(p, 300, 0, SMD_C[3], 1'b1, FCNT[0], 1'b1));
    smd_err++;
    good_three(3);
    whole_pair(10);
    wait_partner_idle();
  endtask

  // hi_ber inside a continuation fragment of an open reassembly (requirements, "Corner cases").
  // The BER count must reach the threshold (PRX_BER_THRESH, reset value 16) inside the
  // continuation: 15 spaced invalid headers while the reassembly waits, the 16th inside the
  // fragment. The timer period (20000 cycles) is long against the ~200 cycles of the case, so
  // that a period boundary inside it (which would restart the count) is unlikely; the check of
  // PRX_HI_BER_EVENTS then fails the run. The invalid block ends the fragment with an error:
  // the frame is discarded (one ASM_ERR or SMD_ERR event), no octet reaches the host.
  task case_hi_ber_in_frag();
    vg_frame   p = full(3, 1400);
    bit [31:0] v;
    env.reg_read(16'h2030, v);  // PRX_HI_BER_EVENTS (read-clear)
    if (v != 0) fail($sformatf("PRX_HI_BER_EVENTS %0d before the case, not 0", v));
    env.reg_write(16'h200c, 32'd20000);  // PRX_BER_TIMER_25G
    env.g_core.wait_cycles(200);
    send(frag(p, 0, 200, SMD_S[0], 1'b0, 0, 1'b0));
    wait_partner_idle();
    for (int i = 0; i < 15; i++) begin
      longint b0 = env.serdes.lp.blocks;
      env.serdes.lp.force_bad_sh = 1;
      while (env.serdes.lp.blocks < b0 + 5) @(posedge env.serdes.vif.rx_clk);
    end
    env.g_core.wait_cycles(50);
    env.reg_read(16'h0028, v);  // LINK_STATUS
    if (v[1]) fail($sformatf("LINK_STATUS 0x%02x: hi_ber set after 15 invalid headers", v));
    send(frag(p, 200, 0, SMD_C[0], 1'b1, FCNT[0], 1'b1));
    wait_into_frame(0, 20);
    env.serdes.lp.force_bad_sh = 1;
    asm_err++;
    wait_partner_idle();
    env.reg_read(16'h2030, v);
    if (v != 1) fail($sformatf("PRX_HI_BER_EVENTS %0d after the 16th invalid header, not 1", v));
    wait_link(300);
    good_three(0);
    whole_pair(11);
    wait_partner_idle();
  endtask

  virtual task run();
    bit [31:0] v;
    setup(vg_serdes::PARTNER);
    env.loopback_predict = 1'b0;
    env.sb_rx.allow_skip = 1'b0;
    env.rx_slv.ready_pct = 100;
    env.serdes.lp.framer.ipg = 12;
    // Express class 7 and 6, preemptable classes for the TX side (no TX traffic).
    env.reg_write(TSEL_PMAC_MAP, 32'h3f);
    stats_clear();
    if (hiber_frag) begin
      case_hi_ber_in_frag();
    end else begin
      cases_a();
      case_lock_loss();
      case_hi_ber();
    end
    env.g_core.wait_cycles(3000);
    stat_expect(STAT_MM_ASM_OK, asm_ok, "MM_ASM_OK");
    stat_expect(STAT_MM_ASM_ERR, asm_err, "MM_ASM_ERR");
    stat_expect(STAT_MM_SMD_ERR, smd_err, "MM_SMD_ERR");
    stat_expect(STAT_MM_FRAG_RX, frag_rx, "MM_FRAG_RX");
    begin
      longint ae;
      longint se;
      stat_read(STAT_MM_ASM_ERR, ae);
      stat_read(STAT_MM_SMD_ERR, se);
      if (ae + se != asm_err + smd_err)
        fail($sformatf("MM_ASM_ERR + MM_SMD_ERR = %0d, expected %0d fragment errors", ae + se,
                       asm_err + smd_err));
    end
    if (!hiber_frag) begin
      env.reg_read(16'h2028, v);
      if (v < 1) fail("PRX_LOCK_LOSSES 0 after 40 invalid sync headers");
      env.reg_read(16'h2030, v);
      if (v < 1) fail("PRX_HI_BER_EVENTS 0 after 20 invalid sync headers");
    end
    $display("INFO  %0d frames expected at the host RX", n_deliver);
    env.mpkt.report();
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
