// Host RX scoreboard of the stream filtering tests. Every frame the RX MAC hands on (in the
// order of its last words) gets one entry with the fates the model allows for it
// (vg_psfp_model::decide_alts: one fate, or two for a frame at a gate boundary within the unit
// page's tolerance), each with the host frame expected for it (octets with DEI set on a
// yellow frame, class) or none (discarded). A host frame must match a fate of an outstanding
// entry; entries are kept in order per class: an older entry that could only have reached the
// host in the same class and has a discard fate is taken as discarded, one that must have
// reached it there is an order error. At the end (final()) an entry with a discard fate is
// discarded, one without it is a missing frame. The chosen fate of every entry gives the
// per-filter counters (cnt) and the interrupt events the test then checks.
class vg_psfp_exp;
  int      id;
  vg_frame host[$];                 // per fate: expected host frame, null if discarded
  vg_psfp_model::res_t res[$];      // per fate: the model's result
  int      chosen = -1;
  longint  t_hdr;
  longint  t_eof;
endclass

class vg_psfp_sb;
  string name;
  vg_psfp_exp pend[$];
  vg_psfp_exp done[$];
  int n_expected = 0;
  int n_matched = 0;
  int n_dropped = 0;
  int n_unexpected = 0;
  int n_mismatch = 0;
  int n_order = 0;
  int n_missing = 0;
  int n_ambiguous = 0;
  int n_yellow = 0;
  int n_ipv = 0;
  bit check_status = 1'b1;
  bit [15:0] status_mask = 16'h3ffe;
  // Counters per filter: MATCH, PASS, GATE_DROP, SDU_PASS, SDU_DROP, RED (VG_STP_* order).
  longint cnt[][6];
  int ev_blocked = 0;
  int ev_gate_closed = 0;
  int max_errors = 20;
  int n_err = 0;

  function new(string name, int n_flt);
    this.name = name;
    cnt = new[n_flt];
    foreach (cnt[f]) foreach (cnt[f][k]) cnt[f][k] = 0;
  endfunction

  function void fail(string msg);
    n_err++;
    vg_report::error(name, msg);
  endfunction

  function void add(vg_psfp_exp e);
    if (e.host.size() > 1) n_ambiguous++;
    n_expected++;
    pend.push_back(e);
  endfunction

  function bit can_drop(vg_psfp_exp e);
    foreach (e.host[k]) if (e.host[k] == null) return 1'b1;
    return 1'b0;
  endfunction

  // Every passing fate of e is in class c.
  function bit only_class(vg_psfp_exp e, bit [2:0] c);
    foreach (e.host[k]) if (e.host[k] != null && e.host[k].cls != c) return 1'b0;
    return 1'b1;
  endfunction

  function int drop_fate(vg_psfp_exp e);
    foreach (e.host[k]) if (e.host[k] == null) return k;
    return -1;
  endfunction

  function void resolve(vg_psfp_exp e, int k);
    vg_psfp_model::res_t r = e.res[k];
    e.chosen = k;
    if (r.filter >= 0) for (int b = 0; b < 6; b++) if (r.flags[b]) cnt[r.filter][b]++;
    if (r.ev_blocked) ev_blocked++;
    if (r.ev_gate_closed) ev_gate_closed++;
    if (e.host[k] == null) n_dropped++;
    else begin
      n_matched++;
      if (r.yellow) n_yellow++;
      if (r.ipv_valid) n_ipv++;
    end
    done.push_back(e);
  endfunction

  // Entries whose only fate is a discard are resolved at once (in order with the others).
  function void settle();
    for (int i = 0; i < pend.size(); i++) begin
      if (pend[i].host.size() == 1 && pend[i].host[0] == null) begin
        resolve(pend[i], 0);
        pend.delete(i);
        i--;
      end
    end
  endfunction

  function void check(vg_frame a);
    int ei = -1;
    int ek = -1;
    settle();
    foreach (pend[i]) begin
      foreach (pend[i].host[k])
        if (pend[i].host[k] != null && pend[i].host[k].same_data(a) &&
            pend[i].host[k].cls == a.cls) begin
          ei = i;
          ek = k;
          break;
        end
      if (ei >= 0) break;
    end
    if (ei < 0) begin
      string hint = "";
      n_unexpected++;
      foreach (pend[i])
        foreach (pend[i].host[k])
          if (pend[i].host[k] != null && pend[i].host[k].same_data(a))
            hint = $sformatf(" (octets of entry %0d, expected class %0d)", pend[i].id,
                             pend[i].host[k].cls);
          else if (pend[i].host[k] != null && pend[i].host[k].data.size() == a.data.size() &&
                   hint == "")
            hint = $sformatf(" (entry %0d of that length differs at octet %0d)", pend[i].id,
                             pend[i].host[k].first_diff(a));
      fail($sformatf("unexpected host frame len %0d class %0d [%s]%s", a.data.size(), a.cls,
                     a.head(24), hint));
      return;
    end
    // Older entries of the class.
    for (int i = 0; i < ei; i++) begin
      vg_psfp_exp o = pend[i];
      if (!only_class(o, a.cls)) continue;
      if (can_drop(o)) begin
        resolve(o, drop_fate(o));
        pend.delete(i);
        i--;
        ei--;
      end else begin
        n_order++;
        fail($sformatf("class %0d order: entry %0d arrived before entry %0d, which must pass",
                       a.cls, pend[ei].id, o.id));
      end
    end
    if (check_status && ((a.status ^ pend[ei].host[ek].status) & status_mask) != 0) begin
      n_mismatch++;
      fail($sformatf("entry %0d: status %04x, expected %04x (mask %04x)", pend[ei].id,
                     a.status, pend[ei].host[ek].status, status_mask));
    end
    resolve(pend[ei], ek);
    pend.delete(ei);
  endfunction

  function int outstanding();
    int n = 0;
    foreach (pend[i]) if (!can_drop(pend[i])) n++;
    return n;
  endfunction

  // End of a phase: entries that may be discarded are; the others are missing.
  function void final_check();
    settle();
    foreach (pend[i]) begin
      if (can_drop(pend[i])) resolve(pend[i], drop_fate(pend[i]));
      else begin
        n_missing++;
        fail($sformatf("entry %0d (len %0d, %s) never reached the host", pend[i].id,
                       pend[i].host[0].data.size(), pend[i].res[0].reason));
      end
    end
    pend.delete();
  endfunction

  function int report();
    $write("SCOREBOARD %s: expected %0d passed %0d discarded %0d (two fates %0d) ", name,
           n_expected, n_matched, n_dropped, n_ambiguous);
    $display("yellow %0d IPV %0d unexpected %0d mismatched %0d order %0d missing %0d", n_yellow,
             n_ipv, n_unexpected, n_mismatch, n_order, n_missing);
    return n_unexpected + n_mismatch + n_order + n_missing;
  endfunction
endclass
