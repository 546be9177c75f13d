// psfp_gate_reset_25g, psfp_sensor_gate_reset_10g: a soft reset with a stream gate list
// running (register map, psfp window, stream gates: "The datapath reset stops every list and
// clears the status, the operational values and the closed states; the register reset clears
// the configuration"), link partner at the configuration's speed. One stream (null
// identification, one filter) to gate 1 with PSG_CTRL GATE_ENABLE, ADMIN_STATE open and
// INV_RX_EN, a list of two entries (open 4,000 ns, closed 6,000 ns, cycle 10,000 ns) made
// operational by a config change; frames in open intervals pass, the first frame in a closed
// interval closes the gate (CLOSED_INV_RX, cause PSFP_GATE_CLOSED), the next open-interval frame
// is discarded. Before the reset: PSG_STATUS RUNNING, OPER_VALID and CLOSED_INV_RX set. Then
// MAC_CTRL.SOFT_RST for 300 ns with no frame in flight. After it: PSG_STATUS 0x00000003 (list
// stopped: CONFIG_PENDING, CCT_VALID, RUNNING, OPER_VALID, CFG_CHANGE_ERR and the closed states
// clear, current entry index 0; STATE and OPEN from ADMIN_STATE, open; no administrative IPV),
// PSG_OPER_LEN, PSG_OPER_BASE_*, PSG_OPER_CYCLE and PSG_OPER_CYC_EXT zero, PSG_CTRL and the
// PSG_ADMIN_* registers as written (configuration kept). Then ten frames of the stream spread
// over four cycles of the old list, half of them in its closed intervals: every one passes
// (the administrative state, open, in effect), counted apart from the model and checked by the
// stream filtering scoreboard and the filter counters against the model after its datapath
// reset.
class vg_psfp_test_gate_reset extends vg_psfp_test_gate;
  function new(string name, vg_env env);
    super.new(name, env);
  endfunction

  task soft_reset();
    bit s25 = s25g;
    predict_on = 1'b0;
    env.discard = 1'b1;
    env.line_monitor_stop();
    env.reg_write(16'h0010, 32'h2 | (32'(s25) << 4) | 32'h100);
    #(300ns);
    env.reg_write(16'h0010, 32'h2 | (32'(s25) << 4));
    env.g_core.wait_cycles(64);
    env.line_monitor_restart();
    wait_link(300);
    env.g_core.wait_cycles(3000);
    sent.delete();
    psb.pend.delete();
    begin
      vg_psfp_op o = new();
      o.kind = vg_psfp_op::OP_RESET;
      queue_op(o, mon.cyc);
    end
    apply_ops(mon.cyc + 1);
    foreach (psb.cnt[f]) foreach (psb.cnt[f][k]) psb.cnt[f][k] = 0;
    psb.ev_blocked = 0;
    psb.ev_gate_closed = 0;
    env.reg_write(16'h0020, 32'h0180_0000);
    env.discard = 1'b0;
    predict_on = 1'b1;
  endtask

  task expect_reg(int g, bit [15:0] off, bit [31:0] exp, string what);
    bit [31:0] v;
    env.reg_read(pr.gate_reg(g, off), v);
    if (v != exp)
      fail($sformatf("after the soft reset: gate %0d %s = 0x%08x, expected 0x%08x", g, what, v,
                     exp));
  endtask

  virtual task run();
    vg_psfp_model::gce_t l[$];
    vg_frame probe[$];
    longint c0;
    bit [31:0] st;
    longint h0;
    int g = 1 % n_gates;
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    clear_psfp_counters();
    one_stream(1, g);
    for (int k = 0; k < 3; k++) probe.push_back(fr(1, 64));
    pr.write_gate_admin(g, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    measure_latency(probe);
    l.push_back(gce(1'b1, 4_000));
    l.push_back(gce(1'b0, 6_000));
    pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b1, 1'b0);
    pr.write_gate_list(g, l, 0, 10_000, 0);
    pr.config_change(g);
    c0 = (ptp_now() / 10_000 + 3) * 10_000;
    // Open, open, closed (closes the gate), open (discarded).
    place(1, c0, c0 + 4_000);
    place(1, c0 + 10_000, c0 + 14_000);
    place(1, c0 + 24_000, c0 + 30_000);
    place(1, c0 + 30_000, c0 + 34_000);
    psfp_drain();
    pr.expect_gate_closed(g, 1'b1, 1'b0, "before the soft reset");
    env.reg_read(pr.gate_reg(g, pr.PSG_STATUS), st);
    $display("INFO  gate %0d: PSG_STATUS 0x%08x before the soft reset", g, st);
    if (!st[22] || !st[23])
      fail($sformatf("gate %0d: PSG_STATUS 0x%08x before the soft reset: list not running", g,
                     st));
    check_irq("before the soft reset");
    report_psfp("before the soft reset");
    check_counters("before the soft reset");
    soft_reset();
    expect_reg(g, pr.PSG_STATUS, 32'h0000_0003, "PSG_STATUS");
    expect_reg(g, pr.PSG_CTRL, pr.psg_ctrl[g], "PSG_CTRL");
    expect_reg(g, pr.PSG_ADMIN_LEN, 32'd2, "PSG_ADMIN_LEN");
    expect_reg(g, pr.PSG_ADMIN_CYCLE, 32'd10_000, "PSG_ADMIN_CYCLE");
    expect_reg(g, 16'h020, 32'h0, "PSG_OPER_LEN");
    expect_reg(g, 16'h024, 32'h0, "PSG_OPER_BASE_NS");
    expect_reg(g, 16'h028, 32'h0, "PSG_OPER_BASE_S_LO");
    expect_reg(g, 16'h02c, 32'h0, "PSG_OPER_BASE_S_HI");
    expect_reg(g, 16'h030, 32'h0, "PSG_OPER_CYCLE");
    expect_reg(g, 16'h034, 32'h0, "PSG_OPER_CYC_EXT");
    // The stream after the reset: every frame passes, closed intervals of the old list or not.
    h0 = host_frames;
    c0 = (ptp_now() / 10_000 + 2) * 10_000;
    for (int k = 0; k < 10; k++) begin
      longint a = c0 + 4_000 * k;
      place(1, a + 200, a + 1_800);
    end
    psfp_drain();
    if (host_frames - h0 != 10)
      fail($sformatf("after the soft reset: %0d of 10 frames of the stream at the host (gate %0d in its administrative state, open)",
                     host_frames - h0, g));
    pr.expect_gate_closed(g, 1'b0, 1'b0, "after the soft reset, after traffic");
    check_irq("after the soft reset");
    report_psfp("after the soft reset");
    check_counters("after the soft reset");
  endtask
endclass
