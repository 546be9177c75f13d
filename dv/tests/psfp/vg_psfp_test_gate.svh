// psfp_gate_25g, psfp_sensor_gate_10g: stream gates and their lists (IEEE 802.1Q stream gate
// control, the list execution of the enhancements for scheduled traffic), link partner at the
// configuration's speed. One stream (null identification, one filter, no meter) per phase.
// - "boundaries": gate 0 with a four-entry list (open, closed, open with IPV, closed; cycle
//   10,007 ns) from an admin base time in the past (ConfigChangeTime: the first base time +
//   N x cycle at or after the request), back-to-back frames of 64 to 128 octets for 24 cycles,
//   so that start decisions fall at every phase of the cycle: every frame is checked against
//   the model, a frame within the unit page's tolerance of an open or close edge may go either
//   way, and at least one frame must have been decided within one clock cycle of an open and
//   of a close edge.
// - "switch": under the same traffic a new list (cycle 7,000 ns) with an admin base time in
//   the future (ConfigChangeTime = base time), then a third list whose ConfigChangeTime falls
//   1,500 ns after a cycle end of the second with a cycle time extension of 2,000 ns (the last
//   cycle of the second list is extended, its last entry, closed, holds: the frames in that
//   window are discarded where an unextended list would have opened).
// - "invalid_rx": gate 1 with GateClosedDueToInvalidRxEnable: single frames placed in the
//   middle of open and closed intervals; the first frame in a closed interval closes the gate
//   (interrupt cause 24), every later frame is discarded until software clears the state.
// - "octets": a list entry with an interval octet limit: frames of 300 octets, the fourth in an
//   interval of 1,000 octets is discarded; then with GateClosedDueToOctetsExceededEnable the
//   gate closes (cause 24) until cleared.
// - "admin": the gate disabled, admin state closed, then open with an admin IPV.
// The six counters of every filter are compared after each phase.
class vg_psfp_test_gate extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_44_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_01;
  longint cyc_ns = 10_007;
  int near_open = 0;
  int near_close = 0;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 60_000_000;
  endfunction

  function vg_psfp_model::gce_t gce(bit open, longint interval, bit ipv_valid = 0,
                                    bit [2:0] ipv = 0, longint octet_max = 0);
    vg_psfp_model::gce_t e;
    e.open = open;
    e.interval = interval;
    e.ipv_valid = ipv_valid;
    e.ipv = ipv;
    e.octet_max = octet_max;
    return e;
  endfunction

  // One stream: identification entry i (null, DA0 + i, VID 10 + i) to handle i, filter i to
  // gate g.
  task one_stream(int i, int g);
    pr.write_sid(i, 1'b1, vg_psfp_model::SID_NULL, DA0 + 48'(i), vg_psfp_model::TAG_TAGGED,
                 12'(10 + i), i);
    pr.write_filter(i, 1'b1, 1'b0, i, 1'b1, 0, g, 0, 1'b0, 0, 1'b0);
  endtask

  function vg_frame fr(int i, int size);
    return stream_frame(size, DA0 + 48'(i), SA0, 1'b1, 12'(10 + i), 3'($urandom), 1'b0);
  endfunction

  // Frames decided within one core cycle (2.56 ns) of an open or close edge of gate g.
  function void count_edges(int g, longint t0);
    for (int k = 0; k < t_hdr_q.size(); k++) begin
      longint t = t_hdr_q[k];
      int w;
      if (t < t0) continue;
      w = pm.gwin_at(g, t);
      if (w < 0) continue;
      for (int j = w - 1; j <= w + 1; j++) begin
        if (j <= 0 || j >= pm.gtl[g].size()) continue;
        if (pm.gtl[g][j].open == pm.gtl[g][j-1].open) continue;
        if (t - pm.gtl[g][j].t0 < 3 && pm.gtl[g][j].t0 - t < 3) begin
          if (pm.gtl[g][j].open) near_open++;
          else near_close++;
        end
      end
    end
  endfunction

  // Back-to-back frames of stream i for span ns.
  task traffic(int i, longint span);
    longint t_end = ptp_now() + span;
    while (ptp_now() < t_end) begin
      send_frame(fr(i, $urandom_range(128, 64)));
      throttle(6);
    end
  endtask

  task phase_boundaries();
    vg_psfp_model::gce_t l[$];
    longint t0;
    clear_psfp_counters();
    one_stream(0, 0);
    l.push_back(gce(1'b1, 3_000));
    l.push_back(gce(1'b0, 2_000));
    l.push_back(gce(1'b1, 2_500, 1'b1, 3'd5));
    l.push_back(gce(1'b0, 2_507));
    pr.write_gate_admin(0, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    pr.write_gate_list(0, l, 1_000, cyc_ns, 0);
    pr.config_change(0);
    t0 = ptp_now();
    traffic(0, 24 * cyc_ns);
    psfp_drain();
    count_edges(0, t0);
    $display("INFO  boundaries: frames decided within one cycle of an edge: open %0d, close %0d",
             near_open, near_close);
    if (near_open == 0 || near_close == 0)
      fail("boundaries: no frame decided within one cycle of an open or of a close edge");
    report_psfp("boundaries");
    check_counters("boundaries");
  endtask

  task phase_switch();
    vg_psfp_model::gce_t l2[$];
    vg_psfp_model::gce_t l3[$];
    longint base2;
    longint base3;
    clear_psfp_counters();
    l2.push_back(gce(1'b1, 1_000, 1'b1, 3'd2));
    l2.push_back(gce(1'b0, 6_000));
    base2 = ptp_now() + 30_000;
    pr.write_gate_list(0, l2, base2, 7_000, 2_000);
    pr.config_change(0);
    fork
      traffic(0, 80_000);
      begin
        // The third list: its ConfigChangeTime 1,500 ns after the end of a cycle of the second
        // list, whose cycle time extension is 2,000 ns.
        wait_ptp(base2 + 14_000);
        base3 = base2 + 5 * 7_000 + 1_500;
        l3.push_back(gce(1'b1, 4_000));
        l3.push_back(gce(1'b0, 1_000));
        pr.write_gate_list(0, l3, base3, 5_000, 0);
        pr.config_change(0);
      end
    join
    psfp_drain();
    report_psfp("switch");
    check_counters("switch");
  endtask

  // A frame of stream i placed at the middle of [a, b).
  task place(int i, longint a, longint b, int size = 128);
    send_at(fr(i, size), (a + b) / 2);
  endtask

  task phase_invalid_rx();
    vg_psfp_model::gce_t l[$];
    longint c0;
    vg_frame probe[$];
    clear_psfp_counters();
    one_stream(1, 1 % n_gates);
    for (int k = 0; k < 3; k++) probe.push_back(fr(1, 64));
    pr.write_gate_admin(1 % n_gates, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    measure_latency(probe);
    l.push_back(gce(1'b1, 4_000));
    l.push_back(gce(1'b0, 6_000));
    pr.write_gate_admin(1 % n_gates, 1'b1, 1'b1, 1'b0, 0, 1'b1, 1'b0);
    pr.write_gate_list(1 % n_gates, l, 0, 10_000, 0);
    pr.config_change(1 % n_gates);
    c0 = (ptp_now() / 10_000 + 3) * 10_000;
    // Open, open, closed (closes the gate), open (discarded), open.
    place(1, c0, c0 + 4_000);
    place(1, c0 + 10_000, c0 + 14_000);
    place(1, c0 + 24_000, c0 + 30_000);
    place(1, c0 + 30_000, c0 + 34_000);
    place(1, c0 + 40_000, c0 + 44_000);
    psfp_drain();
    pr.expect_gate_closed(1 % n_gates, 1'b1, 1'b0, "invalid_rx, before the clear");
    check_irq("invalid_rx");
    pr.clear_gate(1 % n_gates, 1'b1, 1'b0);
    pr.expect_gate_closed(1 % n_gates, 1'b0, 1'b0, "invalid_rx, after the clear");
    c0 = (ptp_now() / 10_000 + 2) * 10_000;
    place(1, c0, c0 + 4_000);
    place(1, c0 + 10_000, c0 + 14_000);
    psfp_drain();
    report_psfp("invalid_rx");
    check_counters("invalid_rx");
    check_irq("invalid_rx, after the clear");
  endtask

  task phase_octets();
    vg_psfp_model::gce_t l[$];
    int g = (n_gates > 2) ? 2 : 0;
    longint c0;
    clear_psfp_counters();
    one_stream(2, g);
    l.push_back(gce(1'b1, 5_000, 1'b0, 0, 1_000));
    l.push_back(gce(1'b1, 5_000));
    pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    pr.write_gate_list(g, l, 0, 10_000, 0);
    pr.config_change(g);
    for (int en = 0; en < 2; en++) begin
      if (en == 1) pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b1);
      c0 = (ptp_now() / 10_000 + 3) * 10_000;
      // Four frames of 300 octets early in the limited interval (the fourth exceeds it), four
      // in the unlimited one, then four in the next limited interval.
      for (int k = 0; k < 4; k++) send_at(fr(2, 300), c0 + 500 + 150 * k);
      for (int k = 0; k < 4; k++) send_at(fr(2, 300), c0 + 6_000 + 150 * k);
      for (int k = 0; k < 4; k++) send_at(fr(2, 300), c0 + 10_500 + 150 * k);
      psfp_drain();
      pr.expect_gate_closed(g, 1'b0, en == 1, $sformatf("octets %0d", en));
      check_irq($sformatf("octets %0d", en));
      if (en == 1) begin
        pr.clear_gate(g, 1'b0, 1'b1);
        pr.expect_gate_closed(g, 1'b0, 1'b0, "octets, after the clear");
      end
    end
    c0 = (ptp_now() / 10_000 + 2) * 10_000;
    for (int k = 0; k < 3; k++) send_at(fr(2, 300), c0 + 500 + 150 * k);
    psfp_drain();
    report_psfp("octets");
    check_counters("octets");
  endtask

  task phase_admin();
    clear_psfp_counters();
    one_stream(3, 0);
    pr.write_gate_admin(0, 1'b0, 1'b0, 1'b0, 0, 1'b0, 1'b0);
    for (int k = 0; k < 20; k++) send_frame(fr(3, $urandom_range(1518, 64)));
    psfp_drain();
    pr.write_gate_admin(0, 1'b0, 1'b1, 1'b1, 3'd6, 1'b0, 1'b0);
    for (int k = 0; k < 20; k++) send_frame(fr(3, $urandom_range(1518, 64)));
    psfp_drain();
    report_psfp("admin");
    check_counters("admin");
  endtask

  virtual task run();
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    phase_boundaries();
    phase_switch();
    phase_invalid_rx();
    phase_octets();
    phase_admin();
  endtask
endclass
