// psfp_gate_switch_cut_25g, psfp_sensor_gate_switch_cut_10g: stream gate list switches whose
// ConfigChangeTime falls shortly after a cycle start at which the cycle time cuts the running
// list's last entry to less than the prefetch time (unit page, "Stream gates": "Cycle-start
// entry", "Prefetch", "Timing of the prefetch"; register map, "psfp window, stream gates"), link
// partner at the configuration's speed. Every gate of the configuration (gateway 8, sensor port
// 2) alternates between two lists of 8 entries of 256 to 271 ns (open and closed, with and
// without IPV, the states rotated by the gate); the cycle time of each installed list is the sum
// of its first 7 intervals plus c, so the last entry (at least 256 ns) is cut by the cycle time
// to c ns. Each step has a pair (c, d): the running list's last entry is cut to c ns at a cycle
// start S, and the other list is installed with administrative base time S + d (at least the
// page's lead of 8,192 ns plus 400 ns after the request, ConfigChangeTime = base time, read
// back), so entry 0 of the running list is cut to d ns as well: the chain of two cut entries of
// the page's second limit in "Timing of the prefetch". c runs from 1 ns to past the prefetch
// time (gateway 78 core cycles, 200 ns; sensor port 18, 47 ns) and d from 1 ns to 100 ns
// (gateway) and to 45 ns (sensor port). First all gates switch at once (all lists start
// together, so every gate's switch has the same ConfigChangeTime and the same cut entries;
// the sequencer has every gate's jobs at once), then the same with one placement (gateway c 5
// d 5, sensor port c 1 d 1) in steps whose first read after the ConfigChangeTime is of the
// last gate at a later time each (gateway 13 to 229 ns in 27 ns steps, sensor port 13 to 55
// in 7 ns steps), then the last gate alone (the lowest priority in the sequencer) while the
// others run on (in its first step their cycle starts are still its own). The checks are those of
// psfp_gate_switch_early_25g (dv/tests/psfp/vg_psfp_test_gate_switch.svh): PSG_STATUS read in
// turn and at a timed point after each ConfigChangeTime (the gate read first there rotates
// with the step), each reading compared with the model's timeline at the cycle of its register
// request; PSG_OPER_* and the operational bank after each switch; frames in the new lists'
// entries 1, 2, 4, 5 against the model. Tolerance: the rule that a change takes effect at its
// ConfigChangeTime (two edges after the time bus reaches it) for every entry, the cut ones
// included: an interval of the model may read from 8 ns before its start to 11 ns after its
// end (the register read's sampling, as for full entries), and CONFIG_PENDING must read clear
// from ConfigChangeTime + 11 ns on. The page's allowance of up to the prefetch time for entry 0
// of the new list after two cut entries is not applied, so the run fails where that limit
// shows. A gate read late is then read alone until its change is taken. Each step reports the
// latest reading after the ConfigChangeTime that did not show the new list and the first that
// did.
// The entries of a list are written once into each bank (PSG_ENT_WR): at every switch the banks
// swap roles (page, "Lists"), so the administrative bank then holds the list that ran before,
// which is the next one installed; the operational bank is read back after every switch.
class vg_psfp_test_gate_switch_cut extends vg_psfp_test_gate_switch;
  // The steps: the cut c of the running list's last entry (ns), d (ns), and whether all gates
  // switch (1) or the last gate alone (0).
  int     step_c[$];
  int     step_d[$];
  bit     step_all[$];
  // The gate read first after the ConfigChangeTime (-1: the step number modulo the gates) and
  // the time of that read after it (0: just past the tolerance).
  int     step_rot[$];
  longint step_off[$];
  int     cur_c = 0;
  // Sum of the first 7 intervals of list s.
  longint head_of[2];
  // The banks that already hold list s of gate g (written once into each).
  int     n_wr[NG][2];
  // Longest config change (write_admin and config_change of one gate), ns.
  longint chg_ns = 2000;
  int     n_late = 0;
  longint worst_notnew = -1;
  string  worst_at = "";

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 4_000_000;
  endfunction

  virtual function void make_lists();
    int iv[2][8] = '{'{256, 263, 258, 270, 256, 261, 259, 265},
                     '{259, 256, 266, 257, 262, 256, 271, 260}};
    bit st[2][8] = '{'{1, 0, 1, 0, 0, 1, 1, 0}, '{0, 1, 1, 0, 1, 0, 1, 1}};
    bit ii[2][8] = '{'{0, 0, 1, 0, 0, 1, 0, 0}, '{1, 0, 0, 0, 1, 0, 1, 0}};
    int ip[2][8] = '{'{0, 0, 5, 0, 0, 2, 0, 0}, '{3, 0, 0, 0, 6, 0, 1, 0}};
    for (int s = 0; s < 2; s++) begin
      head_of[s] = 0;
      for (int k = 0; k < 7; k++) head_of[s] += iv[s][k];
    end
    for (int g = 0; g < ng; g++) begin
      for (int s = 0; s < 2; s++) begin
        lists[g][s].delete();
        for (int k = 0; k < 8; k++) begin
          int r = (k + g) % 8;
          lists[g][s].push_back(gce(st[s][r], iv[s][k], ii[s][r], 3'(ip[s][r])));
        end
        cyc_of[g][s] = head_of[s] + 1;
        n_wr[g][s] = 0;
      end
      fent[g] = {1, 2, 4, 5};
    end
  endfunction

  // The steps of the configuration: (c, d) pairs, all gates first, then the last gate alone.
  function void make_steps();
    int ca[$];
    int da[$];
    int co[$];
    int dn[$];
    if (gateway) begin
      ca = {1, 1, 1, 1, 5, 20, 20, 50, 50, 100, 100, 150, 150, 199, 199, 210};
      da = {1, 10, 50, 100, 5, 1, 30, 15, 75, 3, 40, 1, 20, 8, 60, 1};
      co = {1, 1, 1, 1, 20, 50, 100, 100, 150, 199, 199, 210};
      dn = {1, 5, 15, 40, 2, 10, 1, 25, 5, 1, 12, 3};
    end else begin
      ca = {1, 1, 1, 1, 1, 5, 10, 13, 20, 20, 30, 30, 40, 46, 46, 50, 60};
      da = {1, 5, 12, 25, 45, 2, 8, 1, 3, 20, 1, 10, 6, 1, 30, 2, 1};
      co = {1, 1, 1, 5, 13, 20, 30, 46, 50};
      dn = {1, 3, 8, 1, 4, 2, 1, 2, 1};
    end
    foreach (ca[i]) begin
      step_c.push_back(ca[i]);
      step_d.push_back(da[i]);
      step_all.push_back(1'b1);
      step_rot.push_back(-1);
      step_off.push_back(0);
    end
    // Lateness in finer steps: one placement, all gates at once, the last gate read first at
    // a later time in each step.
    for (int i = 0; i < (gateway ? 9 : 7); i++) begin
      step_c.push_back(gateway ? 5 : 1);
      step_d.push_back(gateway ? 5 : 1);
      step_all.push_back(1'b1);
      step_rot.push_back(ng - 1);
      step_off.push_back(gateway ? 13 + 27 * i : 13 + 7 * i);
    end
    foreach (co[i]) begin
      step_c.push_back(co[i]);
      step_d.push_back(dn[i]);
      step_all.push_back(1'b0);
      step_rot.push_back(-1);
      step_off.push_back(0);
    end
  endfunction

  // List s of gate g into its administrative bank unless that bank holds it already.
  task stage_list(int g, int s);
    if (n_wr[g][s] < 1 || n_wr[g][1-s] < 1) begin
      write_entries(g, s);
      n_wr[g][s]++;
    end
  endtask

  // Config change of gate g to list s with the cut c_new of its last entry and base time base.
  task change_cut(int g, int s, int c_new, longint base);
    longint t0 = ptp_now();
    cyc_of[g][s] = head_of[s] + c_new;
    change(g, s, base);
    if (ptp_now() - t0 > chg_ns) chg_ns = ptp_now() - t0;
  endtask

  virtual task run();
    vg_frame probe[$];
    longint t_end;
    longint base0;
    int k;
    int tries;
    bit taken[int][NG];
    string untaken = "";
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    ng = n_gates;
    tight = 1'b1;
    // Unit page, "Timing of the prefetch": 78 core cycles on the gateway, 18 on the sensor port.
    prefetch_ns = ((gateway ? 78 : 18) * 2560 + 999) / 1000;
    mon.keep_reads = 1'b1;
    make_lists();
    make_steps();
    clear_psfp_counters();
    for (int g = 0; g < ng; g++) begin
      one_stream(g, g);
      pr.write_gate_admin(g, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0);
      nxt_cct[g] = -1;
    end
    for (int i = 0; i < 4; i++) probe.push_back(fr(i % ng, 64));
    measure_latency(probe);
    $display("INFO  %s: prefetch time %0d ns; %0d gates, lists of 8 entries, cycle times %0d + c and %0d + c ns; %0d steps",
             name, prefetch_ns, ng, head_of[0], head_of[1], step_c.size());
    // Start from idle: list 0 of every gate, one base time, its last entry cut to the first
    // step's c.
    cur_d = -1;
    for (int g = 0; g < ng; g++) begin
      pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
      stage_list(g, 0);
    end
    base0 = (ptp_now() / 1000 + 3 * ng + 12) * 1000;
    t_end = 0;
    for (int g = 0; g < ng; g++) begin
      change_cut(g, 0, step_c[0], base0);
      if (base0 + cyc_of[g][0] > t_end) t_end = base0 + cyc_of[g][0];
    end
    wait_ptp(base0 + late_ns + 50);
    observe(t_end + 500);
    for (int g = 0; g < ng; g++) check_banks(g, 1'b0);
    k = 0;
    tries = 0;
    while (k < step_c.size()) begin
      int lost0 = n_lost;
      int g_lo = step_all[k] ? 0 : ng - 1;
      int c_new = (k + 1 < step_c.size()) ? step_c[k+1] : 50;
      longint lim;
      longint base;
      bit stop = 1'b0;
      cur_c = step_c[k];
      cur_d = step_d[k];
      rot = (step_rot[k] >= 0) ? step_rot[k] : k % ng;
      tgt_off = step_off[k];
      for (int g = 0; g < ng; g++) if (nxt_cct[g] != -1) stop = 1'b1;
      if (stop) begin
        fail($sformatf("sweep stopped before step %0d (c %0d, d %0d): a change did not complete",
                       k, cur_c, cur_d));
        break;
      end
      // One base time for the switching gates: a cycle start of the running list (the same on
      // every gate in the first part) plus d, late enough for all their requests.
      for (int g = g_lo; g < ng; g++) stage_list(g, 1 - run_sel[g]);
      lim = ptp_now() + (ng - g_lo) * (chg_ns + 8 * wr_ns + 200) + pr.LEAD_NS +
            pr.res_slack_ns + 400;
      base = run_start[g_lo] + cur_d;
      while (base < lim) base += run_cyc[g_lo];
      for (int g = g_lo; g < ng; g++)
        if (step_all[k] && (run_start[g] != run_start[g_lo] || run_cyc[g] != run_cyc[g_lo]))
          fail($sformatf("step %0d: gate %0d does not run in step with gate 0", k, g));
      t_end = 0;
      for (int g = g_lo; g < ng; g++) begin
        change_cut(g, 1 - run_sel[g], c_new, base);
        if (base + cyc_of[g][1-run_sel[g]] > t_end) t_end = base + cyc_of[g][1-run_sel[g]];
      end
      place_frames();
      observe(t_end + 300);
      for (int g = g_lo; g < ng; g++) begin
        if (sw_cct[g] == 64'h7fff_ffff_ffff_ffff) begin
          $display("INFO  step %0d c %0d d %0d gate %0d: change ended before its time, %0d status reads",
                   k, cur_c, cur_d, g, step_reads[g]);
        end else begin
          $display("INFO  step %0d c %0d d %0d gate %0d (%s, first read gate %0d at +%0d): ConfigChangeTime %0d, %0d status reads; latest reading not of the new list +%0d ns, first of the new list +%0d ns",
                   k, cur_c, cur_d, g, step_all[k] ? "all gates" : "alone", rot,
                   (tgt_off > 0) ? tgt_off : late_ns + 2, sw_cct[g], step_reads[g],
                   sw_last_notnew[g], sw_first_new[g]);
          if (sw_last_notnew[g] >= late_ns) n_late++;
          if (sw_last_notnew[g] > worst_notnew) begin
            worst_notnew = sw_last_notnew[g];
            worst_at = $sformatf("step %0d c %0d d %0d gate %0d", k, cur_c, cur_d, g);
          end
          taken[k][g] = 1'b1;
        end
      end
      for (int g = g_lo; g < ng; g++) begin
        check_banks(g, sw_cct[g] == 64'h7fff_ffff_ffff_ffff);
        // After a change that ended before its time the banks' contents are not known:
        // both lists are written again.
        if (sw_cct[g] == 64'h7fff_ffff_ffff_ffff) begin
          n_wr[g][0] = 0;
          n_wr[g][1] = 0;
        end
      end
      if (n_lost > lost0 && tries == 0) tries = 1;
      else begin
        k++;
        tries = 0;
      end
    end
    observe(ptp_now() + 2 * run_cyc[0]);
    mon.keep_reads = 1'b0;
    psfp_drain();
    $display("INFO  %s: %0d status readings, %0d wrong; %0d switches with a reading not of the new list %0d ns or more after the ConfigChangeTime; latest +%0d ns (%s)",
             name, n_reads, n_bad, n_late, late_ns, worst_notnew, worst_at);
    for (int i = 0; i < step_c.size(); i++)
      for (int g = step_all[i] ? 0 : ng - 1; g < ng; g++)
        if (!taken.exists(i) || !taken[i][g])
          untaken = {untaken, $sformatf(" step %0d gate %0d", i, g)};
    if (untaken != "")
      fail({"switches never taken (their checks after the switch not run):", untaken});
    $display("INFO  %s: read latency %0d ns, read %0d ns, PSG_CTRL write latency %0d ns", name,
             rd_lat, rd_dur, ctrl_lat);
    report_psfp("switch cut sweep");
    check_counters("switch cut sweep");
    check_irq("switch cut sweep");
  endtask
endclass
