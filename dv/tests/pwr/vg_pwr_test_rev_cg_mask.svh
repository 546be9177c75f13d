// PWR_CG_EN with the RXCLS_HOST bit 0 and every other bit 1 (pwr_rev_cg_mask_25g; amended
// power page): RXCLS_HOST runs, and RXCLS_CORE still closes within 64 core
// cycles of idle (it follows RXCLS_HOST's idle flag, not its enable). The gating monitor expects
// every gate but RXCLS_HOST to stop within the target (its model of closable gates, which keeps
// RXCLS_CORE open in this case, is replaced by that expectation) and RXCLS_HOST never to stop.
// Rounds of host TX and partner frames (host RX with random back-pressure), idle gaps of random
// length judged by the monitor (METRIC cg_off_cycles_max); PWR_CG_STATUS reads every gate but
// RXCLS_HOST stopped with its idle flag, and RXCLS_HOST running. Scoreboards against the model.
class vg_pwr_test_rev_cg_mask extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  virtual task run();
    bit [8:0] en = vg_pwr_model::CG_ALL & ~(9'h1 << vg_pwr_model::G_RXCLS_HOST);
    setup();
    set_gating(en);
    chk.set_mask(en, 200, en);
    env.g_core.wait_cycles(300);
    for (int r = 0; r < n_rounds; r++) begin
      string     when = $sformatf("round %0d", r);
      bit [31:0] v;
      int        n = $urandom_range(8, 2);
      env.rx_slv.ready_pct = (r % 2) ? 100 : $urandom_range(100, 60);
      for (int i = 0; i < n; i++) begin
        if ($urandom_range(1)) send_tx(tx_frame(pick_len(64, max_len)));
        send_rx(rx_frame(pick_len(64, max_len)));
      end
      wait_quiet();
      env.g_core.wait_cycles($urandom_range(400, 150));
      expect_cg_status(en, when);
      env.reg_read(vg_pwr_model::A_CG_STATUS, v);
      if (!v[vg_pwr_model::G_RXCLS_HOST])
        fail($sformatf("%s: PWR_CG_STATUS 0x%08x: RXCLS_HOST stopped with its bit clear", when, v));
      env.g_core.wait_cycles($urandom_range(300, 100));
    end
    rev_end(1'b1, 1'b1, 1'b0);
  endtask
endclass
