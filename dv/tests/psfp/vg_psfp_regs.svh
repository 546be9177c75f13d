// Register access of the stream filtering tests: the psfp window (0xC000; unit page
// doc/uarch/psfp.rst, "Register map (window 0xC000, offsets 0x000..0x7FF)" and "Stream gates")
// and the per-filter counters (window 0xD000). Each table write fills the staging registers,
// then writes the entry's index to the write command; the model gets the same entry at the
// cycle in which the command's register request reached the unit (found in the probe's list
// of psfp window writes), so that every frame is predicted with the table it saw. Settings of
// the unit page that the model and the tests use are here too (decision cycles, commit window).
class vg_psfp_regs;
  vg_psfp_test_base t;

  // Window 0xC000, offsets 0x000..0x7FF.
  localparam bit [15:0] PSFP_CTRL = 16'hc000;
  localparam bit [15:0] PSFP_INFO = 16'hc004;
  localparam bit [15:0] PSFP_FLT_BLOCK = 16'hc008;
  localparam bit [15:0] PSFP_MTR_RED = 16'hc00c;
  localparam bit [15:0] SID_STG0 = 16'hc100;
  localparam bit [15:0] SID_STG1 = 16'hc104;
  localparam bit [15:0] SID_STG2 = 16'hc108;
  localparam bit [15:0] SID_WR = 16'hc10c;
  localparam bit [15:0] SID_RD = 16'hc110;
  localparam bit [15:0] SID_RB0 = 16'hc114;
  localparam bit [15:0] FLT_STG0 = 16'hc200;
  localparam bit [15:0] FLT_STG1 = 16'hc204;
  localparam bit [15:0] FLT_STG2 = 16'hc208;
  localparam bit [15:0] FLT_WR = 16'hc20c;
  localparam bit [15:0] FLT_RD = 16'hc210;
  localparam bit [15:0] FLT_RB0 = 16'hc214;
  localparam bit [15:0] MTR_STG0 = 16'hc300;
  localparam bit [15:0] MTR_STG1 = 16'hc304;
  localparam bit [15:0] MTR_STG2 = 16'hc308;
  localparam bit [15:0] MTR_STG3 = 16'hc30c;
  localparam bit [15:0] MTR_STG4 = 16'hc310;
  localparam bit [15:0] MTR_WR = 16'hc314;
  localparam bit [15:0] MTR_RD = 16'hc318;
  localparam bit [15:0] MTR_RB0 = 16'hc31c;

  // Decision cycles, counted from the cycle of the word on rxm_* (unit page, "Frame contexts
  // and decision pipeline" and "Stream gates"): identification entries read in h0 (word 1 +
  // 1); the gate query in gq (word 1 + 3) answers the current entry, which follows the time
  // bus "two edges after" (the bus of word 1 + 1), or three if the compare register and the
  // take of the entry are counted apart (the page names both: word 1 + 0), so either time is
  // allowed; the charge in e1 (eof + 1) sees the current interval of the bus of eof - 1. The
  // meter time: the page says the operation takes the PTP time "at each operation" and reads
  // the last time in m0 (eof + 3), but not which cycle's bus value the meter time counter
  // holds then (its input register and the counter delay it). Only differences of meter
  // times matter, but the PTP nanoseconds advance by 2 or 3 per cycle, so the cycle decides
  // 1 ns of refill. The tests take the bus of the eof cycle (e0, where the frame's length is
  // known); with that reading the stored buckets read back (MTR_RB5, MTR_RB6) equalled the
  // model's in psfp_meter_25g, with eof + 1 and eof + 2 they differed by 1 ns of refill.
  // +PSFP_MTR_CYCLES=<n> takes eof + n instead.
  int sid_cycles = 1;
  int gate_a_cycles = 0;
  int gate_b_cycles = 1;
  int chg_cycles = -1;
  int mtr_cycles = 0;
  // A write command's entry is in place from the end of its register access cycle (the
  // request, answered two cycles later): visible from the request + 1; a frame read in h0 or
  // h1 within commit_window cycles of that may see either entry.
  int commit_cycles = 1;
  int commit_window = 3;

  function new(vg_psfp_test_base t);
    this.t = t;
    void'($value$plusargs("PSFP_MTR_CYCLES=%d", mtr_cycles));
  endfunction

  // The cycle of the last psfp window write of data to offset off (probe); -1 if none.
  function longint req_cycle(bit [15:0] addr, bit [31:0] data);
    for (int i = t.mon.writes.size() - 1; i >= 0; i--)
      if (t.mon.writes[i].addr == addr[11:0] && t.mon.writes[i].data == data)
        return t.mon.writes[i].cyc;
    return -1;
  endfunction

  // Write the command register and queue the model's change at its cycle.
  task command(bit [15:0] addr, int idx, vg_psfp_op o);
    longint c;
    t.env.reg_write(addr, 32'(idx));
    c = req_cycle(addr, 32'(idx));
    if (c < 0) begin
      t.fail($sformatf("psfp write 0x%04x = %0d not seen on the register bus", addr, idx));
      c = t.mon.cyc;
    end
    o.idx = idx;
    t.queue_op(o, c);
  endtask

  // PSFP_CTRL: EN and DEF_PRIO.
  task write_ctrl(bit en, bit [2:0] def_prio);
    vg_psfp_op o = new();
    bit [31:0] v = 32'(en) | (32'(def_prio) << 1);
    t.env.reg_write(PSFP_CTRL, v);
    o.kind = vg_psfp_op::OP_CTRL;
    o.clr_a = en;
    o.idx = int'(def_prio);
    begin
      longint c = req_cycle(PSFP_CTRL, v);
      t.queue_op(o, (c < 0) ? t.mon.cyc : c);
    end
  endtask

  task write_sid(int i, bit valid, vg_psfp_model::sid_kind_e kind, bit [47:0] mac,
                 vg_psfp_model::tag_e tag_mode, bit [11:0] vid, int handle);
    vg_psfp_op o = new();
    bit [31:0] s0;
    bit [31:0] s1;
    bit [31:0] s2;
    for (int k = 0; k < 4; k++) s0[8*k+:8] = mac[47-8*k-:8];
    s1 = 0;
    s1[7:0] = mac[15:8];
    s1[15:8] = mac[7:0];
    s1[16] = (kind == vg_psfp_model::SID_SMAC_VLAN);
    s1[18:17] = 2'(int'(tag_mode));
    s1[31] = valid;
    s2 = {16'(handle), 4'h0, vid};
    t.env.reg_write(SID_STG0, s0);
    t.env.reg_write(SID_STG1, s1);
    t.env.reg_write(SID_STG2, s2);
    o.kind = vg_psfp_op::OP_SID;
    o.sid = '{valid: valid, kind: kind, mac: mac, tag_mode: tag_mode, vid: vid, handle: handle};
    command(SID_WR, i, o);
  endtask

  // gate < 0: no gate (GATE_EN 0).
  task write_filter(int i, bit valid, bit handle_wild, int handle, bit prio_wild,
                    bit [2:0] prio, int gate, int max_sdu, bit meter_en, int meter,
                    bit block_en);
    vg_psfp_op o = new();
    bit [31:0] s0 = {valid, 10'h0, prio_wild, prio, handle_wild, 16'(handle)};
    bit [31:0] s1 = {15'h0, block_en, 2'b0, 14'(max_sdu)};
    bit [31:0] s2 = {16'h0, meter_en, 3'h0, 4'(meter), gate >= 0, 4'h0, 3'((gate < 0) ? 0 : gate)};
    t.env.reg_write(FLT_STG0, s0);
    t.env.reg_write(FLT_STG1, s1);
    t.env.reg_write(FLT_STG2, s2);
    o.kind = vg_psfp_op::OP_FLT;
    o.flt = '{valid: valid, handle_wild: handle_wild, handle: handle, prio_wild: prio_wild,
              prio: prio, gate_en: gate >= 0, gate: (gate < 0) ? 0 : gate, max_sdu: max_sdu,
              meter_en: meter_en, meter: meter, block_en: block_en, blocked: 1'b0};
    command(FLT_WR, i, o);
  endtask

  // Rates in bit/s, bursts in octets; the rates are written in the normalized register form.
  task write_meter(int m, longint cir, longint cbs, longint eir, longint ebs, bit cf,
                   bit aware, bit drop_yellow, bit mark_red_en);
    vg_psfp_op o = new();
    int cm;
    int cs;
    int em;
    int es;
    vg_psfp_model::rate_reg(cir, cm, cs);
    vg_psfp_model::rate_reg(eir, em, es);
    t.env.reg_write(MTR_STG0, {11'h0, 5'(cs), 16'(cm)});
    t.env.reg_write(MTR_STG1, {11'h0, 5'(es), 16'(em)});
    t.env.reg_write(MTR_STG2, 32'(cbs));
    t.env.reg_write(MTR_STG3, 32'(ebs));
    t.env.reg_write(MTR_STG4, {28'h0, mark_red_en, drop_yellow, aware, cf});
    o.kind = vg_psfp_op::OP_MTR;
    o.mtr.cir_m = cm;
    o.mtr.cir_s = cs;
    o.mtr.eir_m = em;
    o.mtr.eir_s = es;
    o.mtr.cbs = cbs;
    o.mtr.ebs = ebs;
    o.mtr.cf = cf;
    o.mtr.aware = aware;
    o.mtr.drop_yellow = drop_yellow;
    o.mtr.mafr_en = mark_red_en;
    command(MTR_WR, m, o);
  endtask

  // The design's stored buckets of meter m (MTR_RB5, MTR_RB6 after MTR_RD: 1/256 octet, as
  // stored by the last operation, before any refill) against the model's.
  task expect_buckets(int m, string what);
    bit [31:0] bc;
    bit [31:0] be;
    t.env.reg_write(MTR_RD, 32'(m));
    t.env.reg_read(MTR_RB0 + 16'h14, bc);
    t.env.reg_read(MTR_RB0 + 16'h18, be);
    if (longint'(bc) != t.pm.mtr[m].bc || longint'(be) != t.pm.mtr[m].be)
      t.fail($sformatf("%s: meter %0d buckets %0d, %0d (1/256 octet), model %0d, %0d", what, m,
                       bc, be, t.pm.mtr[m].bc, t.pm.mtr[m].be));
  endtask

  // PSFP_FLT_BLOCK bit f.
  task expect_blocked(int f, bit exp, string what);
    bit [31:0] v;
    t.env.reg_read(PSFP_FLT_BLOCK, v);
    if (v[f] != exp) t.fail($sformatf("%s: PSFP_FLT_BLOCK bit %0d = %0d, expected %0d", what, f,
                                      v[f], exp));
  endtask

  task clear_blocked(int f);
    vg_psfp_op o = new();
    t.env.reg_write(PSFP_FLT_BLOCK, 32'h1 << f);
    o.kind = vg_psfp_op::OP_FLT_CLEAR;
    begin
      longint c = req_cycle(PSFP_FLT_BLOCK, 32'h1 << f);
      o.idx = f;
      t.queue_op(o, (c < 0) ? t.mon.cyc : c);
    end
  endtask

  task expect_mark_red(int m, bit exp, string what);
    bit [31:0] v;
    t.env.reg_read(PSFP_MTR_RED, v);
    if (v[m] != exp) t.fail($sformatf("%s: PSFP_MTR_RED bit %0d = %0d, expected %0d", what, m,
                                      v[m], exp));
  endtask

  task clear_mark_red(int m);
    vg_psfp_op o = new();
    t.env.reg_write(PSFP_MTR_RED, 32'h1 << m);
    o.kind = vg_psfp_op::OP_MTR_CLEAR;
    begin
      longint c = req_cycle(PSFP_MTR_RED, 32'h1 << m);
      o.idx = m;
      t.queue_op(o, (c < 0) ? t.mon.cyc : c);
    end
  endtask

  // Read-back of an identification entry, a filter and a meter against what was written.
  task expect_sid(int i, vg_psfp_model::sid_t e, string what);
    bit [31:0] v[3];
    t.env.reg_write(SID_RD, 32'(i));
    for (int k = 0; k < 3; k++) t.env.reg_read(SID_RB0 + 16'(4 * k), v[k]);
    if (v[1][31] != e.valid || (e.valid && (v[2][31:16] != 16'(e.handle) || v[2][11:0] != e.vid)))
      t.fail($sformatf("%s: SID_RB of entry %0d = %08x %08x %08x", what, i, v[0], v[1], v[2]));
  endtask

  // ------------------------------------------------------------------ stream gates
  // (0xC800..0xCFFF: registers page, "psfp window, stream gates"; unit page, "Stream gates")
  localparam bit [15:0] PSG_BLOCK = 16'hc800;
  localparam bit [15:0] PSG_STRIDE = 16'h0080;
  localparam bit [15:0] PSG_CTRL = 16'h000;
  localparam bit [15:0] PSG_STATUS = 16'h004;
  localparam bit [15:0] PSG_ADMIN_LEN = 16'h008;
  localparam bit [15:0] PSG_ADMIN_BASE_NS = 16'h00c;
  localparam bit [15:0] PSG_ADMIN_BASE_S_LO = 16'h010;
  localparam bit [15:0] PSG_ADMIN_BASE_S_HI = 16'h014;
  localparam bit [15:0] PSG_ADMIN_CYCLE = 16'h018;
  localparam bit [15:0] PSG_ADMIN_CYC_EXT = 16'h01c;
  localparam bit [15:0] PSG_CCT_NS = 16'h038;
  localparam bit [15:0] PSG_CCT_S_LO = 16'h03c;
  localparam bit [15:0] PSG_CCT_S_HI = 16'h040;
  localparam bit [15:0] PSG_ENT_CTRL = 16'hcc04;
  localparam bit [15:0] PSG_ENT_INTERVAL = 16'hcc08;
  localparam bit [15:0] PSG_ENT_OCTMAX = 16'hcc0c;
  localparam bit [15:0] PSG_ENT_WR = 16'hcc10;
  // ConfigChangeTime is resolved from the time at the start of the resolution plus
  // VG_PSFP_GCL_LEAD_NS (unit page, "Config change and starts"); the resolution starts within
  // a few cycles of the PSG_CTRL request (one resolver for all gates, idle in these tests):
  // up to res_slack_ns later.
  localparam longint LEAD_NS = 8192;
  longint res_slack_ns = 400;
  bit [31:0] psg_ctrl[8];
  longint adm_base[8];
  longint adm_cycle[8];

  function bit [15:0] gate_reg(int g, bit [15:0] off);
    return PSG_BLOCK + PSG_STRIDE * 16'(g) + off;
  endfunction

  // PSG_CTRL without CONFIG_CHANGE: enable, admin state and IPV, the closed-state enables.
  task write_gate_admin(int g, bit enabled, bit admin_open, bit ipv_valid, bit [2:0] ipv,
                        bit inv_rx_en, bit oct_en);
    vg_psfp_op o = new();
    bit [31:0] v = 32'(enabled) | (32'(admin_open) << 4) | (32'(ipv_valid) << 5) |
        (32'(ipv) << 8) | (32'(inv_rx_en) << 12) | (32'(oct_en) << 13);
    longint c;
    t.env.reg_write(gate_reg(g, PSG_CTRL), v);
    psg_ctrl[g] = v;
    c = req_cycle(gate_reg(g, PSG_CTRL), v);
    o.kind = vg_psfp_op::OP_GATE_ADMIN;
    o.gate.enabled = enabled;
    o.gate.admin_open = admin_open;
    o.gate.admin_ipv_valid = ipv_valid;
    o.gate.admin_ipv = ipv;
    o.gate.inv_rx_en = inv_rx_en;
    o.gate.oct_en = oct_en;
    o.idx = g;
    t.queue_op(o, (c < 0) ? t.mon.cyc : c);
  endtask

  // The administrative list and its times (base time in ns of PTP time).
  task write_gate_list(int g, vg_psfp_model::gce_t l[$], longint base, longint cycle,
                       longint ext);
    vg_psfp_op o = new();
    longint sec = base / 64'd1_000_000_000;
    t.env.reg_write(gate_reg(g, PSG_ADMIN_LEN), 32'(l.size()));
    t.env.reg_write(gate_reg(g, PSG_ADMIN_BASE_NS), 32'(base % 64'd1_000_000_000));
    t.env.reg_write(gate_reg(g, PSG_ADMIN_BASE_S_LO), sec[31:0]);
    t.env.reg_write(gate_reg(g, PSG_ADMIN_BASE_S_HI), {16'h0, sec[47:32]});
    t.env.reg_write(gate_reg(g, PSG_ADMIN_CYCLE), 32'(cycle));
    t.env.reg_write(gate_reg(g, PSG_ADMIN_CYC_EXT), 32'(ext));
    foreach (l[k]) begin
      t.env.reg_write(PSG_ENT_CTRL, 32'(l[k].open) | (32'(l[k].ipv_valid) << 1) |
                      (32'(l[k].ipv) << 2) | (32'(l[k].octet_max > 0) << 5));
      t.env.reg_write(PSG_ENT_INTERVAL, 32'(l[k].interval));
      t.env.reg_write(PSG_ENT_OCTMAX, 32'(l[k].octet_max));
      t.env.reg_write(PSG_ENT_WR, 32'(k) | (32'(g) << 8));
    end
    adm_base[g] = base;
    adm_cycle[g] = cycle;
    o.kind = vg_psfp_op::OP_GATE_LIST;
    o.list = l;
    o.gate.admin_base = base;
    o.gate.admin_cycle = cycle;
    o.gate.admin_ext = ext;
    o.idx = g;
    t.queue_op(o, t.mon.cyc);
  endtask

  // ConfigChange (PSG_CTRL with CONFIG_CHANGE and GATE_ENABLE); the ConfigChangeTime read
  // back (PSG_CCT_*, once CCT_VALID) must be the model's for a resolution at the request's
  // time plus the lead, up to res_slack_ns later; the model installs the list at it.
  task config_change(int g);
    vg_psfp_op o = new();
    bit [31:0] v = psg_ctrl[g] | 32'h3;
    bit [31:0] st;
    bit [31:0] ns;
    bit [31:0] slo;
    bit [31:0] shi;
    longint c;
    longint t_req;
    longint lo;
    longint hi;
    longint cct;
    int n = 0;
    t.env.reg_write(gate_reg(g, PSG_CTRL), v);
    c = req_cycle(gate_reg(g, PSG_CTRL), v);
    if (c < 0) c = t.mon.cyc;
    t_req = t.mon.time_at(c);
    do begin
      t.env.reg_read(gate_reg(g, PSG_STATUS), st);
      n++;
    end while (!st[21] && st[20] && n < 200);
    t.env.reg_read(gate_reg(g, PSG_CCT_NS), ns);
    t.env.reg_read(gate_reg(g, PSG_CCT_S_LO), slo);
    t.env.reg_read(gate_reg(g, PSG_CCT_S_HI), shi);
    cct = longint'({shi[15:0], slo}) * 64'd1_000_000_000 + longint'(ns[29:0]);
    lo = vg_psfp_model::cct_of(adm_base[g], adm_cycle[g], t_req + LEAD_NS);
    hi = vg_psfp_model::cct_of(adm_base[g], adm_cycle[g], t_req + LEAD_NS + res_slack_ns);
    if (!st[21] && st[20])
      t.fail($sformatf("gate %0d: CCT_VALID not set after the config change (status %08x)", g,
                       st));
    else if (cct != lo && cct != hi) begin
      t.fail($sformatf("gate %0d: ConfigChangeTime %0d ns, expected %0d (or %0d), request at %0d",
                       g, cct, lo, hi, t_req));
      cct = lo;
    end
    $display("INFO  gate %0d: config change requested at %0d ns, ConfigChangeTime %0d ns", g,
             t_req, cct);
    o.kind = vg_psfp_op::OP_GATE_CHANGE;
    o.idx = g;
    o.cct = cct;
    t.queue_op(o, c);
  endtask

  task clear_gate(int g, bit inv_rx, bit oct);
    vg_psfp_op o = new();
    bit [31:0] v = (32'(inv_rx) << 16) | (32'(oct) << 17);
    longint c;
    t.env.reg_write(gate_reg(g, PSG_STATUS), v);
    c = req_cycle(gate_reg(g, PSG_STATUS), v);
    o.kind = vg_psfp_op::OP_GATE_CLEAR;
    o.idx = g;
    o.clr_a = inv_rx;
    o.clr_b = oct;
    t.queue_op(o, (c < 0) ? t.mon.cyc : c);
  endtask

  task expect_gate_closed(int g, bit inv_rx, bit oct, string what);
    bit [31:0] v;
    t.env.reg_read(gate_reg(g, PSG_STATUS), v);
    if (v[16] != inv_rx || v[17] != oct)
      t.fail($sformatf("%s: gate %0d CLOSED_INV_RX %0d CLOSED_OCT %0d, expected %0d %0d", what,
                       g, v[16], v[17], inv_rx, oct));
  endtask

  // ------------------------------------------------------------------ counters (0xD000)
  // Counter k of filter f: low word at 0xD000 + 0x40 f + 8 k, high word + 4 (latched by the
  // low-word read); STATS_CMD.CLEAR clears them with every other counter.
  task read_counters(int f, output longint v[6]);
    for (int k = 0; k < 6; k++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      bit [15:0] a = 16'hd000 + 16'(64 * f) + 16'(8 * k);
      t.env.reg_read(a, lo);
      t.env.reg_read(a + 16'h4, hi);
      v[k] = longint'({hi, lo});
    end
  endtask

  task clear_counters();
    t.stats_clear();
  endtask
endclass
