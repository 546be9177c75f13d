// One short received frame and nothing else (pwr_rev_rx1_25g, pwr_rev_rx1_10g,
// sensor_pwr_rev_rx1_10g; amended power page): every gated clock off within 64
// core cycles of idle, where idle is the latest of the power page's activity list, the last
// word of the received frame leaving the rate adapter for the RX MAC, and the host RX beat of
// that frame. The gating monitor (vg_pwr_checker) measures from exactly that moment (its
// activity includes both). PWR_CG_EN all ones at the reset hold; rounds of one 64-octet partner
// frame (random class, DA kind), then an idle time of random length (past the target), then
// PWR_CG_STATUS reads every gate stopped; the next round's frame ends the gap, which the
// monitor judges (METRIC cg_off_cycles_max). Host RX scoreboard against the model.
class vg_pwr_test_rev_rx1 extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    n_rounds = 8;
    void'($value$plusargs("N_ROUNDS=%d", n_rounds));
  endfunction

  virtual task run();
    ts_pct = 0;
    setup();
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    expect_cg_status(vg_pwr_model::CG_ALL, "after enabling the gating");
    for (int r = 0; r < n_rounds; r++) begin
      string when = $sformatf("frame %0d", r);
      int    rx0 = env.rx_mon.frames;
      env.rx_slv.ready_pct = (r % 2) ? 100 : $urandom_range(100, 50);
      send_rx(rx_frame(64));
      wait_quiet(200_000, 0);
      if (env.rx_mon.frames != rx0 + 1)
        fail($sformatf("%s: %0d host RX frames, 1 expected", when, env.rx_mon.frames - rx0));
      // Idle past the target with no stimulus; the status read below is the next activity.
      env.g_core.wait_cycles($urandom_range(400, 100));
      expect_cg_status(vg_pwr_model::CG_ALL, when);
      env.g_core.wait_cycles($urandom_range(200, 100));
    end
    rev_end(1'b1, 1'b1, 1'b0);
  endtask
endclass
