// Flow control and quiesce by TXFR_FC_CTRL.AUTO_EN (pwr_rev_fc_25g; amended power page). Class 0 is brought above its XOFF threshold (RXC_XOFF[0] = RXC_XON[0] = 1 page,
// host RX held with TREADY low, eight maximum frames of class 0 buffered; RXC_FC_STATUS[0] read
// 1):
// - AUTO_EN clear: the class neither keeps TXFR open nor denies a quiesce with FC_ACTIVE. From
//   the end of the last register access every gate but RXCLS_CORE, RXCLS_HOST (which hold the
//   frames for the host: the power page's held frame, not late) and STATS (woken by the
//   RXCLS_CORE enable) has its last edge within 64 core cycles (own measurement), TXFR among
//   them; the gating monitor does not judge those three gates in this phase. Then a quiesce
//   request: the first held frame is already presented (TVALID high, TREADY low), which
//   AXI4-Stream does not let the block withdraw, and "a frame being delivered finishes"
//   (power page, "Quiesce", DRAIN), so the drain cannot reach a frame boundary while the host
//   holds TREADY low: deny with reason BOUND only (no FC_ACTIVE, since AUTO_EN is clear), not
//   before the bound less 8 cycles, with TXFR still closed at the deny. The frames reach the
//   host as the model predicts after the request falls and TREADY returns.
// - AUTO_EN set (PAUSE mode): the existing rules hold, deny with FC_ACTIVE only, and TXFR may
//   stay open for the refresh (not judged by the gating monitor in this phase). The PAUSE
//   frames that TXFR sends are not modelled by the line scoreboard: the line and host RX
//   scoreboards are off in this phase, the partner frames are not predicted, and the host RX
//   frame count is checked instead (all eight delivered after TREADY returns).
class vg_pwr_test_rev_fc extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  task fill_class0(bit predict, string when);
    bit [31:0] v;
    env.reg_write(16'h9080, 32'h1);  // RXC_XOFF[0] = 1 page
    env.reg_write(16'h90a0, 32'h1);  // RXC_XON[0] = 1 page
    env.rx_slv.ready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      vg_frame f = rx_frame(max_len, 0);
      if (predict) send_rx(f);
      else env.serdes.lp.framer.push(f);
    end
    while (!env.serdes.lp.framer.idle()) env.g_core.wait_cycles(10);
    env.g_core.wait_cycles(400);
    env.reg_read(16'h90c0, v);  // RXC_FC_STATUS
    if (!v[0]) fail($sformatf("%s: RXC_FC_STATUS 0x%08x: class 0 not above XOFF", when, v));
  endtask

  task thresholds_back();
    env.reg_write(16'h9080, 32'hffff);
    env.reg_write(16'h90a0, 32'h0);
  endtask

  virtual task run();
    longint t_idle;
    bit [8:0] m = vg_pwr_model::CG_ALL & ~(9'h1 << vg_pwr_model::G_RXCLS_CORE) &
        ~(9'h1 << vg_pwr_model::G_RXCLS_HOST) & ~(9'h1 << vg_pwr_model::G_STATS);
    int rx0;
    ts_pct = 0;
    setup();
    check_bound();
    set_gating(vg_pwr_model::CG_ALL);
    env.reg_write(16'h7004, 32'h0);  // TXFR_FC_CTRL: AUTO_EN clear
    env.g_core.wait_cycles(300);
    // AUTO_EN clear; the held frames keep the RXCLS gates and STATS out of the monitor's gaps.
    chk.set_mask(m, 0, vg_pwr_model::CG_ALL);
    fill_class0(1'b1, "AUTO_EN clear");
    settle_idle(t_idle);
    own_off_check(m, t_idle, 300, "AUTO_EN clear, class above XOFF");
    if (chk.running()[vg_pwr_model::G_TXFR])
      fail("AUTO_EN clear, class above XOFF: TXFR open");
    expect_deny("AUTO_EN clear, class above XOFF, held frame presented", vg_pwr_model::R_BOUND,
                int'(bound) - 8);
    if (chk.running()[vg_pwr_model::G_TXFR])
      fail("AUTO_EN clear, class above XOFF: TXFR open at the deny");
    release_req("AUTO_EN clear, class above XOFF");
    env.rx_slv.ready_pct = 100;
    wait_quiet();
    thresholds_back();
    env.g_core.wait_cycles(200);
    chk.set_mask(vg_pwr_model::CG_ALL, 200, vg_pwr_model::CG_ALL);
    // AUTO_EN set (the monitor again leaves out the gates that hold frames).
    env.reg_write(16'h7004, 32'h2);  // TXFR_FC_CTRL: AUTO_EN, PAUSE mode
    env.line_sb_off = 1'b1;
    rx0 = env.rx_mon.frames;
    // With AUTO_EN set the flow-control term keeps TXFR (and so STATS) open while a class is
    // above XOFF (power page, TXFR wake terms: refresh): not judged in this phase.
    chk.set_mask(m & ~(9'h1 << vg_pwr_model::G_TXFR), 0, vg_pwr_model::CG_ALL);
    fill_class0(1'b0, "AUTO_EN set");
    expect_deny("AUTO_EN set, class above XOFF", vg_pwr_model::R_FC_ACTIVE);
    release_req("AUTO_EN set, class above XOFF");
    env.rx_slv.ready_pct = 100;
    begin
      int n = 0;
      while (env.rx_mon.frames - rx0 < 8 && n < 20000) begin
        env.g_core.wait_cycles(10);
        n++;
      end
    end
    if (env.rx_mon.frames - rx0 != 8)
      fail($sformatf("AUTO_EN set: %0d of 8 frames reached the host", env.rx_mon.frames - rx0));
    thresholds_back();
    env.g_core.wait_cycles(2000);
    while (env.line_mon.dfr.state != 0) env.g_core.wait_cycles(1);
    env.reg_write(16'h7004, 32'h0);
    env.g_core.wait_cycles(200);
    env.line_sb_off = 1'b0;
    chk.set_mask(vg_pwr_model::CG_ALL, 200, vg_pwr_model::CG_ALL);
    // Traffic both ways after the phases.
    for (int i = 0; i < 4; i++) begin
      send_tx(tx_frame(pick_len(64, max_len)));
      send_rx(rx_frame(pick_len(64, max_len)));
    end
    wait_quiet();
    env.g_core.wait_cycles(300);
    if (own_checks > 0) vg_report::metric("cg_off_fc_cycles_max", own_off_max, "core cycles");
    rev_end(1'b1, 1'b1, 1'b0);
  endtask
endclass
