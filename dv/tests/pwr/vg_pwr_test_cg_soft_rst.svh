// pwr_cg_soft_rst_25g, sensor_pwr_cg_soft_rst_10g: the close time of every clock gate after a
// soft reset of an idle port (requirement: on idle, all units except the PCS and the timer are
// clock-gated within 64 cycles). PWR_CG_EN 0x1FF, PWR_CG_HOLD 16, MAC enabled, link up, no
// traffic; every gate first closed. Then, in each of n_rounds rounds (+ROUNDS=<n>) at a random
// time: MAC_CTRL.SOFT_RST written set, held 300 ns, written clear, and PWR_CG_STATUS read back to
// back over APB for 2000 core cycles. The close time of gate g is measured from the end of the
// release write (the clk_host edge at which its PREADY is taken) to the end of the last cycle in
// which g's clock ran (the power probe's gated-clock edges: the last rising edge of the gated
// clock after the release), in core cycles (2560 ps); a gate that did not run after the release
// counts 0. Checked: every gate at most 64 core cycles in every round; every gate reads stopped
// in the last PWR_CG_STATUS read of the round and stays stopped to its end. Printed: per gate
// the worst figure (METRIC pwr_cg_soft_rst_close_<gate>), and the first back-to-back read that
// showed the gate stopped, for comparison (the read figure includes the read's own latency).
class vg_pwr_test_cg_soft_rst extends vg_pwr_test_base;
  int  n_rounds = 4;
  real target = 64.0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    void'($value$plusargs("ROUNDS=%d", n_rounds));
  endfunction

  virtual task run();
    bit [31:0] ctrl = 32'h3 | (32'(s25g) << 4);
    real       worst[9];
    real       worst_rd[9];
    setup();
    set_gating(9'h1ff, 16);
    foreach (worst[g]) begin
      worst[g] = 0.0;
      worst_rd[g] = 0.0;
    end
    for (int r = 0; r < n_rounds; r++) begin
      bit [31:0] v;
      realtime   t_rel;
      realtime   t_rd[9];
      realtime   t_end;
      int        n_rd = 0;
      int        t0;
      // Idle port with every gate closed.
      t0 = 0;
      do begin
        env.reg_read(vg_pwr_model::A_CG_STATUS, v);
        t0++;
      end while (v[8:0] != 0 && t0 < 2000);
      if (v[8:0] != 0) begin
        fail($sformatf("round %0d: gates %s still running before the soft reset", r,
                       vg_pwr_model::mask_names(v[8:0])));
        continue;
      end
      env.g_core.wait_cycles($urandom_range(400, 50));
      #($urandom_range(4000, 1) * 1ps);
      chk.gaps_on = 1'b0;
      // The TX line carries no blocks while the datapath is in reset: the line monitor stops
      // and takes a new block lock after.
      env.line_monitor_stop();
      env.reg_write(16'h0010, ctrl | 32'h100);
      #(300ns);
      env.reg_write(16'h0010, ctrl);
      t_rel = $realtime;
      foreach (t_rd[g]) t_rd[g] = -1.0;
      t_end = t_rel + 2000 * env.g_core.period_ps();
      while ($realtime < t_end) begin
        env.reg_read(vg_pwr_model::A_CG_STATUS, v);
        n_rd++;
        for (int g = 0; g < 9; g++) begin
          if (v[g]) t_rd[g] = -1.0;
          else if (t_rd[g] < 0.0) t_rd[g] = $realtime;
        end
      end
      env.line_monitor_restart();
      chk.gaps_on = 1'b1;
      if (v[8:0] != 0)
        fail($sformatf("round %0d: PWR_CG_STATUS 0x%08x 2000 cycles after the soft reset: %s running",
                       r, v, vg_pwr_model::mask_names(v[8:0])));
      for (int g = 0; g < 9; g++) begin
        realtime te = vg_pwr_probe::vif.last_edge_t[g];
        real     c = (te > t_rel) ? (te - t_rel) / env.g_core.period_ps() : 0.0;
        real     cr = (t_rd[g] >= 0.0) ? (t_rd[g] - t_rel) / env.g_core.period_ps() : -1.0;
        $display("INFO  %s: round %0d: gate %s closed %0.2f core cycles after the release write (first read stopped %0.1f)",
                 name, r, vg_pwr_model::gate_name[g], c, cr);
        if (c > worst[g]) worst[g] = c;
        if (cr > worst_rd[g]) worst_rd[g] = cr;
        if (c > target)
          fail($sformatf("round %0d: gate %s closed %0.2f core cycles after the soft reset release, target at most %0.0f",
                         r, vg_pwr_model::gate_name[g], c, target));
        if (cr < 0.0) fail($sformatf("round %0d: gate %s never read stopped", r,
                                     vg_pwr_model::gate_name[g]));
      end
      $display("INFO  %s: round %0d: %0d PWR_CG_STATUS reads back to back", name, r, n_rd);
      wait_link(300);
    end
    for (int g = 0; g < 9; g++) begin
      vg_report::metric($sformatf("pwr_cg_soft_rst_close_%s", vg_pwr_model::gate_name[g]),
                        worst[g], "cycles");
      vg_report::metric($sformatf("pwr_cg_soft_rst_read_%s", vg_pwr_model::gate_name[g]),
                        worst_rd[g], "cycles");
    end
  endtask
endclass
