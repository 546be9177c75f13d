// Link fault (pwr_rev_fault_25g; amended power page): the partner sends local
// fault ordered sets, or is silent (no block lock, local fault); the MAC sends remote fault.
// PWR_CG_EN all ones at the reset hold. Per fault kind: the fault is seen (RA_STATUS fault state
// local); from the end of the last register access, every gated clock has its last edge within
// 64 core cycles (the test's own measurement, vg_pwr_test_rev_base::own_off_check: the gating
// monitor counts every word that is not idle leaving the rate adapter as activity, and the
// fault ordered sets are such words); then for 1000 core cycles the TX line carries remote-fault
// ordered sets in every 100-cycle window (line monitor) while TXFR stays closed and no frame
// starts; a quiesce request is accepted within the bound (quiesced with nothing moving) and
// released; the link comes back (LINK_STATUS) and host TX and partner frames pass as the model
// predicts. Before and after the faults, idle gaps are judged by the gating monitor (METRIC
// cg_off_cycles_max); the figure of the fault phases is METRIC cg_off_fault_cycles_max.
class vg_pwr_test_rev_fault extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  task traffic(int n);
    for (int i = 0; i < n; i++) begin
      send_tx(tx_frame(pick_len(64, max_len)));
      send_rx(rx_frame(pick_len(64, max_len)));
    end
    wait_quiet();
    env.g_core.wait_cycles($urandom_range(300, 150));
    expect_cg_status(vg_pwr_model::CG_ALL, "after traffic");
  endtask

  task fault_phase(bit silent);
    string     when = silent ? "partner silent" : "partner local fault";
    bit [31:0] v;
    longint    t_idle;
    longint    rf0;
    int        fr0;
    bit        txfr_ran = 1'b0;
    int        n = 0;
    if (silent) env.serdes.set_mode(vg_serdes::SILENT);
    else env.serdes.lp.framer.send_lf = 1'b1;
    // Fault seen: RA_STATUS [1:0] local (1).
    do begin
      env.g_core.wait_cycles(200);
      env.reg_read(16'h3004, v);
      n++;
    end while (v[1:0] != 2'd1 && n < 100);
    if (v[1:0] != 2'd1) begin
      fail($sformatf("%s: RA_STATUS 0x%08x, local fault expected", when, v));
      return;
    end
    settle_idle(t_idle);
    own_off_check(vg_pwr_model::CG_ALL, t_idle, 300, when);
    // Remote fault on the line while TXFR is closed.
    fr0 = env.line_mon.dfr.frames;
    for (int w = 0; w < 10; w++) begin
      rf0 = env.line_mon.dfr.rf_words;
      for (int i = 0; i < 100; i++) begin
        env.g_core.wait_cycles(1);
        txfr_ran |= chk.running()[vg_pwr_model::G_TXFR];
      end
      if (env.line_mon.dfr.rf_words == rf0)
        fail($sformatf("%s: no remote-fault ordered set on the line in window %0d", when, w));
    end
    if (txfr_ran) fail($sformatf("%s: TXFR clock ran while the line carried remote fault", when));
    if (env.line_mon.dfr.frames != fr0) fail($sformatf("%s: frames on the line in fault", when));
    $display("INFO  %s: %s: %0d remote-fault ordered sets seen on the line so far", name, when,
             env.line_mon.dfr.rf_words);
    expect_accept(when, 300);
    release_req(when);
    // The link comes back.
    if (silent) env.serdes.set_mode(vg_serdes::PARTNER);
    else env.serdes.lp.framer.send_lf = 1'b0;
    wait_link(300);
    env.g_core.wait_cycles(200);
    traffic(4);
  endtask

  virtual task run();
    setup();
    check_bound();
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    traffic(4);
    fault_phase(1'b0);
    fault_phase(1'b1);
    traffic(4);
    if (own_checks > 0) vg_report::metric("cg_off_fault_cycles_max", own_off_max, "core cycles");
    rev_end(1'b1, 1'b1, 1'b1);
  endtask
endclass
