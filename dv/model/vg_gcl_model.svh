// Model of the IEEE 802.1Q enhancements for scheduled traffic (802.1Qbv gate control list)
// and the credit-based shaper (802.1Qav) of the transmission selector, written from
// IEEE 802.1Q, 8.6.8.2 to 8.6.9 and 8.6.8.4 / Annex L, and doc/uarch/tsel.rst. Times are PTP
// times in ns (seconds * 10^9 + nanoseconds).
// Gate control list: the administrative copy (entries of gate states, operation and interval;
// base time, cycle time, cycle time extension) is installed at the config change time: the
// admin base time when it is in the future at the config change request, else the first
// admin base time + N * admin cycle time at or after the request (SetConfigChangeTime). At
// each cycle start S the next cycle start is the config change time if one is pending and it
// is at most S + OperCycleTime + OperCycleTimeExtension, else S + OperCycleTime
// (SetCycleStartTime): the last cycle of the old schedule is cut short or extended by up to
// the extension. Within a cycle the entries run in order for their intervals; a list shorter
// than the cycle holds its last gate states to the cycle's end, a longer one is cut at the
// cycle's end. Before the first schedule is installed the gates are AdminGateStates.
// build() turns this into a timeline of windows (start, end, gate states, hold, entry index;
// adjacent windows with the same gate states and hold are merged unless merge is 0, which
// keeps one window per entry for a test of the entry index); gates_at() and open_span() look
// the timeline up; the schedule checker and the tests use them to say which frames may go in
// which window.
// Credit-based shaper: hi_credit() and lo_credit() give the credit bounds of 802.1Q Annex L;
// the shaper tests derive their bandwidth and burst bounds from them (doc/testplan.rst).
class vg_gcl_model;
  typedef enum int {
    SET_GATES = 0,
    SET_AND_HOLD = 1,
    SET_AND_RELEASE = 2
  } op_e;

  typedef struct {
    bit [7:0] gates;
    op_e      op;
    longint   interval;
  } entry_t;

  typedef struct {
    longint   t0;
    longint   t1;
    bit [7:0] gates;
    bit       hold;
    int       entry;    // index in its list, -1 for AdminGateStates before the first schedule
    int       sched;    // which installed schedule (0 the first)
  } win_t;

  // Administrative copy (what the test wrote).
  entry_t   admin[$];
  longint   admin_base = 0;
  longint   admin_cycle = 0;
  longint   admin_ext = 0;
  bit [7:0] admin_gate_states = 8'hff;
  // Installed schedules in order, with their config change times.
  entry_t   sched_list[$][$];
  longint   sched_cycle[$];
  longint   sched_ext[$];
  longint   sched_change[$];
  win_t     tl[$];
  bit       merge = 1'b1;  // merge adjacent windows of the same gates and hold

  // Config change time for a request at PTP time now (SetConfigChangeTime).
  function longint change_time(longint now);
    longint n;
    if (admin_base >= now) return admin_base;
    n = (now - admin_base + admin_cycle - 1) / admin_cycle;
    return admin_base + n * admin_cycle;
  endfunction

  // A config change request at now: the admin copy is queued for installation; returns the
  // config change time.
  function longint config_change(longint now);
    entry_t l[$];
    longint c = change_time(now);
    foreach (admin[i]) l.push_back(admin[i]);
    sched_list.push_back(l);
    sched_cycle.push_back(admin_cycle);
    sched_ext.push_back(admin_ext);
    sched_change.push_back(c);
    return c;
  endfunction

  // Timeline of windows from t_from to t_to (adjacent windows with the same gates and hold
  // are merged while merge is 1).
  function void build(longint t_from, longint t_to);
    longint s;
    bit     hold = 1'b0;
    tl.delete();
    if (sched_change.size() == 0) begin
      add_win(t_from, t_to, admin_gate_states, 1'b0, -1, -1);
      return;
    end
    add_win(t_from, sched_change[0], admin_gate_states, 1'b0, -1, -1);
    for (int k = 0; k < sched_change.size(); k++) begin
      longint stop = t_to;
      s = sched_change[k];
      if (s >= t_to) break;
      while (s < t_to) begin
        longint n = s + sched_cycle[k];
        longint t = s;
        longint cut;
        bit     switch_now = 1'b0;
        if (k + 1 < sched_change.size() && sched_change[k+1] <= s + sched_cycle[k] + sched_ext[k])
        begin
          n = sched_change[k+1];
          switch_now = 1'b1;
        end
        // The list runs at most to the cycle time; in an extended last cycle the gate states
        // in effect at the cycle time hold until the config change time.
        cut = (n < s + sched_cycle[k]) ? n : s + sched_cycle[k];
        foreach (sched_list[k][e]) begin
          longint t_end = t + sched_list[k][e].interval;
          if (t >= cut) break;
          if (t_end > cut) t_end = cut;
          if (sched_list[k][e].op == SET_AND_HOLD) hold = 1'b1;
          else if (sched_list[k][e].op == SET_AND_RELEASE) hold = 1'b0;
          add_win(t, t_end, sched_list[k][e].gates, hold, e, k);
          t = t_end;
        end
        if (t < n && tl.size() > 0) add_win(t, n, tl[$].gates, hold, tl[$].entry, k);
        s = n;
        if (switch_now) break;
      end
    end
    // The last cycle was generated whole: cut the timeline at t_to.
    while (tl.size() > 0 && tl[$].t0 >= t_to) void'(tl.pop_back());
    if (tl.size() > 0 && tl[$].t1 > t_to) tl[$].t1 = t_to;
  endfunction

  function void add_win(longint t0, longint t1, bit [7:0] gates, bit hold, int entry, int sched);
    win_t w;
    if (t1 <= t0) return;
    if (merge && tl.size() > 0 && tl[$].t1 == t0 && tl[$].gates == gates && tl[$].hold == hold)
    begin
      tl[$].t1 = t1;
      return;
    end
    w.t0 = t0;
    w.t1 = t1;
    w.gates = gates;
    w.hold = hold;
    w.entry = entry;
    w.sched = sched;
    tl.push_back(w);
  endfunction

  // Index of the window holding t (-1 outside the timeline).
  function int win_at(longint t);
    int lo = 0;
    int hi = tl.size() - 1;
    if (tl.size() == 0 || t < tl[0].t0 || t >= tl[hi].t1) return -1;
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (tl[mid].t0 <= t) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function bit gate_open_at(longint t, int c);
    int w = win_at(t);
    return (w >= 0) ? tl[w].gates[c] : 1'b0;
  endfunction

  // The gate of class c is open over all of [t0, t1]: returns 1, and in open0/open1 the
  // bounds of the open span that holds t0.
  function bit open_span(longint t0, longint t1, int c, output longint open0,
                         output longint open1);
    int w = win_at(t0);
    open0 = 0;
    open1 = 0;
    if (w < 0 || !tl[w].gates[c]) return 1'b0;
    open0 = tl[w].t0;
    for (int i = w; i > 0 && tl[i-1].gates[c] && tl[i-1].t1 == tl[i].t0; i--) open0 = tl[i-1].t0;
    open1 = tl[w].t1;
    while (w + 1 < tl.size() && tl[w+1].gates[c] && tl[w+1].t0 == open1) begin
      w++;
      open1 = tl[w].t1;
    end
    return (t1 <= open1);
  endfunction

  // Credit bounds of IEEE 802.1Q Annex L for the highest shaped class (no higher class):
  // hiCredit = maxInterferenceSize * idleSlope / portTransmitRate, loCredit =
  // maxFrameSize * sendSlope / portTransmitRate, in bits.
  static function real hi_credit(real max_interference_bits, real idle_slope, real port_rate);
    return max_interference_bits * idle_slope / port_rate;
  endfunction

  static function real lo_credit(real max_frame_bits, real idle_slope, real port_rate);
    return max_frame_bits * (idle_slope - port_rate) / port_rate;
  endfunction
endclass
