// Receive-only traffic with MERGE_EN set does not run the TX-side gates (pwr_rev_merge_rx_25g;
// amended power page). TXMM_CTRL = MERGE_EN and VERIFY_DIS: preemption active
// (TXMM_STATUS.PREEMPT_ACTIVE) with no verification, so no verify mPacket is sent and the
// partner's frames are plain frames (no verify or respond mPacket to answer). PWR_CG_EN all ones
// at the reset hold. Rounds: once TXQ_CORE, TSEL, TXMM and TXFR are stopped, a burst of partner
// frames (random lengths, random IPG) is received; from before the first /S/ until every frame
// has reached the host, the edge count of each of the four gated clocks must not change (power
// probe). Then verification done: TXMM_CTRL = MERGE_EN alone, the block's verify mPacket
// (counted by the mPacket checker) is answered by a partner respond mPacket (SMD-R, 60 zero
// octets and their mCRC), TXMM_STATUS reads SUCCEEDED with PREEMPT_ACTIVE; two more
// receive-only rounds with the same check; then a partner verify mPacket (SMD-V): the TX-side
// gates may run for it (the exception the power page allows), one respond mPacket must leave on the line, and
// the four gates must be stopped again within 64 core cycles of its last word (gating monitor)
// and before the next receive-only round. After the rounds, host TX and partner frames pass as
// the model predicts; idle gaps judged by the gating monitor (METRIC cg_off_cycles_max).
class vg_pwr_test_rev_merge_rx extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  bit [8:0] txm = (9'h1 << vg_pwr_model::G_TXQ_CORE) | (9'h1 << vg_pwr_model::G_TSEL) |
      (9'h1 << vg_pwr_model::G_TXMM) | (9'h1 << vg_pwr_model::G_TXFR);

  // Verify (SMD-V) or respond (SMD-R) mPacket of the partner: 60 zero octets and their mCRC
  // (IEEE 802.3 Clause 99; the mCRC is the CRC-32 XORed with the mPacket checker's constant).
  function vg_frame vr_mpacket(byte unsigned smd);
    vg_frame     f = new();
    int unsigned c;
    f.data = new[64];
    foreach (f.data[i]) f.data[i] = 8'h00;
    c = vg_crc::crc32(f.data, 60) ^ vg_mpkt_checker::MCRC_XOR;
    for (int i = 0; i < 4; i++) f.data[60+i] = 8'(c >> (8 * i));
    f.smd = smd;
    return f;
  endfunction

  // Once the four TX-side gates are stopped, a burst of 2 to 8 partner frames: none of the four
  // gated clocks may have an edge until every frame has reached the host.
  task rx_round(string when, int r);
    longint e0[vg_pwr_model::NG];
    longint e1[vg_pwr_model::NG];
    int     n = $urandom_range(8, 2);
    wait_closed(txm, 400, when);
    edge_counts(e0);
    env.serdes.lp.framer.ipg = (r % 2) ? 12 : $urandom_range(64, 12);
    for (int i = 0; i < n; i++) send_rx(rx_frame(pick_len(64, max_len)));
    wait_quiet(200_000, 20);
    edge_counts(e1);
    for (int g = 0; g < vg_pwr_model::NG; g++)
      if (txm[g] && e1[g] != e0[g])
        fail($sformatf("%s: %s clock ran %0d edges while %0d frames were only received", when,
                       vg_pwr_model::gate_name[g], e1[g] - e0[g], n));
    env.g_core.wait_cycles($urandom_range(300, 100));
  endtask

  virtual task run();
    bit [31:0] v;
    ts_pct = 0;
    setup();
    write_txmm_ctrl(32'h3);  // MERGE_EN, VERIFY_DIS
    env.g_core.wait_cycles(50);
    env.reg_read(16'h6004, v);
    if (!v[7]) fail($sformatf("TXMM_STATUS 0x%08x: PREEMPT_ACTIVE expected", v));
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    for (int r = 0; r < n_rounds; r++) rx_round($sformatf("VERIFY_DIS, round %0d", r), r);
    // Verification done with a responding partner.
    write_txmm_ctrl(32'h0);
    begin
      int v0 = env.mpkt.n_verify;
      int n = 0;
      write_txmm_ctrl(32'h1);  // MERGE_EN: verification runs
      while (env.mpkt.n_verify == v0 && n < 5000) begin
        env.g_core.wait_cycles(10);
        n++;
      end
      if (env.mpkt.n_verify == v0) fail("no verify mPacket on the line after MERGE_EN");
      env.serdes.lp.framer.push(vr_mpacket(8'h19));
      n = 0;
      do begin
        env.g_core.wait_cycles(200);
        env.reg_read(16'h6004, v);
        n++;
      end while (v[6:4] != 3'd3 && n < 50);
      if (v[6:4] != 3'd3 || !v[7])
        fail($sformatf("TXMM_STATUS 0x%08x: SUCCEEDED and PREEMPT_ACTIVE expected", v));
    end
    env.g_core.wait_cycles(300);
    for (int r = 0; r < 2; r++) rx_round($sformatf("verification done, round %0d", r), r);
    // A partner verify mPacket: the gates may run for the respond mPacket, then close again.
    begin
      int     r0 = env.mpkt.n_respond;
      int     n = 0;
      longint e0[vg_pwr_model::NG];
      longint e1[vg_pwr_model::NG];
      edge_counts(e0);
      env.serdes.lp.framer.push(vr_mpacket(8'h07));
      while (env.mpkt.n_respond == r0 && n < 1000) begin
        env.g_core.wait_cycles(10);
        n++;
      end
      if (env.mpkt.n_respond != r0 + 1)
        fail($sformatf("%0d respond mPackets after a partner verify, 1 expected",
                       env.mpkt.n_respond - r0));
      wait_quiet(100_000, 0);
      edge_counts(e1);
      $display("INFO  %s: partner verify: TXMM clock ran %0d edges for the respond mPacket", name,
               e1[vg_pwr_model::G_TXMM] - e0[vg_pwr_model::G_TXMM]);
      env.g_core.wait_cycles(200);
      rx_round("after a partner verify", 1);
    end
    env.serdes.lp.framer.ipg = 12;
    for (int i = 0; i < 4; i++) begin
      send_tx(tx_frame(pick_len(64, max_len)));
      send_rx(rx_frame(pick_len(64, max_len)));
    end
    wait_quiet();
    env.g_core.wait_cycles(300);
    rev_end(1'b1, 1'b1, 1'b0);
  endtask
endclass
