// pwr_rev_mm_rst_25g: a datapath soft reset (MAC_CTRL.SOFT_RST) with a verify event pending in
// pwr's merge-event input register (power page, "Clock gating", merge-event input), gateway at
// 25G, PWR_CG_EN all ones. TXMM_CTRL = MERGE_EN and VERIFY_DIS (preemption active, no verify of
// its own). Trials: once TXMM is stopped, a partner verify mPacket (SMD-V, 60 zero octets and
// their mCRC) and, d core cycles after it is queued, SOFT_RST set (held 64 cycles, then
// cleared, link awaited), d stepping by 1 over 0 .. 120 in up to three passes, so that the soft
// reset reaches the block around the cycle in which the RX MAC's verify event enters the
// register (the register holds it until TXMM runs, about two cycles). The window is about two
// cycles wide and its d depends on the phase of clk_core to clk_host at the register write and
// on where the partner's framer starts the mPacket; a step of 1 puts about two trials in it
// per pass, and each pass meets it at other phases. The transfer checker vg_pwr_hs_sva counts
// the datapath resets that begin, or end, with the register set (vg_sva_meas_pkg); its a_mm_*
// properties (capture, held, once, source, bound) check every cycle around them; the sweep
// stops after three such resets. Fails unless a reset met a pending event. Then host TX and
// partner frames pass as the model predicts (line and host RX scoreboards); the gating
// monitor's idle gaps are not judged during the sweep (after a soft reset the statistics
// unit's init sweep keeps STATS running: seen 81 to 92 core cycles from the idle moment to
// its close, above the 64 of the idle target, which a reset is not) nor at the end.
// METRIC pwr_mm_rst_pending_hits (resets that began or ended with an event pending).
class vg_pwr_test_rev_mm_rst extends vg_pwr_test_rev_merge_rx;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 8_000_000;
  endfunction

  virtual task run();
    bit [31:0] v;
    bit [31:0] mac;
    int        hits;
    int        trials = 0;
    ts_pct = 0;
    setup();
    write_txmm_ctrl(32'h3);  // MERGE_EN, VERIFY_DIS
    env.g_core.wait_cycles(50);
    env.reg_read(16'h6004, v);
    if (!v[7]) fail($sformatf("TXMM_STATUS 0x%08x: PREEMPT_ACTIVE expected", v));
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    env.reg_read(16'h0010, mac);
    // The gating monitor does not judge the idle gaps of the sweep: after each soft reset the
    // statistics unit's init sweep keeps STATS running (statistics page, "Reset").
    chk.gaps_on = 1'b0;
    for (int n = 0; n < 3 * 121; n++) begin
      int d = n % 121;
      hits = vg_sva_meas_pkg::pwr_mm_rst_hits;
      wait_closed(9'h1 << vg_pwr_model::G_TXMM, 2000, $sformatf("before trial d %0d", d));
      env.serdes.lp.framer.push(vr_mpacket(8'h07));
      env.g_core.wait_cycles(d);
      env.line_monitor_stop();
      env.reg_write(16'h0010, mac | 32'h100);  // SOFT_RST
      env.g_core.wait_cycles(64);
      env.reg_write(16'h0010, mac);
      env.g_core.wait_cycles(64);
      env.line_monitor_restart();
      wait_link(300);
      trials++;
      env.g_core.wait_cycles(500);
      if (vg_sva_meas_pkg::pwr_mm_rst_hits != hits)
        $display(
            "INFO  %s: pass %0d, d %0d: soft reset with a merge event pending", name, n / 121, d
        );
      if (vg_sva_meas_pkg::pwr_mm_rst_hits >= 3) break;
    end
    $display("INFO  %s: %0d soft resets, %0d began or ended with a merge event pending", name,
             trials, vg_sva_meas_pkg::pwr_mm_rst_hits);
    vg_report::metric("pwr_mm_rst_pending_hits", real'(vg_sva_meas_pkg::pwr_mm_rst_hits), "resets");
    if (vg_sva_meas_pkg::pwr_mm_rst_hits == 0)
      fail("no soft reset met a pending merge event: the case was not reached");
    env.g_core.wait_cycles(2000);
    chk.gaps_on = 1'b1;
    env.serdes.lp.framer.ipg = 12;
    for (int i = 0; i < 4; i++) begin
      send_tx(tx_frame(pick_len(64, max_len)));
      send_rx(rx_frame(pick_len(64, max_len)));
    end
    wait_quiet();
    env.g_core.wait_cycles(300);
    rev_end(1'b0, 1'b0, 1'b0);
  endtask
endclass
