// Base of the stream filtering and policing tests: the RX-path test base (link partner on the
// RX PMA input, host RX slave and monitor) with the stream filtering model (vg_psfp_model),
// the RX MAC word monitor (vg_psfp_rxm_monitor, probe bound into vg_tsn_mac) and the host RX
// scoreboard of its own (vg_psfp_sb). Every frame the partner sends must appear, with the same
// octets and in the same order, on the RX MAC word stream; there it gets its decision times
// (unit page: the cycle of its word 1 and of its last word, plus the page's latencies) and
// the model's fates; the host RX frames are checked against them. Table entries are written
// through the register window (vg_psfp_regs) and reach the model at the cycle their command
// register write reached the unit (the probe's register request), so that each frame is
// decided with the tables it saw. Per-filter counters (window 0xD000) and interrupt causes 23
// and 24 are compared with the fates the scoreboard resolved.
class vg_psfp_op;
  typedef enum int {
    OP_SID,
    OP_FLT,
    OP_FLT_CLEAR,
    OP_MTR,
    OP_MTR_CLEAR,
    OP_GATE_ADMIN,
    OP_GATE_LIST,
    OP_GATE_CHANGE,
    OP_GATE_CLEAR,
    OP_CTRL,
    OP_RESET,
    OP_HARD_RESET
  } kind_e;
  kind_e kind;
  longint cyc;       // cycle (probe monitor) at which the unit takes it
  longint t;         // PTP time of that cycle (ns)
  int idx;
  vg_psfp_model::sid_t sid;
  vg_psfp_model::flt_t flt;
  vg_psfp_model::mtr_t mtr;
  vg_psfp_model::gate_t gate;
  vg_psfp_model::gce_t list[$];
  bit clr_a;
  bit clr_b;
  longint cct;

  function void apply(vg_psfp_model m);
    case (kind)
      OP_SID: m.sid[idx] = sid;
      OP_FLT: m.flt[idx] = flt;
      OP_FLT_CLEAR: m.clear_blocked(idx);
      OP_MTR:
      m.set_meter(idx, mtr.cir_m, mtr.cir_s, mtr.eir_m, mtr.eir_s, mtr.cbs, mtr.ebs, mtr.cf,
                  mtr.aware, mtr.drop_yellow, mtr.mafr_en, t);
      OP_MTR_CLEAR: m.clear_mafr(idx);
      OP_GATE_ADMIN:
      m.set_gate_admin(idx, gate.enabled, gate.admin_open, gate.admin_ipv_valid, gate.admin_ipv,
                       gate.inv_rx_en, gate.oct_en);
      OP_GATE_LIST:
      m.set_gate_list(idx, list, gate.admin_base, gate.admin_cycle, gate.admin_ext);
      OP_GATE_CHANGE: m.config_change(idx, cct);
      OP_GATE_CLEAR: m.clear_gate_closed(idx, clr_a, clr_b);
      OP_CTRL: begin
        m.en = clr_a;
        m.untagged_prio = idx;
      end
      OP_RESET: m.dp_reset(t);
      OP_HARD_RESET: begin
        m.reset();
        m.en = 1'b0;
        m.untagged_prio = 0;
      end
      default: ;
    endcase
  endfunction
endclass

class vg_psfp_probe;
  static virtual vg_psfp_probe_if vif;
endclass

