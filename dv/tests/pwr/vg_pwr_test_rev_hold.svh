// TXMM_CTRL.HOLD set by software does not keep a gate open (pwr_rev_hold_25g; amended power
// page: with the reset hold every gated clock is off within 64 core cycles of
// idle, and a quiesce request is accepted within the bound). TXMM_CTRL = MERGE_EN, VERIFY_DIS
// and HOLD: preemption active (TXMM_STATUS.PREEMPT_ACTIVE) and the hold active
// (HOLD_ACTIVE), checked on the register page's status bits. PWR_CG_EN all ones at the reset
// hold. Rounds: partner frames of random length, then idle for a random time; every gated
// clock off within 64 core cycles of idle (gating monitor, METRIC cg_off_cycles_max); in half
// the rounds a quiesce request after the idle: accept within one maximum frame time plus 100
// core cycles (METRIC quiesce_accept_cycles_max), quiesced with nothing moving, released. No
// host TX frame is sent while HOLD is set (a preemptable frame would wait for the release);
// after HOLD is cleared host TX and partner frames pass as the model predicts.
class vg_pwr_test_rev_hold extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  virtual task run();
    bit [31:0] v;
    ts_pct = 0;
    setup();
    check_bound();
    write_txmm_ctrl(32'h7);  // MERGE_EN, VERIFY_DIS, HOLD
    env.g_core.wait_cycles(50);
    env.reg_read(16'h6004, v);  // TXMM_STATUS
    if (!v[7] || !v[8])
      fail($sformatf("TXMM_STATUS 0x%08x: PREEMPT_ACTIVE and HOLD_ACTIVE expected", v));
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    expect_cg_status(vg_pwr_model::CG_ALL, "HOLD set, after enabling the gating");
    for (int r = 0; r < n_rounds; r++) begin
      string when = $sformatf("HOLD set, round %0d", r);
      int    n = $urandom_range(6, 1);
      for (int i = 0; i < n; i++) send_rx(rx_frame(pick_len(64, max_len)));
      wait_quiet();
      env.g_core.wait_cycles($urandom_range(300, 120));
      expect_cg_status(vg_pwr_model::CG_ALL, when);
      if (r % 2 == 1) begin
        env.g_core.wait_cycles($urandom_range(200, 80));
        expect_accept(when, $urandom_range(400, 100));
        release_req(when);
      end
      env.g_core.wait_cycles($urandom_range(200, 50));
    end
    write_txmm_ctrl(32'h3);  // HOLD cleared
    env.reg_read(16'h6004, v);
    if (v[8]) fail($sformatf("TXMM_STATUS 0x%08x: HOLD_ACTIVE after HOLD cleared", v));
    for (int i = 0; i < 6; i++) begin
      send_tx(tx_frame(pick_len(64, max_len)));
      send_rx(rx_frame(pick_len(64, max_len)));
    end
    wait_quiet();
    env.g_core.wait_cycles(300);
    rev_end(1'b1, 1'b1, 1'b1);
  endtask
endclass
