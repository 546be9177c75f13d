// Clock-gating tests (doc/testplan.rst, "Power"), one class with four modes:
// - IDLE (pwr_gate_idle_25g, sensor_pwr_gate_idle_10g): PWR_CG_EN all ones at the reset hold
//   (PWR_CG_HOLD read back as 16); bursts of host TX frames (two-step timestamp requests among
//   them) and partner RX frames at once, idle gaps between them. After each burst: every gated
//   clock stops within 64 core cycles of idle (gating monitor, METRIC cg_off_cycles_max),
//   PWR_CG_STATUS reads every gate stopped with its idle flag, and a write-then-read of every
//   gated window while its gate is stopped completes with the data written. Line and host RX
//   scoreboards, one completion per two-step frame.
// - RANDOM (pwr_gate_random_25g): rounds of a random PWR_CG_EN mask and PWR_CG_HOLD, random
//   traffic mixes, register accesses to random windows at random times and random idle gaps;
//   enabled gates stop within four chained holds unless a wake term holds them open
//   (the enable of a disabled gate, vg_pwr_model::closable), disabled gates never stop; model
//   match throughout.
// - WAKE_RX (pwr_wake_rx_25g, pwr_wake_rx_10g): after a long idle with the RX MAC stopped, a
//   burst of back-to-back partner frames at line rate (minimum IPG, shortest and longest
//   frames, /S/ on lane 0 and 4): every frame reaches the host intact, the first included.
// - DFT (pwr_dft_25g): dft_cg_test_en high from power-on with PWR_CG_EN all ones and hold 0:
//   every gated clock runs through traffic and idle, PWR_CG_STATUS reads all running; after
//   dft_cg_test_en falls the gates stop on idle.
class vg_pwr_test_gate extends vg_pwr_test_base;
  typedef enum int {
    IDLE,
    RANDOM,
    WAKE_RX,
    DFT
  } mode_e;
  mode_e mode;
  int    n_rounds = 6;

  function new(string name, vg_env env, bit s25g, mode_e mode);
    super.new(name, env, s25g);
    this.mode = mode;
    void'($value$plusargs("N_ROUNDS=%d", n_rounds));
  endfunction

  // One burst of n host TX and m partner RX frames at once, then drained.
  task burst(int n, int m);
    feed_tx_on = 1'b0;
    feed_rx_on = 1'b0;
    fork
      for (int i = 0; i < n; i++) begin
        while (env.tx_drv.req.num() > 1) env.g_host.wait_cycles(1);
        send_tx(tx_frame(pick_len(tx_min, tx_max)));
      end
      for (int i = 0; i < m; i++) begin
        while (env.serdes.lp.framer.q.size() > 1) env.g_rxp.wait_cycles(1);
        send_rx(rx_frame(pick_len(rx_min, rx_max)));
      end
    join
    wait_quiet();
  endtask

  task run_idle();
    bit [31:0] v;
    env.reg_read(vg_pwr_model::A_CG_HOLD, v);
    if (v[7:0] != vg_pwr_model::HOLD_RESET)
      fail($sformatf("PWR_CG_HOLD reads %0d, reset value %0d", v[7:0], vg_pwr_model::HOLD_RESET));
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    expect_cg_status(vg_pwr_model::CG_ALL, "after enabling the gating");
    for (int r = 0; r < n_rounds; r++) begin
      string when = $sformatf("burst %0d", r);
      env.tx_drv.gap_pct = (r % 2) ? 10 : 0;
      env.rx_slv.ready_pct = (r % 3 == 2) ? 70 : 100;
      burst($urandom_range(12, 4), $urandom_range(12, 4));
      env.g_core.wait_cycles($urandom_range(400, 150));
      expect_cg_status(vg_pwr_model::CG_ALL, when);
      env.g_core.wait_cycles(150);
      closed_window_accesses(when);
      env.g_core.wait_cycles($urandom_range(300, 100));
    end
  endtask

  task run_random();
    for (int r = 0; r < n_rounds * 2; r++) begin
      bit [8:0] m = 9'($urandom);
      int       hold = $urandom_range(40);
      int       n = $urandom_range(10, 1);
      if (r == 0) m = vg_pwr_model::CG_ALL;
      set_gating(m, hold);
      // The specification gives the 64-cycle target for the reset hold only. Here each gate
      // must stop within the deepest chain of wake terms on the power page (TXMM, TSEL,
      // TXQ_CORE, STATS: four holds in a row), each hold counted at 2 core cycles per hold
      // cycle (a host-domain gate's clock is 1.6 core cycles), plus 16; never below the target.
      chk.off_limit = 4 * (hold + 1) * 2 + 16;
      if (chk.off_limit < vg_pwr_model::CG_OFF_TARGET) chk.off_limit = vg_pwr_model::CG_OFF_TARGET;
      $display("INFO  round %0d: PWR_CG_EN %s (stopping: %s), hold %0d, limit %0d", r,
               vg_pwr_model::mask_names(m), vg_pwr_model::mask_names(chk.expect_mask), hold,
               chk.off_limit);
      tx_min = $urandom_range(1) ? 64 : 200;
      tx_max = $urandom_range(1) ? 1518 : 300;
      tx_gap_max = $urandom_range(1) ? 0 : 200;
      rx_gap_max = $urandom_range(1) ? 0 : 300;
      env.rx_slv.ready_pct = $urandom_range(100, 50);
      env.tx_drv.gap_pct = $urandom_range(20);
      feed_tx_on = $urandom_range(3) != 0;
      feed_rx_on = $urandom_range(3) != 0;
      for (int k = 0; k < n; k++) begin
        int        w = $urandom_range(6);
        int        ws[7] = '{4, 5, 6, 7, 8, 9, 11};
        bit [15:0] a;
        bit [31:0] mk;
        bit [31:0] d = $urandom;
        bit [31:0] v;
        env.g_core.wait_cycles($urandom_range(600, 10));
        vg_pwr_model::window_scratch(ws[w], a, mk);
        d = vg_pwr_model::scratch_value(ws[w], d);
        env.reg_write(a, d);
        env.reg_read(a, v);
        if ((v & mk) != d)
          fail($sformatf("round %0d: window 0x%0x read 0x%04x = 0x%08x, wrote 0x%08x", r, ws[w],
                         a, v, d));
      end
      stop_feeders();
      wait_quiet();
      env.g_core.wait_cycles($urandom_range(500, 20));
    end
    chk.off_limit = vg_pwr_model::CG_OFF_TARGET;
    tx_min = 64;
    tx_max = 1518;
  endtask

  task run_wake_rx();
    set_gating(vg_pwr_model::CG_ALL);
    env.rx_slv.ready_pct = 100;
    for (int r = 0; r < n_rounds; r++) begin
      int n = $urandom_range(24, 8);
      int rx0 = env.rx_mon.frames;
      env.g_core.wait_cycles($urandom_range(6000, 2000));
      if (chk.running()[vg_pwr_model::G_RXMAC])
        fail($sformatf("round %0d: RX MAC clock running after a long idle", r));
      expect_cg_status(vg_pwr_model::CG_ALL, $sformatf("round %0d, before the burst", r));
      // Queued before the first /S/ so that the burst runs at the minimum IPG.
      for (int i = 0; i < n; i++) begin
        int sz = (i % 3 == 0) ? 64 : (i % 3 == 1) ? $urandom_range(200, 65) : 1518;
        vg_frame f = rx_frame((i == 0) ? ((r % 2) ? 64 : 1518) : sz);
        if (i == 0) env.serdes.lp.framer.ipg = 12;
        send_rx(f);
      end
      wait_quiet();
      if (env.rx_mon.frames - rx0 != n)
        fail($sformatf("round %0d: %0d of %0d frames reached the host", r,
                       env.rx_mon.frames - rx0, n));
      if (env.sb_rx.report(1'b0) != 0) fail($sformatf("round %0d: host RX scoreboard", r));
    end
  endtask

  task run_dft();
    set_gating(vg_pwr_model::CG_ALL, 0);
    chk.settle_until = 0;
    chk.gaps_on = 1'b0;
    for (int r = 0; r < n_rounds; r++) begin
      bit [31:0] v;
      burst($urandom_range(6, 2), $urandom_range(6, 2));
      env.g_core.wait_cycles($urandom_range(400, 200));
      env.reg_read(vg_pwr_model::A_CG_STATUS, v);
      if (v[8:0] != vg_pwr_model::CG_ALL)
        fail($sformatf("round %0d: PWR_CG_STATUS 0x%08x with dft_cg_test_en high", r, v));
      closed_window_accesses_open(r);
    end
    // dft_cg_test_en falls: the gates stop on idle. It is a static DFT level (power page,
    // "Clock gating"): it changes here with both host streams idle and just after a rising
    // edge of clk_host, as a host-side register would drive it. It reaches s_axis_tx_tready
    // combinationally (pwr_run of TXQ_HOST, with the TXQ_HOST enable low on idle), so a change
    // between clk_host edges would move TREADY between edges (the edge checker fires).
    begin
      int n = 0;
      do begin
        @(posedge env.g_host.vif.clk);
        n++;
      end while ((env.tx_drv.vif.tvalid !== 1'b0 || env.rx_slv.vif.tvalid !== 1'b0 ||
                  env.cpl_slv.vif.tvalid !== 1'b0) && n < 10000);
      if (n >= 10000) fail("host streams not idle before dft_cg_test_en falls");
      env.misc.dft_cg_test_en <= 1'b0;
    end
    chk.set_mask(vg_pwr_model::CG_ALL, 50, vg_pwr_model::CG_ALL);
    chk.close_gap_now();
    chk.gaps_on = 1'b1;
    env.g_core.wait_cycles(400);
    expect_cg_status(vg_pwr_model::CG_ALL, "after dft_cg_test_en fell");
    burst(4, 4);
    env.g_core.wait_cycles(300);
    expect_cg_status(vg_pwr_model::CG_ALL, "after dft_cg_test_en fell, after a burst");
  endtask

  // Register accesses with every gate forced open: each completes with the data written.
  task closed_window_accesses_open(int r);
    int ws[7] = '{4, 5, 6, 7, 8, 9, 11};
    foreach (ws[i]) begin
      bit [15:0] a;
      bit [31:0] m;
      bit [31:0] d = $urandom;
      bit [31:0] v;
      vg_pwr_model::window_scratch(ws[i], a, m);
      d = vg_pwr_model::scratch_value(ws[i], d);
      env.reg_write(a, d);
      env.reg_read(a, v);
      if ((v & m) != d)
        fail($sformatf("round %0d: window 0x%0x read 0x%08x, wrote 0x%08x", r, ws[i], v, d));
    end
  endtask

  virtual task run();
    if (mode == DFT) env.misc.dft_cg_test_en = 1'b1;
    if (mode == WAKE_RX) ts_pct = 0;
    setup();
    case (mode)
      IDLE: run_idle();
      RANDOM: run_random();
      WAKE_RX: run_wake_rx();
      default: run_dft();
    endcase
    final_checks(1'b1, mode == IDLE);
  endtask
endclass
