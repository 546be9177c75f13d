// psfp_reset_25g, psfp_sensor_reset_10g: resets under traffic with stream filtering in use,
// link partner at the configuration's speed. Tables: streams to filters with a maximum SDU
// size and blocking, a meter with MarkAllFramesRedEnable, gates in their admin states.
// Traffic blocks a filter and marks the meter red; then MAC_CTRL.SOFT_RST in the middle of
// back-to-back traffic (frames around the reset are not checked). After the soft reset
// (unit page, register map): the tables and PSFP_CTRL are kept (read back), the blocked and
// MarkAllFramesRed states are clear, the per-filter counters read zero (the statistics unit's
// datapath reset); the meter is written again (its buckets restart empty after a datapath
// reset) and traffic is checked against the model with the kept tables. Then the external
// resets under traffic: PSFP_CTRL and the tables are back at their reset values (every frame
// passes unchanged, no counter moves); the tables are written again and traffic is checked.
class vg_psfp_test_reset extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_aa_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_07;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 60_000_000;
  endfunction

  function vg_frame fr(int i, int size);
    return stream_frame(size, DA0 + 48'(i), SA0, 1'b1, 12'(700 + i), 3'($urandom), 1'($urandom));
  endfunction

  task tables();
    for (int i = 0; i < 3; i++)
      write_stream(i);
    pr.write_filter(0, 1'b1, 1'b0, 0, 1'b1, 0, -1, 0, 1'b1, 0, 1'b0);
    pr.write_filter(1, 1'b1, 1'b0, 1, 1'b1, 0, -1, 1000, 1'b0, 0, 1'b1);
    pr.write_filter(2, 1'b1, 1'b0, 2, 1'b1, 0, -1, 0, 1'b0, 0, 1'b0);
    pr.write_meter(0, 64'd2_000_000_000, 3_000, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  task write_stream(int i);
    pr.write_sid(i, 1'b1, vg_psfp_model::SID_NULL, DA0 + 48'(i), vg_psfp_model::TAG_TAGGED,
                 12'(700 + i), i);
  endtask

  task traffic(int n);
    for (int k = 0; k < n; k++) begin
      send_frame(fr($urandom_range(2), $urandom_range(1518, 64)));
      throttle(8);
    end
  endtask

  // Traffic with a reset in its middle; the frames on the line then are not checked. hard: the
  // external resets, else MAC_CTRL.SOFT_RST.
  task reset_under_traffic(bit hard);
    bit s25 = s25g;
    predict_on = 1'b0;
    env.discard = 1'b1;
    fork
      traffic(40);
    join_none
    env.g_core.wait_cycles($urandom_range(3000, 800));
    env.line_monitor_stop();
    if (hard) begin
      env.assert_all_resets();
      env.g_core.wait_cycles(20);
      env.release_all_resets();
      env.g_core.wait_cycles(50);
    end else begin
      env.reg_write(16'h0010, 32'h2 | (32'(s25) << 4) | 32'h100);
      env.g_core.wait_cycles(64);
    end
    while (!lp.framer.idle()) env.g_rxp.wait_cycles(32);
    if (hard) begin
      if (s25) set_speed(1'b1);
      env.reg_write(16'h0010, 32'h2 | (32'(s25) << 4));
      env.reg_write(16'h0014, 32'd9216);
      env.reg_write(16'h9000, 32'h5);
    end else env.reg_write(16'h0010, 32'h2 | (32'(s25) << 4));
    env.g_core.wait_cycles(64);
    env.line_monitor_restart();
    wait_link(300);
    env.g_core.wait_cycles(3000);
    // Every frame of the window is through; the next ones are checked again.
    sent.delete();
    psb.pend.delete();
    begin
      vg_psfp_op o = new();
      o.kind = hard ? vg_psfp_op::OP_HARD_RESET : vg_psfp_op::OP_RESET;
      queue_op(o, mon.cyc);
    end
    apply_ops(mon.cyc + 1);
    foreach (psb.cnt[f]) foreach (psb.cnt[f][k]) psb.cnt[f][k] = 0;
    psb.ev_blocked = 0;
    psb.ev_gate_closed = 0;
    env.discard = 1'b0;
    predict_on = 1'b1;
  endtask

  virtual task run();
    bit [31:0] v;
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    pr.write_ctrl(1'b1, 3'd0);
    tables();
    clear_psfp_counters();
    traffic(60);
    send_frame(fr(1, 1200));
    traffic(20);
    psfp_drain();
    report_psfp("before");
    check_counters("before");
    pr.expect_blocked(1, 1'b1, "before the soft reset");
    check_irq("before");
    // Soft reset.
    reset_under_traffic(1'b0);
    env.reg_read(16'h0020, v);
    env.reg_write(16'h0020, 32'h0180_0000);
    pr.expect_blocked(1, 1'b0, "after the soft reset");
    pr.expect_mark_red(0, 1'b0, "after the soft reset");
    env.reg_expect(pr.PSFP_CTRL, 32'h1, 32'hffff_ffff, "PSFP_CTRL kept through the soft reset");
    pr.expect_sid(1, pm.sid[1], "after the soft reset");
    check_counters("after the soft reset, no traffic");
    pr.write_meter(0, 64'd2_000_000_000, 3_000, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
    traffic(80);
    psfp_drain();
    report_psfp("after the soft reset");
    check_counters("after the soft reset");
    check_irq("after the soft reset");
    // External resets.
    reset_under_traffic(1'b1);
    env.reg_expect(pr.PSFP_CTRL, 32'h0, 32'hffff_ffff, "PSFP_CTRL after the external reset");
    pr.expect_sid(1, pm.sid[1], "after the external reset");
    check_counters("after the external reset, no traffic");
    traffic(30);
    psfp_drain();
    report_psfp("after the external reset, unit off");
    check_counters("after the external reset, unit off");
    pr.write_ctrl(1'b1, 3'd0);
    tables();
    traffic(60);
    psfp_drain();
    report_psfp("after the external reset");
    check_counters("after the external reset");
  endtask
endclass
