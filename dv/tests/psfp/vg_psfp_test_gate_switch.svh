// psfp_gate_switch_early_25g, psfp_sensor_gate_switch_early_10g: stream gate list switches whose
// ConfigChangeTime falls in the first 20 ns of a cycle of the running list or just before its
// end (unit page, "Stream gates": "Prefetch", "Timing of the prefetch", "Config change and
// starts"; register map, "psfp window, stream gates"), link partner at the configuration's
// speed. Gates 0 and 1 each alternate between two lists of their own (entries of 256 to 271 ns,
// near the page's minimum of 256, open and closed, with and without IPV; cycle time the sum of
// the intervals). Gateway: gate 0 with lists of 8 entries (cycles 2,088 and 2,087 ns), gate 1
// with lists of 16 (the configuration's PSFP_GCL_ENTRIES, cycle 4,175 ns); sensor port: both
// gates with lists of 8. Both gates start from idle (base time 12 us ahead), then for every d of
// 0 to 20 ns and of 1, 2, 7 and 20 ns before a cycle end, each gate gets its other list with an
// administrative base time = a cycle start of its running list + d, at least the page's lead
// of 8,192 ns plus 400 ns after the request, so that ConfigChangeTime = base time (read back).
// Each PSG_CTRL request is aimed at 0 to 12 ns after an entry start of the running list (the
// phase steps through the sweep), so the requests meet the entry changes at every phase.
// PSG_STATUS of both gates is read in turn all the time (also at two timed points after each
// ConfigChangeTime, below), and each reading is compared with the model's timeline
// (dv/model/vg_psfp_model.svh) at the cycle whose register request the probe saw: RUNNING and
// OPER_VALID set, CFG_CHANGE_ERR and both closed states clear, OPEN = STATE, CONFIG_PENDING set
// from the request until the ConfigChangeTime and clear from ConfigChangeTime + the prefetch
// time + 4 cycles on, and entry index, STATE and IPV those of an interval of the model in
// effect from 3 cycles after to 4 cycles before the read's time. Tolerance of the page: an
// interval shorter than the prefetch time (the cut entry of a switch at d of 1 to 20 ns) may
// delay the start of the entry after it by up to the prefetch time (gateway 43 core cycles,
// sensor port 13), so such an interval of the model may read for that much longer. Timed reads
// sample just past each tolerance (ConfigChangeTime + 4 cycles + 2 ns, and + the prefetch time
// for the cut switches where one read fits between). After each step PSG_OPER_LEN,
// PSG_OPER_BASE_*, PSG_OPER_CYCLE, PSG_OPER_CYC_EXT and the operational bank (PSG_ENT_RD with
// BANK 1) must be the new list's. Four frames per gate are placed in the middles of entries of
// the first cycle of each new list (entries 1, 2, 4, 5 of 8; 1, 2, 9, 13 of 16) and checked by
// the stream filtering scoreboard against the model (passed or discarded, class by the IPV);
// filter counters and interrupt cause 24 at the end.
// A change whose CONFIG_PENDING reads clear before its ConfigChangeTime is reported once (with
// its request's phase) together with the operational bank, PSG_OPER_BASE_NS and PSG_CCT_NS after
// the step; the model then withdraws it (vg_psfp_model::cancel_last_change) and follows the
// list the unit had been running, and the step is run once more with the requests aimed at
// 10 ns after an entry start, so that every d gets its switch; a d and gate whose switch was
// never taken fails the run (its checks after the switch did not run).
class vg_psfp_test_gate_switch extends vg_psfp_test_gate;
  // NG: the most gates of a configuration (array size); ng: the gates that the test uses.
  localparam int NG = 8;
  int     ng = 2;
  // tight: every interval of the model, also one shorter than the prefetch time, must read as
  // ended within late_ns and CONFIG_PENDING must read clear from ConfigChangeTime + late_ns on
  // (the rule that a change takes effect at its ConfigChangeTime), with no allowance for the
  // page's second limit; rot: the gate read first after a ConfigChangeTime.
  bit     tight = 1'b0;
  int     rot = 0;
  // With tight, the timed read after a ConfigChangeTime at tgt_off ns after it (0: late_ns + 2).
  longint tgt_off = 0;
  // Lists of each gate, installed in turn (0, 1, 0, ...), and the entries that get frames.
  vg_psfp_model::gce_t lists[NG][2][$];
  int     fent[NG][$];
  longint cyc_of[NG][2];
  // The running list of each gate (its ConfigChangeTime, cycle time, which list) and the
  // pending change (-1: none).
  longint run_start[NG];
  longint run_cyc[NG];
  int     run_sel[NG];
  longint nxt_cct[NG];
  int     nxt_sel[NG];
  longint nxt_base[NG];
  // Unit page, "Timing of the prefetch": GATES jobs of five cycles, one register access and two
  // cycles; register read tolerance in ns: the reading may show the next interval from early_ns
  // before its start and the previous one until late_ns after.
  longint prefetch_ns;
  longint early_ns = 8;
  longint late_ns = 11;
  longint wr_ns = 100;
  int     n_reads = 0;
  int     n_bad = 0;
  int     cur_d = 0;
  int     step_reads[NG];
  // The last switch of each gate: its ConfigChangeTime, the latest reading after it that
  // matched only intervals of the old list and the earliest that matched the new list (ns
  // after the ConfigChangeTime; -1: none).
  longint sw_cct[NG];
  longint sw_last_old[NG];
  longint sw_first_new[NG];
  // The latest reading after the last switch that did not match an interval of the new list
  // (ns after the ConfigChangeTime; -1: none).
  longint sw_last_notnew[NG];
  longint worst_old = -1;
  int     worst_old_d = 0;
  // Timed reads: sample times (ns) at which PSG_STATUS of each gate is to be read (3 ns before
  // and 2 ns after each end of the tolerance of a switch); rd_lat is the time from the call of
  // a read to its request at the unit, rd_dur the time of a whole read, ctrl_lat the time from
  // the call of a PSG_CTRL write to its request (all measured, ns).
  longint tgt[NG][$];
  longint rd_lat = 30;
  longint rd_dur = 60;
  longint ctrl_lat = 30;
  // The request of each config change: its time after the start of the running list's entry in
  // which it was aimed (req_aim) and in which it landed (req_phase).
  longint req_aim[NG];
  longint req_phase[NG];
  bit     oper_due[NG];
  longint lost_cct[NG];
  int     n_changes = 0;
  int     n_lost = 0;
  string  lost_phases = "";
  string  took_phases = "";

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 4_000_000;
  endfunction

  // Lists: 8 entries of 256 to 271 ns (two patterns), or 16 (the two patterns in both orders).
  virtual function void make_lists();
    int iva[8] = '{256, 263, 258, 270, 256, 261, 259, 265};
    bit sta[8] = '{1, 0, 1, 0, 0, 1, 1, 0};
    bit iia[8] = '{0, 0, 1, 0, 0, 1, 0, 0};
    int ipa[8] = '{0, 0, 5, 0, 0, 2, 0, 0};
    int ivb[8] = '{259, 256, 266, 257, 262, 256, 271, 260};
    bit stb[8] = '{0, 1, 1, 0, 1, 0, 1, 1};
    bit iib[8] = '{1, 0, 0, 0, 1, 0, 1, 0};
    int ipb[8] = '{3, 0, 0, 0, 6, 0, 1, 0};
    vg_psfp_model::gce_t a[$];
    vg_psfp_model::gce_t b[$];
    for (int k = 0; k < 8; k++) begin
      a.push_back(gce(sta[k], iva[k], iia[k], 3'(ipa[k])));
      b.push_back(gce(stb[k], ivb[k], iib[k], 3'(ipb[k])));
    end
    // Gate 0: 8 entries, a then b.
    lists[0][0] = a;
    lists[0][1] = b;
    fent[0] = {1, 2, 4, 5};
    if (gateway) begin
      // Gate 1: 16 entries (PSFP_GCL_ENTRIES of the gateway).
      lists[1][0] = {a, b};
      lists[1][1] = {b, a};
      fent[1] = {1, 2, 9, 13};
    end else begin
      // Gate 1: 8 entries, b then a.
      lists[1][0] = b;
      lists[1][1] = a;
      fent[1] = {1, 2, 4, 5};
    end
    for (int g = 0; g < ng; g++)
      for (int s = 0; s < 2; s++) begin
        cyc_of[g][s] = 0;
        foreach (lists[g][s][k]) cyc_of[g][s] += lists[g][s][k].interval;
      end
  endfunction

  // The entries of list s of gate g into its administrative list (staging, PSG_ENT_WR).
  task write_entries(int g, int s);
    longint t0 = ptp_now();
    int n = 0;
    foreach (lists[g][s][k]) begin
      vg_psfp_model::gce_t e = lists[g][s][k];
      env.reg_write(pr.PSG_ENT_CTRL, 32'(e.open) | (32'(e.ipv_valid) << 1) | (32'(e.ipv) << 2));
      env.reg_write(pr.PSG_ENT_INTERVAL, 32'(e.interval));
      env.reg_write(pr.PSG_ENT_WR, 32'(k) | (32'(g) << 8));
      n += 3;
    end
    wr_ns = (ptp_now() - t0) / n + 1;
  endtask

  // The list's administrative registers (base time, cycle, length; no extension) and the model's
  // copy of them (pr.write_gate_list without its entry writes, which write_entries made).
  task write_admin(int g, int s, longint base);
    vg_psfp_op o = new();
    longint sec = base / 64'd1_000_000_000;
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_LEN), 32'(lists[g][s].size()));
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_BASE_NS), 32'(base % 64'd1_000_000_000));
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_BASE_S_LO), sec[31:0]);
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_BASE_S_HI), {16'h0, sec[47:32]});
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_CYCLE), 32'(cyc_of[g][s]));
    env.reg_write(pr.gate_reg(g, pr.PSG_ADMIN_CYC_EXT), 32'h0);
    pr.adm_base[g] = base;
    pr.adm_cycle[g] = cyc_of[g][s];
    o.kind = vg_psfp_op::OP_GATE_LIST;
    o.list = lists[g][s];
    o.gate.admin_base = base;
    o.gate.admin_cycle = cyc_of[g][s];
    o.gate.admin_ext = 0;
    o.idx = g;
    queue_op(o, mon.cyc);
  endtask

  // Config change of gate g to list s with base time base, its PSG_CTRL request aimed at time
  // t_req (0: at once); the ConfigChangeTime read back (checked by pr.config_change against the
  // resolution rule) must be the base time.
  task change(int g, int s, longint base, longint t_req = 0, longint e_start = 0);
    longint cct = -1;
    longint t_call;
    longint t_hit = -1;
    bit [15:0] a = pr.gate_reg(g, pr.PSG_CTRL);
    write_admin(g, s, base);
    if (t_req > 0) wait_ptp(t_req - ctrl_lat);
    t_call = ptp_now();
    pr.config_change(g);
    for (int i = mon.writes.size() - 1; i >= 0; i--)
      if (mon.writes[i].addr == a[11:0] && mon.writes[i].data[1]) begin
        t_hit = mon.writes[i].t;
        break;
      end
    if (t_hit >= t_call) ctrl_lat = t_hit - t_call;
    req_aim[g] = (t_req > 0) ? t_req - e_start : -1;
    req_phase[g] = (t_req > 0 && t_hit >= 0) ? t_hit - e_start : -1;
    for (int i = ops.size() - 1; i >= 0; i--)
      if (ops[i].kind == vg_psfp_op::OP_GATE_CHANGE && ops[i].idx == g) begin
        cct = ops[i].cct;
        break;
      end
    if (cct < 0) begin
      fail($sformatf("d %0d gate %0d: config change not queued", cur_d, g));
      cct = base;
    end else if (cct != base)
      fail($sformatf("d %0d gate %0d: ConfigChangeTime %0d, base time %0d (lead too short?)",
                     cur_d, g, cct, base));
    n_changes++;
    nxt_cct[g] = cct;
    nxt_sel[g] = s;
    nxt_base[g] = base;
    step_reads[g] = 0;
    sw_cct[g] = cct;
    sw_last_old[g] = -1;
    sw_first_new[g] = -1;
    sw_last_notnew[g] = -1;
    // Timed reads: just past the read tolerance of the switch, and for a switch that cuts an
    // entry to less than the prefetch time (d of 1 to 20 ns) just past the page's tolerance
    // too, where the two are further apart than one read.
    tgt[g].delete();
    if (tight) tgt[g].push_back(cct + ((tgt_off > 0) ? tgt_off : late_ns + 2));
    else begin
      if (!short_cut(g) || prefetch_ns > rd_dur + 5) tgt[g].push_back(cct + late_ns + 2);
      if (short_cut(g)) tgt[g].push_back(cct + late_ns + prefetch_ns + 2);
    end
  endtask

  // The switch of gate g cuts the running list's entry to less than the prefetch time.
  function bit short_cut(int g);
    return cur_d > 0 && cur_d < prefetch_ns;
  endfunction

  // PSG_OPER_* against the list that has just become operational.
  task check_oper(int g);
    bit [31:0] v;
    longint sec = nxt_base[g] / 64'd1_000_000_000;
    bit [31:0] exp[6];
    string nm[6] = '{"PSG_OPER_LEN", "PSG_OPER_BASE_NS", "PSG_OPER_BASE_S_LO",
                     "PSG_OPER_BASE_S_HI", "PSG_OPER_CYCLE", "PSG_OPER_CYC_EXT"};
    exp[0] = 32'(lists[g][nxt_sel[g]].size());
    exp[1] = 32'(nxt_base[g] % 64'd1_000_000_000);
    exp[2] = sec[31:0];
    exp[3] = {16'h0, sec[47:32]};
    exp[4] = 32'(cyc_of[g][nxt_sel[g]]);
    exp[5] = 32'h0;
    for (int k = 0; k < 6; k++) begin
      env.reg_read(pr.gate_reg(g, 16'h020 + 16'(4 * k)), v);
      if (v != exp[k])
        fail($sformatf("d %0d gate %0d: %s = 0x%08x after the switch, expected 0x%08x", cur_d, g,
                       nm[k], v, exp[k]));
    end
  endtask

  // The operational bank of gate g (PSG_ENT_RD with BANK 1) against list s: 1 when every entry
  // reads back as written.
  task read_oper_bank(int g, int s, output bit same);
    bit [31:0] c;
    bit [31:0] iv;
    same = 1'b1;
    foreach (lists[g][s][k]) begin
      vg_psfp_model::gce_t e = lists[g][s][k];
      env.reg_write(16'hcc14, 32'(k) | (32'(g) << 8) | (32'h1 << 16));
      env.reg_read(16'hcc18, c);
      env.reg_read(16'hcc1c, iv);
      if (c[5:0] != {1'b0, e.ipv, e.ipv_valid, e.open} || iv[29:0] != 30'(e.interval))
        same = 1'b0;
    end
  endtask

  // After each step: the operational copies and the operational bank of a gate whose change
  // was taken must be its new list's; for a change that ended before its time they are
  // reported.
  task check_banks(int g, bit lost);
    bit same_new;
    bit same_old;
    string what = "neither list";
    bit [31:0] ob;
    bit [31:0] cn;
    bit [31:0] st;
    if (lost) begin
      read_oper_bank(g, 1 - run_sel[g], same_new);
      read_oper_bank(g, run_sel[g], same_old);
      if (same_new) what = "list of that change";
      else if (same_old) what = "running list";
      env.reg_read(pr.gate_reg(g, 16'h024), ob);
      env.reg_read(pr.gate_reg(g, pr.PSG_CCT_NS), cn);
      env.reg_read(pr.gate_reg(g, pr.PSG_STATUS), st);
      $display("INFO  d %0d gate %0d: after that change the operational bank reads as the %s; PSG_OPER_BASE_NS %0d, PSG_CCT_NS %0d (its ConfigChangeTime %0d), PSG_STATUS 0x%08x",
               cur_d, g, what, ob, cn, lost_cct[g] % 64'd1_000_000_000, st);
    end else if (oper_due[g]) begin
      oper_due[g] = 1'b0;
      check_oper(g);
      read_oper_bank(g, run_sel[g], same_new);
      if (!same_new)
        fail($sformatf("d %0d gate %0d: the operational bank (PSG_ENT_RD BANK 1) is not the new list",
                       cur_d, g));
    end
  endtask

  // One PSG_STATUS read of gate g, checked against the model at the time of its request.
  task read_status(int g);
    bit [31:0] v;
    bit [11:0] a = pr.gate_reg(g, pr.PSG_STATUS) & 16'h0fff;
    longint c = -1;
    longint t;
    int w;
    bit ok = 1'b0;
    bit ok_new = 1'b0;
    string cand = "";
    int e0 = n_bad;
    longint t_call = ptp_now();
    mon.reads.delete();
    env.reg_read(pr.gate_reg(g, pr.PSG_STATUS), v);
    foreach (mon.reads[i]) if (mon.reads[i].addr == a) c = mon.reads[i].cyc;
    t = mon.time_at(c);
    if (c < 0 || t < 0) begin
      fail($sformatf("gate %0d: PSG_STATUS read not seen on the register bus", g));
      return;
    end
    rd_lat = t - t_call;
    rd_dur = ptp_now() - t_call;
    n_reads++;
    step_reads[g]++;
    apply_ops(mon.cyc);
    if (!v[22] || !v[23] || v[24] || v[17:16] != 2'b00 || v[1] != v[0]) begin
      n_bad++;
      fail($sformatf("d %0d gate %0d: PSG_STATUS 0x%08x at %0d ns: RUNNING %0d OPER_VALID %0d (1 1), CFG_CHANGE_ERR %0d, closed %0d%0d (0), OPEN %0d STATE %0d",
                     cur_d, g, v, t, v[22], v[23], v[24], v[16], v[17], v[1], v[0]));
    end
    if (nxt_cct[g] >= 0) begin
      if (t + early_ns < nxt_cct[g] && !v[20]) begin
        // The change has ended before its time: reported once; the model then withdraws it
        // and follows the list that the unit runs, so that the later checks stay meaningful.
        n_bad++;
        n_lost++;
        fail($sformatf("d %0d gate %0d: config change ended before its time: CONFIG_PENDING clear (PSG_STATUS 0x%08x) at %0d ns, ConfigChangeTime %0d; its PSG_CTRL request %0d ns after the start of an entry of the running list",
                       cur_d, g, v, t, nxt_cct[g], req_phase[g]));
        lost_phases = {lost_phases, $sformatf(" %0d", req_phase[g])};
        pm.cancel_last_change(g);
        lost_cct[g] = nxt_cct[g];
        nxt_cct[g] = -1;
        tgt[g].delete();
        sw_cct[g] = 64'h7fff_ffff_ffff_ffff;
      end
      if (nxt_cct[g] >= 0 && t >= nxt_cct[g] + (tight ? 0 : prefetch_ns) + late_ns) begin
        if (v[20]) begin
          n_bad++;
          fail($sformatf("d %0d gate %0d: CONFIG_PENDING still set %0d ns after ConfigChangeTime %0d (PSG_STATUS 0x%08x)",
                         cur_d, g, t - nxt_cct[g], nxt_cct[g], v));
        end else begin
          if (req_phase[g] != -1) took_phases = {took_phases, $sformatf(" %0d", req_phase[g])};
          run_start[g] = nxt_cct[g];
          run_cyc[g] = cyc_of[g][nxt_sel[g]];
          run_sel[g] = nxt_sel[g];
          nxt_cct[g] = -1;
          oper_due[g] = 1'b1;
        end
      end
    end else if (v[20]) begin
      n_bad++;
      fail($sformatf("d %0d gate %0d: CONFIG_PENDING set at %0d ns with no change requested",
                     cur_d, g, t));
    end
    w = pm.gwin_at(g, t);
    if (w < 0) begin
      fail($sformatf("d %0d gate %0d: no model interval at %0d ns", cur_d, g, t));
      return;
    end
    for (int j = w - 2; j <= w + 2; j++) begin
      vg_psfp_model::gwin_t x;
      longint allow;
      if (j < 0 || j >= pm.gtl[g].size()) continue;
      x = pm.gtl[g][j];
      allow = late_ns + ((!tight && x.t1 - x.t0 < prefetch_ns) ? prefetch_ns : 0);
      if (x.t0 - early_ns > t || t >= x.t1 + allow) continue;
      cand = {cand, $sformatf(" [entry %0d state %0d ipv %0d/%0d %0d..%0d)", x.idx, x.open,
                              x.ipv_valid, x.ipv, x.t0, x.t1)};
      if (x.idx >= 0 && v[31:28] == 4'(x.idx) && v[0] == x.open && v[2] == x.ipv_valid &&
          (!x.ipv_valid || v[6:4] == x.ipv)) begin
        ok = 1'b1;
        if (x.t0 >= sw_cct[g]) ok_new = 1'b1;
      end
    end
    if (ok && t >= sw_cct[g]) begin
      if (ok_new && sw_first_new[g] < 0) sw_first_new[g] = t - sw_cct[g];
      if (!ok_new && t - sw_cct[g] > sw_last_old[g]) sw_last_old[g] = t - sw_cct[g];
    end
    if (t >= sw_cct[g] && !ok_new && t - sw_cct[g] > sw_last_notnew[g])
      sw_last_notnew[g] = t - sw_cct[g];
    if (!ok) begin
      n_bad++;
      fail($sformatf("d %0d gate %0d: PSG_STATUS 0x%08x at %0d ns (entry %0d state %0d ipv %0d/%0d); model:%s",
                     cur_d, g, v, t, v[31:28], v[0], v[2], v[6:4], cand));
    end
    if (n_bad > e0 && n_bad <= 3) dump_gate(g, t);
  endtask

  // The model's intervals of gate g around t (first failures only).
  function void dump_gate(int g, longint t);
    int w = pm.gwin_at(g, t);
    for (int j = w - 4; j <= w + 2; j++)
      if (j >= 0 && j < pm.gtl[g].size())
        $display("INFO  gate %0d model interval %0d..%0d entry %0d state %0d", g,
                 pm.gtl[g][j].t0, pm.gtl[g][j].t1, pm.gtl[g][j].idx, pm.gtl[g][j].open);
  endfunction

  function bit has_ent(int g, int k);
    foreach (fent[g][i]) if (fent[g][i] == k) return 1'b1;
    return 1'b0;
  endfunction

  // Frames in the middles of the chosen entries of the first cycle of each gate's new list,
  // in time order, at least 80 ns apart.
  task place_frames();
    longint tq[$];
    int sq[$];
    longint last = 0;
    for (int g = 0; g < ng; g++) begin
      longint st = nxt_cct[g];
      int s = nxt_sel[g];
      if (st < 0) continue;
      for (int k = 0; k < lists[g][s].size(); k++) begin
        if (has_ent(g, k)) begin
          tq.push_back(st + lists[g][s][k].interval / 2);
          sq.push_back(g);
        end
        st += lists[g][s][k].interval;
      end
    end
    for (int i = 0; i < tq.size(); i++)
      for (int j = i + 1; j < tq.size(); j++)
        if (tq[j] < tq[i]) begin
          longint tt = tq[i];
          int ss = sq[i];
          tq[i] = tq[j];
          sq[i] = sq[j];
          tq[j] = tt;
          sq[j] = ss;
        end
    fork
      begin
        foreach (tq[i]) begin
          if (tq[i] - last < 80) continue;
          last = tq[i];
          send_at(fr(sq[i], $urandom_range(128, 64)), tq[i]);
        end
      end
    join_none
  endtask

  // Status reads of both gates in turn until t_end and every change is done; a change still
  // pending 20 us after its ConfigChangeTime fails the step.
  task observe(longint t_end);
    bit busy = 1'b1;
    while (busy) begin
      int only = -1;
      busy = 1'b0;
      // Within 400 ns of the ConfigChangeTime of one gate only, only that gate is read (twice
      // the rate); both gates near theirs are both read.
      for (int g = 0; g < ng; g++)
        if (nxt_cct[g] >= 0 && ptp_now() > nxt_cct[g] - 400 && ptp_now() < nxt_cct[g] + 400)
          only = (only < 0) ? g : ng;
      if (only == ng) only = -1;
      // With tight, a gate already read late (its change still pending, or another list shown,
      // past its ConfigChangeTime + late_ns) is read alone until its change is taken, so that
      // its lateness is measured to one read.
      if (tight)
        for (int g = 0; g < ng; g++)
          if (only < 0 && nxt_cct[g] >= 0 && sw_last_notnew[g] >= late_ns) only = g;
      // With tight, a round of reads starts at the timed read of gate rot when it falls within
      // the round, so that gate is read first after its ConfigChangeTime.
      if (tight && only < 0 && tgt[rot].size() > 0 &&
          tgt[rot][0] < ptp_now() + rd_lat + ng * rd_dur) begin
        wait_ptp(tgt[rot][0] - rd_lat);
        void'(tgt[rot].pop_front());
      end
      for (int gi = 0; gi < ng; gi++) begin
        int g = (gi + rot) % ng;
        if (only >= 0 && only != g) continue;
        // A timed read whose time the next read would pass: wait for it.
        while (tgt[g].size() > 0 && tgt[g][0] < ptp_now() + rd_lat) void'(tgt[g].pop_front());
        if (tgt[g].size() > 0 && tgt[g][0] < ptp_now() + rd_lat + rd_dur) begin
          wait_ptp(tgt[g][0] - rd_lat);
          void'(tgt[g].pop_front());
        end
        read_status(g);
        // With tight, a late reading ends the round, so that the next one reads that gate
        // alone (above).
        if (tight && nxt_cct[g] >= 0 && sw_last_notnew[g] >= late_ns) break;
      end
      if (ptp_now() < t_end) busy = 1'b1;
      for (int g = 0; g < ng; g++)
        if (nxt_cct[g] >= 0) begin
          if (ptp_now() > nxt_cct[g] + 20_000) begin
            fail($sformatf("d %0d gate %0d: the change of ConfigChangeTime %0d still pending 20 us after it",
                           cur_d, g, nxt_cct[g]));
            nxt_cct[g] = -2;
          end else busy = 1'b1;
        end
    end
  endtask

  virtual task run();
    vg_frame probe[$];
    longint t_end;
    int ds[$];
    bit stop = 1'b0;
    int k;
    int tries;
    bit taken[int][NG];
    string untaken = "";
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    prefetch_ns = ((gateway ? 43 : 13) * 2560 + 999) / 1000;
    mon.keep_reads = 1'b1;
    make_lists();
    clear_psfp_counters();
    for (int g = 0; g < ng; g++) begin
      one_stream(g, g);
      pr.write_gate_admin(g, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0);
      nxt_cct[g] = -1;
    end
    for (int k = 0; k < 4; k++) probe.push_back(fr(k % ng, 64));
    measure_latency(probe);
    $display("INFO  %s: prefetch time %0d ns; gate 0 lists of %0d entries (cycles %0d, %0d ns), gate 1 of %0d (%0d, %0d ns)",
             name, prefetch_ns, lists[0][0].size(), cyc_of[0][0], cyc_of[0][1],
             lists[1][0].size(), cyc_of[1][0], cyc_of[1][1]);
    // Start from idle: list 0 of each gate, base time 12 us ahead.
    cur_d = -1;
    t_end = 0;
    for (int g = 0; g < ng; g++) begin
      pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
      write_entries(g, 0);
    end
    for (int g = 0; g < ng; g++) begin
      longint base = (ptp_now() / 1000 + 12) * 1000 + 37 * g;
      change(g, 0, base);
      if (base + cyc_of[g][0] > t_end) t_end = base + cyc_of[g][0];
    end
    // The first reading after each ConfigChangeTime (plus the tolerance) takes the list as
    // running; no reading before (the gates show their administrative state until then).
    begin
      longint t_on = (nxt_cct[0] > nxt_cct[1]) ? nxt_cct[0] : nxt_cct[1];
      wait_ptp(t_on + prefetch_ns + late_ns + 50);
    end
    observe(t_end + 500);
    for (int g = 0; g < ng; g++) check_banks(g, 1'b0);
    // The sweep.
    for (int d = 0; d <= 20; d++) ds.push_back(d);
    ds.push_back(-1);
    ds.push_back(-2);
    ds.push_back(-7);
    ds.push_back(-20);
    // A step with a change that ended before its time is run once more with the requests
    // aimed at 10 ns after an entry start, so that every d has its switches.
    k = 0;
    tries = 0;
    while (k < ds.size()) begin
      longint lim;
      int lost0 = n_lost;
      cur_d = ds[k];
      for (int g = 0; g < ng; g++) begin
        if (nxt_cct[g] != -1) stop = 1'b1;
      end
      if (stop) begin
        fail($sformatf("sweep stopped before d %0d: a change did not complete", cur_d));
        break;
      end
      for (int g = 0; g < ng; g++) write_entries(g, 1 - run_sel[g]);
      t_end = 0;
      for (int g = 0; g < ng; g++) begin
        longint off = (cur_d >= 0) ? cur_d : run_cyc[g] + cur_d;
        longint base = run_start[g] + off;
        longint thr = ptp_now() + 8 * wr_ns + 300;
        longint e_start;
        int w;
        // The request is aimed at rp ns after an entry start of the running list (rp 0 to 12
        // over the sweep), so that it meets every phase of an entry change.
        longint rp = (tries == 0) ? (5 * k + 7 * g) % 13 : 10;
        apply_ops(mon.cyc);
        w = pm.gwin_at(g, thr);
        e_start = (w >= 0 && w + 1 < pm.gtl[g].size()) ? pm.gtl[g][w+1].t0 : thr;
        lim = e_start + rp + pr.LEAD_NS + pr.res_slack_ns + 200;
        while (base < lim) base += run_cyc[g];
        change(g, 1 - run_sel[g], base, e_start + rp, e_start);
        if (base + cyc_of[g][1-run_sel[g]] > t_end) t_end = base + cyc_of[g][1-run_sel[g]];
      end
      place_frames();
      observe(t_end + 300);
      for (int g = 0; g < ng; g++) begin
        if (sw_cct[g] == 64'h7fff_ffff_ffff_ffff)
          $display("INFO  d %0d gate %0d: request %0d ns after an entry start (aimed %0d), change ended before its time, %0d status reads",
                   cur_d, g, req_phase[g], req_aim[g], step_reads[g]);
        else
          $display("INFO  d %0d gate %0d: request %0d ns after an entry start (aimed %0d), ConfigChangeTime %0d (cycle start + %0d), %0d status reads; old list read until +%0d ns, new list from +%0d ns",
                   cur_d, g, req_phase[g], req_aim[g], sw_cct[g],
                   (cur_d >= 0) ? cur_d : cyc_of[g][1-run_sel[g]] + cur_d, step_reads[g],
                   sw_last_old[g], sw_first_new[g]);
        if (sw_last_old[g] > worst_old) begin
          worst_old = sw_last_old[g];
          worst_old_d = cur_d;
        end
      end
      for (int g = 0; g < ng; g++) begin
        check_banks(g, sw_cct[g] == 64'h7fff_ffff_ffff_ffff);
        if (sw_cct[g] != 64'h7fff_ffff_ffff_ffff) taken[cur_d][g] = 1'b1;
      end
      if (n_lost > lost0 && tries == 0) tries = 1;
      else begin
        k++;
        tries = 0;
      end
    end
    // Two more cycles of the last lists.
    observe(ptp_now() + 2 * (run_cyc[0] > run_cyc[1] ? run_cyc[0] : run_cyc[1]));
    mon.keep_reads = 1'b0;
    psfp_drain();
    $display("INFO  %s: %0d status readings, %0d wrong; latest reading of an old list after a switch: +%0d ns (d %0d)",
             name, n_reads, n_bad, worst_old, worst_old_d);
    $display("INFO  %s: %0d config changes, %0d ended before their time; request ns after an entry start, those:%s; taken at their time:%s",
             name, n_changes, n_lost, lost_phases, took_phases);
    foreach (ds[i])
      for (int g = 0; g < ng; g++)
        if (!taken.exists(ds[i]) || !taken[ds[i]][g])
          untaken = {untaken, $sformatf(" d %0d gate %0d", ds[i], g)};
    if (untaken != "") begin
      $display("INFO  %s: switches never taken:%s", name, untaken);
      fail({"switches never taken (their checks after the switch not run):", untaken});
    end
    $display("INFO  %s: read latency %0d ns, read %0d ns, PSG_CTRL write latency %0d ns", name,
             rd_lat, rd_dur, ctrl_lat);
    report_psfp("switch sweep");
    check_counters("switch sweep");
    check_irq("switch sweep");
  endtask
endclass
