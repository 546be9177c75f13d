// fc_grant_ret_25g: grants around the return of frames paused at their start (interface page,
// "txq and tsel": tsel raises a grant only for a non-empty queue and only while txq_X_busy is
// low; TX MAC merge page, "Pause at the frame start": a frame of a paused class is returned
// to its queue). Gateway at 25G, link partner, RXM_CTRL FC_EN and PFC_MODE. Every class kept
// backlogged with host frames of 64 to 204 octets with FCS (60 to 200 without), under the
// paused-class rule of the TX buffer (as fc_rx_pfc_25g). The partner sends, one a microsecond,
// PFC frames pausing classes 0x55 or 0xF0 (at random) for 20 quanta:
// phase 1, 100 us, clock gating off;
// phase 2, 100 us, clock gating on as the driver's initialization sets it (PWR_CG_EN every
// gate, PWR_CG_HOLD 0x10), with a second stream of PFC frames pausing every class for 1 to 40
// quanta, one every 100 to 1500 ns.
// Then quanta 0 on every class and the traffic drains. Checks: the interface checker of the
// grants (vg_if_tsel_grant_sva, bound in every build: a_exp_not_busy, a_pre_not_busy and the
// rest) and every other bound checker stay silent; every host frame on the line as the
// reference model predicts (line scoreboard, per-class order); the pause checker's reaction
// and resume rules; the PFC receive counters against the frames sent.
class vg_fc_test_grant_ret extends vg_fc_test_rx_pause;
  function new(vg_env env, string name);
    super.new(env, name, 1'b1, 1'b1);
    watchdog_cycles = 4_000_000;
  endfunction

  task host_feed();
    bit [7:0] mask = 8'((1 << env.num_classes) - 1);
    while (tx_running) begin
      if (env.tx_drv.req.num() < 8) host_frames_fit(1, mask, 204, 64);
      else env.g_host.wait_cycles(20);
    end
  endtask

  function void pfc_out(bit [7:0] vec, int quanta);
    bit [15:0] q[8];
    foreach (q[c]) q[c] = vec[c] ? 16'(quanta) : 16'd0;
    for (int c = 0; c < 8; c++) if (vec[c]) n_pfc_sent[c]++;
    void'(partner_pfc(vec, q));
  endfunction

  // 0x55 or 0xF0 for 20 quanta, one a microsecond, for t.
  task pattern_1us(realtime t);
    realtime t_end = $realtime + t;
    while ($realtime < t_end) begin
      pfc_out($urandom_range(1) ? 8'h55 : 8'hf0, 20);
      #(1us);
    end
  endtask

  // Every class for 1 to 40 quanta, one every 100 to 1500 ns, for t.
  task pattern_all(realtime t);
    realtime t_end = $realtime + t;
    while ($realtime < t_end) begin
      #(real'($urandom_range(1500, 100)) * 1ns);
      pfc_out(8'hff, $urandom_range(40, 1));
    end
  endtask

  virtual task run();
    fc_bring_up(s25g);
    env.sb_line.prio_check = 1'b0;
    env.sb_rx.allow_skip = 1'b0;
    env.tx_drv.gap_pct = 0;
    env.rx_slv.ready_pct = 100;
    fc_config_rx(1'b1);
    fc_txq_rule(tx_pages / env.num_classes);
    tx_running = 1'b1;
    fork
      host_feed();
    join_none
    #(5us);
    idle_check = 1'b1;
    pattern_1us(100us);
    env.reg_write(16'h0044, 32'h10);   // PWR_CG_HOLD
    env.reg_write(16'h0040, 32'h1ff);  // PWR_CG_EN: every gate
    fork
      pattern_1us(100us);
      pattern_all(100us);
    join
    partner_idle();
    release_all();
    tx_running = 1'b0;
    tx_drain(2_000_000);
    idle_check = 1'b0;
    drain(20000);
    if (env.sb_line.report() != 0) fail("line scoreboard");
    report_sb("grant_ret");
    $display("INFO  %s: %0d data frames on the TX line, %0d PFC frames from the partner", name,
             tx_data_frames, n_pfc_frames());
    pc.report("grant_ret_25g");
    check_fc_rx_counters();
  endtask
endclass