class vg_psfp_test_base extends vg_rxp_test_base;
  vg_psfp_model       pm;
  vg_psfp_sb          psb;
  vg_psfp_rxm_monitor mon;
  vg_psfp_regs        pr;
  bit                 gateway;
  int                 n_sid;
  int                 n_flt;
  int                 n_gates;
  int                 n_gcl;
  int                 n_mtr;
  vg_frame            sent[$];       // frames given to the partner, not yet seen on rxm_*
  vg_psfp_op          ops[$];        // table changes in the order of their cycles
  longint             rxm_frames = 0;
  longint             rxm_mismatch = 0;
  // Ambiguity windows of table commits: a frame decided within this many cycles of a commit
  // may see the old or the new entry (unit page, "Register conventions": one or the other).
  int                 commit_window = 0;
  // Host RX frames received and their octets (for the rate measurements).
  longint             host_frames = 0;
  longint             host_octets = 0;
  bit                 predict_on = 1'b1;
  // Start decision time (ns) of every frame on the RX MAC stream, in order, and the PTP time
  // at which send_at() gave each frame to the partner.
  longint             t_hdr_q[$];
  longint             t_push[int];
  // Estimate of the time from send_at() to the frame's start decision (measure_latency()).
  longint             lat_est = 0;

  function new(string name, vg_env env);
    super.new(name, env);
    gateway = (env.num_classes == 8);
    n_sid = gateway ? VG_GW_PSFP_SID_ENTRIES : VG_SP_PSFP_SID_ENTRIES;
    n_flt = gateway ? VG_GW_PSFP_FILTERS : VG_SP_PSFP_FILTERS;
    n_gates = gateway ? VG_GW_PSFP_GATES : VG_SP_PSFP_GATES;
    n_gcl = gateway ? VG_GW_PSFP_GCL_ENTRIES : VG_SP_PSFP_GCL_ENTRIES;
    n_mtr = gateway ? VG_GW_PSFP_METERS : VG_SP_PSFP_METERS;
    pm = new(n_sid, n_flt, n_gates, n_gcl, n_mtr);
    // +MAX_PRINT=<n>: print more error lines (all are counted whatever it is).
    void'($value$plusargs("MAX_PRINT=%d", vg_report::max_print));
    // +PSFP_DEBUG: one DEBUG line per decided frame.
    if ($test$plusargs("PSFP_DEBUG")) vg_report::verbose = 1'b1;
    psb = new({name, "_psfp_sb"}, n_flt);
    pr = new(this);
  endfunction

  // ------------------------------------------------------------------ bring-up
  task start_psfp(bit s25g_i);
    if (vg_psfp_probe::vif == null) begin
      fail("no psfp probe (dv/tests/psfp/psfp_probe_bind.sv not compiled)");
      return;
    end
    mon = new("psfp_rxm_mon", vg_psfp_probe::vif);
    fork
      mon.run();
      predict();
    join_none
    bring_up(s25g_i);
    // Frames up to 9216 octets (with FCS) are good frames at the RX MAC.
    env.reg_write(16'h0014, 32'd9216);
    pr.write_ctrl(1'b1, 3'd0);
    psb.status_mask = env.model.status_mask() & ~16'h1;
  endtask

  // Host RX frames go to the psfp scoreboard after the FCS_ERR rule of the base.
  virtual task connect_rx();
    vg_frame a;
    forever begin
      env.rx_mon.out.get(a);
      rx_frames++;
      if (env.discard) begin
        if (reset_window) reset_frames.push_back(a);
        continue;
      end
      host_frames++;
      host_octets += longint'(a.data.size());
      check_fcs_dei(a);
      psb.check(a);
    end
  endtask

  // FCS_ERR clear on every host frame (the tests send good frames only): the octets pass zlib
  // crc32 as delivered, or, for a tagged frame with DEI set, with DEI clear (the unit sets DEI
  // on a yellow frame and delivers the FCS as received; the scoreboard checks that the frame
  // was yellow).
  function void check_fcs_dei(vg_frame a);
    bit ok = vg_crc::fcs_ok(a.data);
    if (!ok && vg_psfp_model::frame_tagged(a.data) && a.data[14][4]) begin
      vg_frame c = a.copy();
      c.data[14][4] = 1'b0;
      ok = vg_crc::fcs_ok(c.data);
    end
    if (!ok) fail($sformatf("host RX frame len %0d: FCS fails zlib crc32 (DEI set and clear)",
                            a.data.size()));
    if (a.status[0]) fail($sformatf("host RX frame len %0d: FCS_ERR set", a.data.size()));
  endfunction

  // ------------------------------------------------------------------ frames
  // A line frame from octets DA..payload (no FCS): FCS appended (zlib crc32).
  function vg_frame line_frame(const ref byte unsigned d[]);
    vg_frame f = new();
    f.data = new[d.size()] (d);
    vg_crc::append_fcs(f.data);
    f.smd = 8'hd5;
    return f;
  endfunction

  // A frame of size octets with FCS: DA, SA, an 802.1Q tag (tag 1; VID, PCP, DEI) or none.
  function vg_frame stream_frame(int size, bit [47:0] da, bit [47:0] sa, bit tag,
                                 bit [11:0] vid = 0, bit [2:0] pcp = 0, bit dei = 0);
    vg_frame f = new();
    f.data = new[size - 4];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) begin
      f.data[i] = da[47-8*i-:8];
      f.data[6+i] = sa[47-8*i-:8];
    end
    if (tag) begin
      f.data[12] = 8'h81;
      f.data[13] = 8'h00;
      f.data[14] = {pcp, dei, vid[11:8]};
      f.data[15] = vid[7:0];
      f.data[16] = 8'h88;
      f.data[17] = 8'hb5;
    end else begin
      f.data[12] = 8'h88;
      f.data[13] = 8'hb5;
    end
    vg_crc::append_fcs(f.data);
    f.smd = 8'hd5;
    return f;
  endfunction

  task send_frame(vg_frame w);
    sent.push_back(w);
    lp.framer.push(w);
  endtask

  // The stream frame set (dv/tests/cases/psfp_stream_frames.hex, Scapy) as line frames with
  // the FCS of the file, checked against the DPI zlib value; kinds[] gets the file's kinds.
  function void read_stream_set(ref vg_frame fs[$], ref string kinds[$]);
    vg_case_reader rd = new();
    vg_frame raw[$];
    void'(rd.read("dv/tests/cases/psfp_stream_frames.hex", raw));
    foreach (raw[i]) begin
      vg_frame w = line_frame(raw[i].data);
      int unsigned fcs = {w.data[w.data.size()-1], w.data[w.data.size()-2],
                          w.data[w.data.size()-3], w.data[w.data.size()-4]};
      if (fcs != rd.fcs_file[raw[i].id])
        fail($sformatf("stream set frame %0d: zlib FCS %08x, file %08x", i, fcs,
                       rd.fcs_file[raw[i].id]));
      fs.push_back(w);
      kinds.push_back(rd.kind_of[raw[i].id]);
    end
  endfunction

  // ------------------------------------------------------------------ prediction
  // Class of a frame whose gate entry has an IPV (unit page, "Classifier interface":
  // RXC_PCP_MAP[ipv], clamped to the classes of the configuration).
  function bit [2:0] ipv_class(bit [2:0] ipv);
    return env.model.clip_class(int'(env.model.pcp_map[3*ipv+:3]));
  endfunction

  // The host frame for fate r of line frame d (base: the RX path model's prediction). A yellow
  // tagged frame has DEI set and its FCS as received (unit page, "Classifier interface").
  function vg_frame host_for(const ref byte unsigned d[], input vg_psfp_model::res_t r);
    vg_frame w = new(1'b0);
    vg_frame h;
    if (!r.pass) return null;
    w.data = new[d.size()] (d);
    w.smd = 8'hd5;
    h = env.model.predict_rx(w);
    if (h == null) return null;
    if (r.yellow && vg_psfp_model::frame_tagged(h.data)) h.data[14][4] = 1'b1;
    if (r.ipv_valid) h.cls = ipv_class(r.ipv);
    return h;
  endfunction

  // Table changes queued with their cycle are applied to the model before the first frame
  // decided at or after that cycle.
  function void apply_ops(longint cyc);
    while (ops.size() > 0 && ops[0].cyc <= cyc) begin
      vg_psfp_op o = ops.pop_front();
      o.apply(pm);
    end
  endfunction

  task predict();
    vg_psfp_rxm_monitor::rx_t f;
    forever begin
      vg_psfp_exp e;
      vg_psfp_model::res_t alts[$];
      longint t_ga;
      longint t_hdr;
      longint t_chg;
      longint t_eof;
      longint c_hdr;
      bit     good;
      mon.out.get(f);
      if (!predict_on) continue;
      rxm_frames++;
      if (sent.size() == 0) begin
        rxm_mismatch++;
        fail($sformatf("RX MAC frame len %0d that the partner did not send", f.data.size()));
        continue;
      end
      begin
        vg_frame w = sent.pop_front();
        bit same = (w.data.size() == f.data.size());
        if (same) foreach (f.data[i]) if (f.data[i] != w.data[i]) same = 1'b0;
        if (!same) begin
          rxm_mismatch++;
          fail($sformatf("RX MAC frame %0d (len %0d) differs from the sent frame %0d (len %0d)",
                         f.seq, f.data.size(), w.id, w.data.size()));
        end
      end
      // A frame with a bad FCS has no end decision (unit page); the RX MAC's status says so.
      good = vg_crc::fcs_ok(f.data);
      c_hdr = f.cyc_w1 + pr.sid_cycles;
      t_ga = mon.time_at(f.cyc_w1 + pr.gate_a_cycles);
      t_hdr = mon.time_at(f.cyc_w1 + pr.gate_b_cycles);
      t_chg = mon.time_at(f.cyc_eof + pr.chg_cycles);
      t_eof = mon.time_at(f.cyc_eof + pr.mtr_cycles);
      t_hdr_q.push_back(t_hdr);
      // Table changes: those committed before the start decision are in effect; one within
      // commit_window cycles of it may or may not be (both fates are allowed).
      apply_ops(c_hdr - commit_window - 1);
      e = new();
      e.id = f.seq;
      e.t_hdr = t_hdr;
      e.t_eof = t_eof;
      if (commit_window > 0 && ops.size() > 0 && ops[0].cyc <= c_hdr + commit_window) begin
        vg_psfp_model::sid_t s_old[] = pm.sid;
        vg_psfp_model::flt_t f_old[] = pm.flt;
        vg_psfp_model::res_t r_old = pm.decide(f.data, t_hdr, t_chg, t_eof, good);
        vg_psfp_model::res_t r_new;
        pm.sid = s_old;
        pm.flt = f_old;
        apply_ops(c_hdr + commit_window);
        r_new = pm.decide(f.data, t_hdr, t_chg, t_eof, good);
        alts.push_back(r_old);
        if (r_new.pass != r_old.pass || r_new.ipv_valid != r_old.ipv_valid ||
            r_new.ipv != r_old.ipv || r_new.filter != r_old.filter)
          alts.push_back(r_new);
      end else begin
        apply_ops(c_hdr);
        pm.decide_alts(f.data, t_ga, t_hdr, t_chg, t_eof, good, alts);
      end
      if (vg_report::verbose) begin
        vg_psfp_model::res_t r0 = alts[0];
        int m = (r0.filter >= 0) ? pm.flt[r0.filter].meter : 0;
        vg_report::debug(name, $sformatf(
                         "frame %0d len %0d tci %02x%02x w1 %0d eof %0d t %0d/%0d/%0d: %s, filter %0d, fates %0d, meter %0d bc %0d be %0d",
                         f.seq, f.data.size(), f.data[14], f.data[15], f.cyc_w1, f.cyc_eof,
                         t_hdr, t_chg, t_eof, r0.reason, r0.filter, alts.size(), m,
                         pm.mtr[m].bc, pm.mtr[m].be));
      end
      foreach (alts[k]) begin
        e.res.push_back(alts[k]);
        e.host.push_back(host_for(f.data, alts[k]));
      end
      psb.add(e);
    end
  endtask

  // Queue a table change for the model at cycle cyc (from the probe) plus the page's commit
  // latency.
  function void queue_op(vg_psfp_op o, longint cyc);
    o.cyc = cyc + pr.commit_cycles;
    o.t = mon.time_at(cyc + pr.commit_cycles);
    if (o.t < 0) o.t = mon.time_at(cyc) + 3 * longint'(pr.commit_cycles);
    ops.push_back(o);
  endfunction

  // ------------------------------------------------------------------ phases
  // Wait until every frame sent has been decided and every host frame that can come has come.
  task psfp_drain(int quiet_cycles = 20000, longint max_cycles = 8_000_000);
    longint t0 = env.g_core.vif.cycles;
    while (!lp.framer.idle()) env.g_rxp.wait_cycles(32);
    while (sent.size() > 0 && env.g_core.vif.cycles - t0 < max_cycles) env.g_core.wait_cycles(64);
    if (sent.size() > 0)
      fail($sformatf("%0d sent frames never reached the RX MAC stream", sent.size()));
    env.g_core.wait_cycles(mon.lag + 64);
    begin
      longint last = host_frames;
      longint tq = env.g_core.vif.cycles;
      while (psb.outstanding() > 0 && env.g_core.vif.cycles - tq < quiet_cycles) begin
        env.g_core.wait_cycles(200);
        if (host_frames != last) begin
          last = host_frames;
          tq = env.g_core.vif.cycles;
        end
      end
    end
    env.g_core.wait_cycles(2000);
    psb.final_check();
  endtask

  // The six counters of every filter against the fates the scoreboard resolved.
  // match_sum: the design's MatchingFramesCount over all filters (last check_counters()).
  longint match_sum = 0;

  task check_counters(string phase);
    longint v[6];
    int bad = 0;
    string names[6] = '{"MatchingFrames", "PassingFrames", "NotPassingFrames", "PassingSDU",
                        "NotPassingSDU", "REDFrames"};
    match_sum = 0;
    for (int f = 0; f < n_flt; f++) begin
      pr.read_counters(f, v);
      match_sum += v[0];
      for (int k = 0; k < 6; k++) begin
        if (v[k] != psb.cnt[f][k]) begin
          bad++;
          fail($sformatf("%s: filter %0d %sCount = %0d, expected %0d", phase, f, names[k], v[k],
                         psb.cnt[f][k]));
        end
      end
      if (psb.cnt[f][0] > 0)
        $display("INFO  %s: filter %0d counters %0d %0d %0d %0d %0d %0d", phase, f, v[0], v[1],
                 v[2], v[3], v[4], v[5]);
    end
    $display("INFO  %s: counters of %0d filters read, %0d differ from the model", phase, n_flt,
             bad);
  endtask

  // Zero every filter's counters in the model's count (after the design's clear).
  task clear_psfp_counters();
    pr.clear_counters();
    foreach (psb.cnt[f]) foreach (psb.cnt[f][k]) psb.cnt[f][k] = 0;
  endtask

  // IRQ_CAUSE bits 23 (a filter became blocked) and 24 (a gate became closed) against the
  // events of the fates since the last check; both are cleared (W1C).
  task check_irq(string phase, bit allow_extra = 1'b0);
    bit [31:0] v;
    env.reg_read(16'h0020, v);
    if (v[23] != (psb.ev_blocked > 0))
      fail($sformatf("%s: IRQ_CAUSE.PSFP_FLT_BLOCKED = %0d, model events %0d", phase, v[23],
                     psb.ev_blocked));
    if (v[24] != (psb.ev_gate_closed > 0))
      fail($sformatf("%s: IRQ_CAUSE.PSFP_GATE_CLOSED = %0d, model events %0d", phase, v[24],
                     psb.ev_gate_closed));
    env.reg_write(16'h0020, 32'h0180_0000);
    psb.ev_blocked = 0;
    psb.ev_gate_closed = 0;
  endtask

  function void report_psfp(string phase);
    if (psb.report() != 0) fail({phase, ": stream filtering scoreboard"});
    $display("INFO  %s: %0d frames on the RX MAC stream, %0d differ from the sent frames", phase,
             rxm_frames, rxm_mismatch);
  endfunction

  // Give w to the partner when the PTP time is t - lat_est, so that its start decision falls
  // near t (within the partner's word and gearbox jitter, some ns).
  task send_at(vg_frame w, longint t);
    wait_ptp(t - lat_est);
    t_push[int'(rxm_frames) + sent.size()] = ptp_now();
    send_frame(w);
  endtask

  // lat_est from n single frames sent on an idle line: the largest time from the push to the
  // start decision. The frames are decided like any other (w_of gives them).
  task measure_latency(vg_frame w_of[$]);
    longint worst = 0;
    foreach (w_of[i]) begin
      int k = int'(rxm_frames) + sent.size();
      while (!lp.framer.idle() || sent.size() > 0) env.g_core.wait_cycles(16);
      env.g_core.wait_cycles($urandom_range(40, 1));
      t_push[k] = ptp_now();
      send_frame(w_of[i]);
      while (t_hdr_q.size() <= k) env.g_core.wait_cycles(8);
      if (t_hdr_q[k] - t_push[k] > worst) worst = t_hdr_q[k] - t_push[k];
    end
    lat_est = worst;
    $display("INFO  %s: partner push to start decision: %0d ns", name, lat_est);
  endtask

  // Current PTP time in ns from the probe.
  function longint ptp_now();
    return mon.now_ns();
  endfunction

  // Wait until the PTP time is at least t (ns).
  task wait_ptp(longint t);
    while (ptp_now() < t) env.g_core.wait_cycles(1);
  endtask
endclass
