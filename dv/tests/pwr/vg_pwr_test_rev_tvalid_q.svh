// A host holding TVALID of a new frame while QUIESCED (pwr_rev_tvalid_q_25g; amended power
// page: host TVALID is no wake while the ingress stop holds). PWR_CG_EN all ones
// at the reset hold. Rounds: quiesce accepted within the bound (METRIC
// quiesce_accept_cycles_max); after a random time the host presents a frame (random length,
// class) and holds TVALID; for a random 400 to 1200 core cycles TREADY must stay low and no beat
// be taken (sampled at every clk_host edge), every gated clock must stay closed, TXQ_HOST
// included (power probe, every core cycle), wake stays low and accept stays high. Then the
// request falls: the frame is taken and sent, and the line scoreboard matches it against the
// model.
class vg_pwr_test_rev_tvalid_q extends vg_pwr_test_rev_base;
  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
  endfunction

  virtual task run();
    virtual vg_axis_if vif = env.tx_drv.vif;
    ts_pct = 0;
    setup();
    check_bound();
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    for (int r = 0; r < n_rounds; r++) begin
      string    when = $sformatf("round %0d", r);
      bit [8:0] ran = '0;
      bit       rdy = 1'b0;
      bit       woke = 1'b0;
      bit       acc_fell = 1'b0;
      bit       watching = 1'b1;
      int       ln0 = env.line_mon.dfr.frames;
      int       span = $urandom_range(1200, 400);
      env.g_core.wait_cycles($urandom_range(300, 100));
      expect_accept(when, 0);
      env.g_host.wait_cycles($urandom_range(100));
      send_tx(tx_frame(pick_len(64, max_len)));
      while (vif.tvalid !== 1'b1) env.g_host.wait_cycles(1);
      fork
        while (watching) begin
          @(posedge vif.clk);
          if (vif.tready === 1'b1) rdy = 1'b1;
        end
      join_none
      for (int i = 0; i < span; i++) begin
        env.g_core.wait_cycles(1);
        ran |= chk.running();
        if (env.misc.wake === 1'b1) woke = 1'b1;
        if (env.misc.quiesce_accept !== 1'b1) acc_fell = 1'b1;
      end
      watching = 1'b0;
      if (vif.tvalid !== 1'b1) fail($sformatf("%s: host TVALID not held (bench)", when));
      if (rdy) fail($sformatf("%s: TREADY high while quiesced", when));
      if (ran != 0)
        fail($sformatf("%s: gated clocks ran while quiesced with host TVALID high: %s", when,
                       vg_pwr_model::mask_names(ran)));
      if (woke) fail($sformatf("%s: wake rose on host TVALID while quiesced", when));
      if (acc_fell) fail($sformatf("%s: quiesce_accept fell while the request is high", when));
      release_req(when);
      wait_quiet();
      if (env.line_mon.dfr.frames != ln0 + 1)
        fail($sformatf("%s: %0d frames on the line after the request fell, 1 expected", when,
                       env.line_mon.dfr.frames - ln0));
    end
    rev_end(1'b1, 1'b1, 1'b1);
  endtask
endclass
