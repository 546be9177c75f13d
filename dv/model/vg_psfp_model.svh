// Transaction-level model of per-stream filtering and policing (IEEE 802.1Q "Per-stream
// filtering and policing": stream filters, stream gates, flow meters; stream identification
// after IEEE 802.1CB: null stream identification and source MAC and VLAN stream
// identification), written from doc/interfaces.rst (section "Stream filtering and policing,
// psfp beside the classifier") and doc/uarch/psfp.rst (identification, filter rules, the
// processing order, the meter arithmetic, the statistics flags). Tables are set through the
// set_*() functions, which the tests call at the cycle their write command reached the unit.
// decide() takes one received frame (octets DA to FCS) with its decision times (PTP time in ns
// of the gate query and of the meter operation, as the unit page defines them) and returns the
// frame's fate: discarded or passed, with DEI set on a passed yellow frame and the IPV of the
// gate's entry for its RX queue class; it keeps the state the unit keeps (blocked filters,
// gate closed states, interval octets, meter buckets, MarkAllFramesRed) and gives the
// per-filter counter flags (VG_STP_* of vg_sideband.vh).
// Processing order (unit page, "Per filter"): blocked at the start; the gate query at the
// start (a closed answer discards the frame and, with GateClosedDueToInvalidRxEnable, closes
// the gate); the maximum SDU size at the end (before the gate's verdict in the counters); the
// interval octet charge; the meter.
// Where the unit page's timing of the gate state leaves a frame at an exact entry boundary
// undecided (a query may see the bus time of one of two cycles), decide_alts() returns both
// fates; the test resolves the fate from what the host receives.
class vg_psfp_model;
  // Stream identification functions (IEEE 802.1CB, 6.4 and 6.5).
  typedef enum int {
    SID_NULL = 0,      // destination MAC and VLAN
    SID_SMAC_VLAN = 1  // source MAC and VLAN
  } sid_kind_e;
  // The "tagged" parameter of both functions (IEEE 802.1CB, stream identification).
  typedef enum int {
    TAG_TAGGED = 1,    // frames with a VLAN tag whose VID is vid
    TAG_PRIORITY = 2,  // untagged or priority-tagged (VID 0) frames
    TAG_ALL = 3        // every frame (vid is not compared)
  } tag_e;

  typedef struct {
    bit        valid;
    sid_kind_e kind;
    bit [47:0] mac;
    tag_e      tag_mode;
    bit [11:0] vid;
    int        handle;
  } sid_t;

  typedef struct {
    bit valid;
    bit handle_wild;
    int handle;
    bit prio_wild;
    bit [2:0] prio;
    bit gate_en;
    int gate;
    int max_sdu;     // 0: no limit
    bit meter_en;
    int meter;
    bit block_en;    // StreamBlockedDueToOversizeFrameEnable
    bit blocked;     // StreamBlockedDueToOversizeFrame
  } flt_t;

  typedef struct {
    bit       open;
    bit       ipv_valid;
    bit [2:0] ipv;
    longint   interval;
    longint   octet_max;  // 0: no octet limit (IntervalOctetMax not set)
  } gce_t;

  // One interval of a gate's timeline: [t0, t1) with the entry's values; tag counts the
  // interval by its start time (the unit page's ga_intv changes at every entry change); idx is
  // the entry's index in its list (PSG_STATUS current entry index), -1 for the admin state.
  typedef struct {
    longint   t0;
    longint   t1;
    bit       open;
    bit       ipv_valid;
    bit [2:0] ipv;
    longint   octet_max;
    longint   tag;
    int       idx;
  } gwin_t;

  typedef struct {
    bit       enabled;        // PSFPGateEnabled
    bit       admin_open;     // PSFPAdminGateStates
    bit       admin_ipv_valid;
    bit [2:0] admin_ipv;
    gce_t     admin[$];
    longint   admin_base;
    longint   admin_cycle;
    longint   admin_ext;
    bit       inv_rx_en;      // GateClosedDueToInvalidRxEnable
    bit       inv_rx;         // GateClosedDueToInvalidRx
    bit       oct_en;         // GateClosedDueToOctetsExceededEnable
    bit       oct_exc;        // GateClosedDueToOctetsExceeded
  } gate_t;

  // Meter (unit page, "Meter arithmetic"): rates as mantissa and shift (octets per ns =
  // m * 2^-s), bursts in octets, buckets in 1/256 octet, last time in ns.
  typedef struct {
    int     cir_m;
    int     cir_s;
    int     eir_m;
    int     eir_s;
    longint cbs;
    longint ebs;
    bit     cf;           // coupling flag
    bit     aware;        // colour-aware: DEI 1 is yellow on arrival
    bit     drop_yellow;  // DropOnYellow
    bit     mafr_en;      // MarkAllFramesRedEnable
    bit     mafr;         // MarkAllFramesRed
    longint bc;
    longint be;
    longint t_last;
  } mtr_t;

  // The fate of one frame.
  typedef struct {
    int       handle;    // -1: no stream
    int       filter;    // -1: no filter
    bit       pass;
    bit       yellow;    // passed yellow: DEI set on the way to the host
    bit       ipv_valid;
    bit [2:0] ipv;
    bit [7:0] flags;     // VG_STP_* (only with a filter)
    bit       ev_blocked;      // the filter became blocked (interrupt cause 23)
    bit       ev_gate_closed;  // a gate closed state was set (interrupt cause 24)
    string    reason;
  } res_t;

  localparam int STP_MATCH = 0;
  localparam int STP_PASS = 1;
  localparam int STP_GATE_DROP = 2;
  localparam int STP_SDU_PASS = 3;
  localparam int STP_SDU_DROP = 4;
  localparam int STP_RED = 5;

  int n_sid;
  int n_flt;
  int n_gates;
  int n_gcl;
  int n_mtr;
  sid_t sid[];
  flt_t flt[];
  gate_t gate[];
  mtr_t mtr[];
  // Installed (operational) lists per gate: the lists in order with their config change
  // times; gtl[] the timeline built from them.
  gce_t  oper_list[][$][$];
  longint oper_cycle[][$];
  longint oper_ext[][$];
  longint oper_change[][$];
  gwin_t gtl[][$];
  longint gtl_from[];
  longint gtl_to[];
  // Interval octets charged so far, by gate and interval tag.
  longint charged[][longint];

  // PSFP_CTRL.EN (0: every frame passes unchanged) and DEF_PRIO (the priority of an untagged
  // frame for the filter's priority match).
  bit en = 1'b0;
  int untagged_prio = 0;

  function new(int n_sid, int n_flt, int n_gates, int n_gcl, int n_mtr);
    this.n_sid = n_sid;
    this.n_flt = n_flt;
    this.n_gates = n_gates;
    this.n_gcl = n_gcl;
    this.n_mtr = n_mtr;
    sid = new[n_sid];
    flt = new[n_flt];
    gate = new[n_gates];
    mtr = new[n_mtr];
    oper_list = new[n_gates];
    oper_cycle = new[n_gates];
    oper_ext = new[n_gates];
    oper_change = new[n_gates];
    gtl = new[n_gates];
    gtl_from = new[n_gates];
    gtl_to = new[n_gates];
    charged = new[n_gates];
    reset();
  endfunction

  // The state after a reset of the unit: every entry invalid, gates disabled and open with no
  // IPV, meters not started.
  function void reset();
    foreach (sid[i]) sid[i] = '{valid: 0, kind: SID_NULL, mac: 0, tag_mode: TAG_ALL, vid: 0,
                                handle: 0};
    foreach (flt[i]) flt[i] = '{valid: 0, handle_wild: 0, handle: 0, prio_wild: 0, prio: 0,
                                gate_en: 0, gate: 0, max_sdu: 0, meter_en: 0, meter: 0,
                                block_en: 0, blocked: 0};
    foreach (gate[g]) begin
      gate[g].enabled = 1'b0;
      gate[g].admin_open = 1'b1;
      gate[g].admin_ipv_valid = 1'b0;
      gate[g].admin_ipv = 0;
      gate[g].admin.delete();
      gate[g].admin_base = 0;
      gate[g].admin_cycle = 0;
      gate[g].admin_ext = 0;
      gate[g].inv_rx_en = 1'b0;
      gate[g].inv_rx = 1'b0;
      gate[g].oct_en = 1'b0;
      gate[g].oct_exc = 1'b0;
      oper_list[g].delete();
      oper_cycle[g].delete();
      oper_ext[g].delete();
      oper_change[g].delete();
      gtl[g].delete();
      gtl_from[g] = 0;
      gtl_to[g] = 0;
      charged[g].delete();
    end
    foreach (mtr[m]) mtr[m] = '{cir_m: 0, cir_s: 0, eir_m: 0, eir_s: 0, cbs: 0, ebs: 0, cf: 0,
                                aware: 0, drop_yellow: 0, mafr_en: 0, mafr: 0, bc: 0, be: 0,
                                t_last: 0};
  endfunction

  // A datapath reset (unit page, register map): blocked and MarkAllFramesRed states, buckets
  // (empty, last time zero), gate closed states and interval octets; the tables stay.
  function void dp_reset(longint t_now);
    foreach (flt[i]) flt[i].blocked = 1'b0;
    foreach (mtr[m]) begin
      mtr[m].mafr = 1'b0;
      mtr[m].bc = 0;
      mtr[m].be = 0;
      mtr[m].t_last = t_now;
    end
    foreach (gate[g]) begin
      gate[g].inv_rx = 1'b0;
      gate[g].oct_exc = 1'b0;
      charged[g].delete();
      oper_list[g].delete();
      oper_cycle[g].delete();
      oper_ext[g].delete();
      oper_change[g].delete();
      gtl[g].delete();
    end
  endfunction

  // ---------------------------------------------------------------- table settings
  function void set_sid(int i, bit valid, sid_kind_e kind, bit [47:0] mac, tag_e tag_mode,
                        bit [11:0] vid, int handle);
    sid[i] = '{valid: valid, kind: kind, mac: mac, tag_mode: tag_mode, vid: vid, handle: handle};
  endfunction

  // The write command also clears the filter's blocked state (unit page, FLT_WR).
  function void set_filter(int i, bit valid, bit handle_wild, int handle, bit prio_wild,
                           bit [2:0] prio, bit gate_en, int gate_i, int max_sdu, bit meter_en,
                           int meter, bit block_en);
    flt[i].valid = valid;
    flt[i].gate_en = gate_en;
    flt[i].blocked = 1'b0;
    flt[i].handle_wild = handle_wild;
    flt[i].handle = handle;
    flt[i].prio_wild = prio_wild;
    flt[i].prio = prio;
    flt[i].gate = gate_i;
    flt[i].max_sdu = max_sdu;
    flt[i].meter_en = meter_en;
    flt[i].meter = meter;
    flt[i].block_en = block_en;
  endfunction

  function void clear_blocked(int i);
    flt[i].blocked = 1'b0;
  endfunction

  // The rate register value (mantissa, shift) of a rate in bit/s, normalized: the largest
  // shift (up to 31) whose mantissa fits 16 bits (unit page, "Meter arithmetic": rate =
  // m * 2^-s octets per ns, 1 octet/ns = 8 Gb/s), rounded to the nearest mantissa.
  static function void rate_reg(longint bps, output int m, output int sh);
    real r = real'(bps) / 8.0e9;
    real p = 1.0;
    real p_best = 1.0;
    sh = 0;
    for (int k = 0; k <= 31; k++) begin
      if (r * p < 65535.5) begin
        sh = k;
        p_best = p;
      end
      p = p * 2.0;
    end
    m = int'(r * p_best + 0.5);
    if (m > 65535) m = 65535;
  endfunction

  // The rate in bit/s of a register value.
  static function real rate_bps(int m, int sh);
    real p = 1.0;
    for (int k = 0; k < sh; k++) p = p * 2.0;
    return real'(m) * 8.0e9 / p;
  endfunction

  // A meter write command at PTP time t: the entry, both buckets full, last time t,
  // MarkAllFramesRed cleared (unit page, MTR_WR).
  function void set_meter(int m, int cir_m, int cir_s, int eir_m, int eir_s, longint cbs,
                          longint ebs, bit cf, bit aware, bit drop_yellow, bit mafr_en,
                          longint t);
    mtr[m].cir_m = cir_m;
    mtr[m].cir_s = cir_s;
    mtr[m].eir_m = eir_m;
    mtr[m].eir_s = eir_s;
    mtr[m].cbs = cbs;
    mtr[m].ebs = ebs;
    mtr[m].cf = cf;
    mtr[m].aware = aware;
    mtr[m].drop_yellow = drop_yellow;
    mtr[m].mafr_en = mafr_en;
    mtr[m].mafr = 1'b0;
    mtr[m].bc = cbs * 256;
    mtr[m].be = ebs * 256;
    mtr[m].t_last = t;
  endfunction

  function void clear_mafr(int m);
    mtr[m].mafr = 1'b0;
  endfunction

  function void set_gate_admin(int g, bit enabled, bit admin_open, bit ipv_valid, bit [2:0] ipv,
                               bit inv_rx_en, bit oct_en);
    gate[g].enabled = enabled;
    gate[g].admin_open = admin_open;
    gate[g].admin_ipv_valid = ipv_valid;
    gate[g].admin_ipv = ipv;
    gate[g].inv_rx_en = inv_rx_en;
    gate[g].oct_en = oct_en;
    if (!enabled) begin
      oper_list[g].delete();
      oper_cycle[g].delete();
      oper_ext[g].delete();
      oper_change[g].delete();
    end
  endfunction

  function void set_gate_list(int g, gce_t l[$], longint base, longint cycle, longint ext);
    gate[g].admin = l;
    gate[g].admin_base = base;
    gate[g].admin_cycle = cycle;
    gate[g].admin_ext = ext;
  endfunction

  function void clear_gate_closed(int g, bit inv_rx, bit oct);
    if (inv_rx) gate[g].inv_rx = 1'b0;
    if (oct) gate[g].oct_exc = 1'b0;
  endfunction

  // ConfigChangeTime for a resolution at time now (IEEE 802.1Q SetConfigChangeTime; the unit
  // page adds a lead: now is the resolution's time plus 8,192 ns): the admin base time when it
  // is not before now, else the first base time + k x cycle time at or after now.
  static function longint cct_of(longint base, longint cycle, longint now);
    longint n;
    if (base >= now || cycle <= 0) return base;
    n = (now - base + cycle - 1) / cycle;
    return base + n * cycle;
  endfunction

  // ConfigChange with ConfigChangeTime c: the admin list is installed at c.
  function void config_change(int g, longint c);
    gce_t l[$];
    foreach (gate[g].admin[i]) l.push_back(gate[g].admin[i]);
    oper_list[g].push_back(l);
    oper_cycle[g].push_back(gate[g].admin_cycle);
    oper_ext[g].push_back(gate[g].admin_ext);
    oper_change[g].push_back(c);
    gtl[g].delete();
  endfunction

  // Withdraws the last config change of gate g: a test that has found (and reported) that the
  // unit did not take a change follows the unit's list from there on.
  function void cancel_last_change(int g);
    if (oper_change[g].size() == 0) return;
    void'(oper_list[g].pop_back());
    void'(oper_cycle[g].pop_back());
    void'(oper_ext[g].pop_back());
    void'(oper_change[g].pop_back());
    gtl[g].delete();
  endfunction

  // ---------------------------------------------------------------- gate timeline
  function void add_gwin(int g, longint t0, longint t1, bit open, bit ipv_valid, bit [2:0] ipv,
                         longint octet_max, int idx = -1);
    gwin_t w;
    if (t1 <= t0) return;
    w.t0 = t0;
    w.t1 = t1;
    w.open = open;
    w.ipv_valid = ipv_valid;
    w.ipv = ipv;
    w.octet_max = octet_max;
    w.tag = t0;
    w.idx = idx;
    gtl[g].push_back(w);
  endfunction

  // Timeline of gate g from t_from to t_to: the admin state before the first config change,
  // then the installed lists. At each cycle start S of a list the next cycle starts at the
  // next config change time if that is at most S + OperCycleTime + OperCycleTimeExtension
  // (the last cycle is cut short or extended), else at S + OperCycleTime. Within a cycle the
  // entries run in order; a list shorter than the cycle holds its last entry to the cycle's
  // end (IEEE 802.1Q, 8.6.9, as the stream gate control list of 8.6.10 uses it).
  function void build_gate(int g, longint t_from, longint t_to);
    gtl[g].delete();
    gtl_from[g] = t_from;
    gtl_to[g] = t_to;
    if (oper_change[g].size() == 0) begin
      add_gwin(g, t_from, t_to, gate[g].admin_open, gate[g].admin_ipv_valid, gate[g].admin_ipv,
               0);
      return;
    end
    add_gwin(g, t_from, oper_change[g][0], gate[g].admin_open, gate[g].admin_ipv_valid,
             gate[g].admin_ipv, 0);
    for (int k = 0; k < oper_change[g].size(); k++) begin
      longint s = oper_change[g][k];
      longint cyc = oper_cycle[g][k];
      if (s >= t_to) break;
      if (k + 1 < oper_change[g].size() && oper_change[g][k+1] <= s) continue;
      while (s < t_to) begin
        longint n = s + cyc;
        longint t = s;
        longint cut;
        bit     switch_now = 1'b0;
        if (k + 1 < oper_change[g].size() && oper_change[g][k+1] <= s + cyc + oper_ext[g][k])
        begin
          n = oper_change[g][k+1];
          switch_now = 1'b1;
        end
        cut = (n < s + cyc) ? n : s + cyc;
        foreach (oper_list[g][k][e]) begin
          gce_t   ce = oper_list[g][k][e];
          longint t_end = t + ce.interval;
          if (t >= cut) break;
          if (t_end > cut || e == oper_list[g][k].size() - 1) t_end = cut;
          add_gwin(g, t, t_end, ce.open, ce.ipv_valid, ce.ipv, ce.octet_max, e);
          t = t_end;
        end
        // An extended last cycle holds the values in effect at its cycle time.
        if (t < n && gtl[g].size() > 0) gtl[g][$].t1 = n;
        s = n;
        if (switch_now || cyc <= 0) break;
      end
    end
    while (gtl[g].size() > 0 && gtl[g][$].t0 >= t_to) void'(gtl[g].pop_back());
    if (gtl[g].size() > 0 && gtl[g][$].t1 > t_to) gtl[g][$].t1 = t_to;
  endfunction

  // Index of gate g's interval at time t (the timeline is built around t when needed).
  function int gwin_at(int g, longint t);
    int lo = 0;
    int hi;
    if (gtl[g].size() == 0 || t < gtl_from[g] || t >= gtl_to[g])
      build_gate(g, t - 1_000_000, t + 2_000_000);
    hi = gtl[g].size() - 1;
    if (hi < 0 || t < gtl[g][0].t0 || t >= gtl[g][hi].t1) return -1;
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (gtl[g][mid].t0 <= t) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  // The gate's list state or IPV changes between times ta and tb (ta <= tb).
  function bit gate_change_between(int g, longint ta, longint tb);
    int a = gwin_at(g, ta);
    int b = gwin_at(g, tb);
    if (a < 0 || b < 0) return 1'b0;
    for (int i = a; i < b; i++)
      if (gtl[g][i].open != gtl[g][i+1].open || gtl[g][i].ipv_valid != gtl[g][i+1].ipv_valid ||
          gtl[g][i].ipv != gtl[g][i+1].ipv)
        return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- frame fields
  static function bit [47:0] frame_da(const ref byte unsigned d[]);
    bit [47:0] a;
    for (int i = 0; i < 6; i++) a[47-8*i-:8] = d[i];
    return a;
  endfunction

  static function bit [47:0] frame_sa(const ref byte unsigned d[]);
    bit [47:0] a;
    for (int i = 0; i < 6; i++) a[47-8*i-:8] = d[6+i];
    return a;
  endfunction

  // Tagged as the classifier's VLAN flag (unit page): Ethertype 0x8100 or 0x88A8 at octets
  // 12..13; the TCI at 14..15.
  static function bit frame_tagged(const ref byte unsigned d[]);
    return d.size() >= 16 && ({d[12], d[13]} == 16'h8100 || {d[12], d[13]} == 16'h88a8);
  endfunction

  static function bit [11:0] frame_vid(const ref byte unsigned d[]);
    return {d[14][3:0], d[15]};
  endfunction

  static function bit [2:0] frame_pcp(const ref byte unsigned d[]);
    return d[14][7:5];
  endfunction

  static function bit frame_dei(const ref byte unsigned d[]);
    return d[14][4];
  endfunction

  // MAC addresses in the model are written as on the wire, first octet in bits 47:40.
  function bit sid_match(int i, const ref byte unsigned d[]);
    bit        is_tag = frame_tagged(d);
    bit [11:0] vid = is_tag ? frame_vid(d) : 12'h0;
    bit [47:0] a = (sid[i].kind == SID_NULL) ? frame_da(d) : frame_sa(d);
    if (!sid[i].valid || a != sid[i].mac) return 1'b0;
    case (sid[i].tag_mode)
      TAG_TAGGED: return is_tag && vid != 0 && vid == sid[i].vid;
      TAG_PRIORITY: return !is_tag || vid == 0;
      TAG_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Stream handle of the lowest matching entry, -1 for none (and while PSFP_CTRL.EN is 0).
  function int identify(const ref byte unsigned d[]);
    if (!en) return -1;
    for (int i = 0; i < n_sid; i++) if (sid_match(i, d)) return sid[i].handle;
    return -1;
  endfunction

  // Lowest filter whose handle (or wildcard) and priority (or wildcard) match; a frame without
  // a stream handle matches no filter (unit page).
  function int filter_of(int handle, bit [2:0] prio);
    if (handle < 0) return -1;
    for (int i = 0; i < n_flt; i++) begin
      if (!flt[i].valid) continue;
      if (!flt[i].handle_wild && flt[i].handle != handle) continue;
      if (!flt[i].prio_wild && flt[i].prio != prio) continue;
      return i;
    end
    return -1;
  endfunction

  function bit [2:0] frame_prio(const ref byte unsigned d[]);
    return frame_tagged(d) ? frame_pcp(d) : 3'(untagged_prio);
  endfunction

  // ---------------------------------------------------------------- meter (MEF 10.3)
  localparam longint BKT_MAX = (longint'(1) << 32) - 1;

  // Tokens (1/256 octet) of rate (m, sh) over elapsed ns D, by the unit page's steps:
  // normalize D to 16 bits, one 16 x 16 product, shift by s + 8 - sh (truncating), saturate.
  static function longint tokens(longint dt, int m, int sh);
    int     p = 0;
    int     s = 0;
    longint d;
    longint prod;
    int     k;
    longint a;
    for (int b = 0; b < 30; b++) if (dt[b]) p = b;
    s = (p > 15) ? p - 15 : 0;
    d = dt >> s;
    prod = d * longint'(m);
    k = s + 8 - sh;
    if (k >= 0) begin
      if (k > 31 || (prod << k) > BKT_MAX) return BKT_MAX;
      a = prod << k;
    end else a = (-k > 62) ? 0 : (prod >> (-k));
    return (a > BKT_MAX) ? BKT_MAX : a;
  endfunction

  // Colour of a frame of len octets on meter m at time t (ns), yellow on arrival in_yellow:
  // 0 green, 1 yellow, 2 red; the buckets, last time and MarkAllFramesRed are updated.
  function int meter_op(int m, int len, bit in_yellow, longint t);
    longint dt = t - mtr[m].t_last;
    longint l = longint'(len) * 256;
    longint cap_c = mtr[m].cbs * 256;
    longint cap_e = mtr[m].ebs * 256;
    longint x;
    longint o;
    longint y;
    int     c;
    if (dt < 0) dt = 0;
    if (dt > (longint'(1) << 30) - 1) dt = (longint'(1) << 30) - 1;
    mtr[m].t_last = t;
    x = mtr[m].bc + tokens(dt, mtr[m].cir_m, mtr[m].cir_s);
    o = (x > cap_c) ? x - cap_c : 0;
    mtr[m].bc = (x > cap_c) ? cap_c : x;
    y = mtr[m].be + tokens(dt, mtr[m].eir_m, mtr[m].eir_s) + (mtr[m].cf ? o : 0);
    mtr[m].be = (y > cap_e) ? cap_e : y;
    if ((!mtr[m].aware || !in_yellow) && !mtr[m].mafr && l <= mtr[m].bc) begin
      mtr[m].bc -= l;
      c = 0;
    end else if (!mtr[m].mafr && l <= mtr[m].be) begin
      mtr[m].be -= l;
      c = 1;
    end else c = 2;
    if (c == 2 && mtr[m].mafr_en) mtr[m].mafr = 1'b1;
    return c;
  endfunction

  // ---------------------------------------------------------------- decision
  // Times (PTP, ns): t_hdr the time whose gate state and IPV the frame's query sees; t_chg the
  // time whose current interval its charge sees (a charge whose start interval has ended
  // passes uncharged); t_eof the meter time of its meter operation.
  // good: the frame ends with a good status (no FCS error); a bad frame has its start
  // decision (the gate query) but no end decision: no counter, charge, meter or blocking.
  function res_t decide(const ref byte unsigned d[], input longint t_hdr, input longint t_chg,
                        input longint t_eof, input bit good = 1'b1);
    res_t r;
    int   f;
    int   g;
    int   w = -1;
    bit   open = 1'b1;
    int   len = d.size();
    int   sdu;
    r.handle = identify(d);
    r.filter = -1;
    r.pass = 1'b1;
    r.yellow = 1'b0;
    r.ipv_valid = 1'b0;
    r.ipv = 0;
    r.flags = 0;
    r.ev_blocked = 1'b0;
    r.ev_gate_closed = 1'b0;
    r.reason = (r.handle < 0) ? "no stream" : "no filter";
    f = filter_of(r.handle, frame_prio(d));
    if (f < 0) return r;
    r.filter = f;
    r.flags[STP_MATCH] = 1'b1;
    // 1. Blocked at the start: no gate query.
    if (flt[f].blocked) begin
      r.pass = 1'b0;
      r.reason = "filter blocked";
      r.flags[STP_SDU_DROP] = 1'b1;
      return r;
    end
    // The gate query at the start (GATE_EN): a closed answer discards the frame there and
    // sets GateClosedDueToInvalidRx when enabled, whatever the frame's length turns out to be.
    g = flt[f].gate;
    // The gate state is the list's (or the admin state before the first list and while the
    // gate is disabled); a closed state answers closed; a closed gate state (not a closed
    // state alone) sets GateClosedDueToInvalidRx (unit page, "Query and charge").
    if (flt[f].gate_en) begin
      bit st;
      w = gate[g].enabled ? gwin_at(g, t_hdr) : -1;
      st = (w >= 0) ? gtl[g][w].open : gate[g].admin_open;
      open = st && !gate[g].inv_rx && !gate[g].oct_exc;
      if (!st && gate[g].inv_rx_en && !gate[g].inv_rx) begin
        gate[g].inv_rx = 1'b1;
        r.ev_gate_closed = 1'b1;
      end
      if (open && w >= 0) begin
        r.ipv_valid = gtl[g][w].ipv_valid;
        r.ipv = gtl[g][w].ipv;
      end else if (open) begin
        r.ipv_valid = gate[g].admin_ipv_valid;
        r.ipv = gate[g].admin_ipv;
      end
    end
    if (!good) begin
      r.flags = 0;
      r.ev_blocked = 1'b0;
      r.pass = open;
      r.ipv_valid = r.ipv_valid && open;
      r.reason = "bad status: no end decision";
      return r;
    end
    // 2. Maximum SDU size at the end.
    sdu = len - (frame_tagged(d) ? 20 : 16);
    if (flt[f].max_sdu > 0 && sdu > flt[f].max_sdu) begin
      r.pass = 1'b0;
      r.reason = "oversize";
      r.flags[STP_SDU_DROP] = 1'b1;
      if (flt[f].block_en) begin
        flt[f].blocked = 1'b1;
        r.ev_blocked = 1'b1;
      end
      return r;
    end
    r.flags[STP_SDU_PASS] = 1'b1;
    // 3. Gate verdict: closed at the start, or the interval's octet limit at the end.
    if (!open) begin
      r.pass = 1'b0;
      r.reason = "gate closed";
      r.flags[STP_GATE_DROP] = 1'b1;
      return r;
    end
    if (flt[f].gate_en && w >= 0 && gtl[g][w].octet_max > 0 && gwin_at(g, t_chg) == w) begin
      longint tag = gtl[g][w].tag;
      longint used = charged[g].exists(tag) ? charged[g][tag] : 0;
      if (used + len > gtl[g][w].octet_max) begin
        r.pass = 1'b0;
        r.reason = "octet limit";
        r.flags[STP_GATE_DROP] = 1'b1;
        if (gate[g].oct_en && !gate[g].oct_exc) begin
          gate[g].oct_exc = 1'b1;
          r.ev_gate_closed = 1'b1;
        end
        return r;
      end
      charged[g][tag] = used + len;
    end
    r.flags[STP_PASS] = 1'b1;
    // 4. Flow meter.
    if (flt[f].meter_en) begin
      int m = flt[f].meter;
      int c = meter_op(m, len, frame_tagged(d) && frame_dei(d), t_eof);
      if (c == 2 || (c == 1 && mtr[m].drop_yellow)) begin
        r.pass = 1'b0;
        r.reason = (c == 2) ? "red" : "yellow, DropOnYellow";
        r.flags[STP_RED] = 1'b1;
        return r;
      end
      r.yellow = (c == 1);
    end
    r.reason = r.yellow ? "passed yellow" : "passed";
    return r;
  endfunction

  // Both fates of a frame whose gate query may see the gate as at any time from t_ga to t_gb
  // (the unit page's timing of the gate state, see the test base), when the gate's state or
  // IPV changes in between (one fate otherwise). Without a meter both are decided on the
  // model's state (the boundary tests keep the closed-state enables and octet limits off
  // there); with a meter only an IPV change is taken both ways (the meter operation is the
  // same), a state change with a meter gets the fate of t_gb alone.
  function void decide_alts(const ref byte unsigned d[], input longint t_ga, input longint t_gb,
                            input longint t_chg, input longint t_eof, input bit good,
                            ref res_t alts[$]);
    int f;
    int g;
    alts.delete();
    f = filter_of(identify(d), frame_prio(d));
    if (f < 0 || flt[f].blocked || !flt[f].gate_en || !gate[flt[f].gate].enabled ||
        !gate_change_between(flt[f].gate, t_ga, t_gb)) begin
      alts.push_back(decide(d, t_gb, t_chg, t_eof, good));
      return;
    end
    g = flt[f].gate;
    if (!flt[f].meter_en) begin
      res_t a = decide(d, t_ga, t_chg, t_eof, good);
      res_t b = decide(d, t_gb, t_chg, t_eof, good);
      alts.push_back(a);
      if (a.pass != b.pass || a.ipv_valid != b.ipv_valid || a.ipv != b.ipv) alts.push_back(b);
    end else begin
      int wa = gwin_at(g, t_ga);
      int wb = gwin_at(g, t_gb);
      res_t b = decide(d, t_gb, t_chg, t_eof, good);
      alts.push_back(b);
      if (wa >= 0 && wb >= 0 && gtl[g][wa].open == gtl[g][wb].open && b.ipv_valid ==
          gtl[g][wb].ipv_valid && (gtl[g][wa].ipv_valid != gtl[g][wb].ipv_valid ||
                                   gtl[g][wa].ipv != gtl[g][wb].ipv)) begin
        res_t a = b;
        a.ipv_valid = gtl[g][wa].ipv_valid;
        a.ipv = gtl[g][wa].ipv;
        alts.push_back(a);
      end
    end
  endfunction
endclass
