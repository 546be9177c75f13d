// psfp_sid_25g, psfp_sensor_sid_10g: stream identification and stream filters with the Scapy
// stream frame set (dv/tests/cases/psfp_stream_frames.hex: 16 streams sharing DAs, SAs and
// VIDs, tagged with DEI 0 and 1, priority-tagged, untagged, 64 to 1518 and 9216 octets, frames
// of no stream), link partner at the configuration's speed, promiscuous classifier.
// Round "directed": null stream identification (DA, VID) of eight streams, source MAC and VLAN
// identification (SA, VID) of the others, a "priority" entry (untagged and priority-tagged
// frames of one DA), an "all" entry (every frame of one SA, any VID), and a copy of the first
// entry with another handle at a higher index (the lowest entry wins: its filter never
// matches); filters by handle with a priority or the priority wildcard, one handle-wildcard
// filter for priority 7, a filter with a maximum SDU size. Gates only in their admin state:
// open, closed, open with an IPV. Rounds "random": random tables of every size (both kinds,
// every tagged mode, shared handles, wildcards, maximum SDU sizes, gates open or closed with
// and without IPV, no gate; DEF_PRIO random). In every round every frame of the set and ten
// copies with a bad FCS (no end decision, no counter) are sent in random order; each host
// frame is checked against the model (passed or discarded, class by PCP map or IPV), and every
// filter's six counters (window 0xD000) against the model's fates.
class vg_psfp_test_sid extends vg_psfp_test_base;
  int rounds = 3;
  vg_frame set_f[$];
  string set_k[$];
  bit [47:0] s_da[16];
  bit [47:0] s_sa[16];
  bit [11:0] s_vid[16];

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 40_000_000;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  // Stream addresses and VIDs from the set's tagged frames (kind s<NN>_q_*).
  function void learn_streams();
    foreach (set_f[i]) begin
      int n;
      if (set_k[i].substr(0, 0) != "s" || set_k[i].substr(4, 4) != "q") continue;
      n = set_k[i].substr(1, 2).atoi();
      s_da[n] = vg_psfp_model::frame_da(set_f[i].data);
      s_sa[n] = vg_psfp_model::frame_sa(set_f[i].data);
      s_vid[n] = vg_psfp_model::frame_vid(set_f[i].data);
    end
  endfunction

  // Admin gate states: gate 0 open, gate 1 closed, the others open with IPV (g * 3) % 8.
  task admin_gates();
    for (int g = 0; g < n_gates; g++)
      pr.write_gate_admin(g, 1'b0, g != 1, g >= 2, 3'((g * 3) % 8), 1'b0, 1'b0);
  endtask

  task clear_tables();
    for (int i = 0; i < n_sid; i++)
      pr.write_sid(i, 1'b0, vg_psfp_model::SID_NULL, 0, vg_psfp_model::TAG_ALL, 0, 0);
    for (int i = 0; i < n_flt; i++)
      pr.write_filter(i, 1'b0, 1'b0, 0, 1'b1, 0, 0, 0, 1'b0, 0, 1'b0);
  endtask

  task directed_tables();
    int e = 0;
    int h_last = n_sid - 1;
    int half = (n_sid >= 32) ? 8 : 2;
    clear_tables();
    // Null identification of streams 0..half-1, source MAC and VLAN of the next ones.
    for (int s = 0; s < half; s++)
      pr.write_sid(e++, 1'b1, vg_psfp_model::SID_NULL, s_da[s], vg_psfp_model::TAG_TAGGED,
                   s_vid[s], s);
    for (int s = half; s < 2 * half; s++)
      pr.write_sid(e++, 1'b1, vg_psfp_model::SID_SMAC_VLAN, s_sa[s], vg_psfp_model::TAG_TAGGED,
                   s_vid[s], s);
    // Untagged and priority-tagged frames of stream 2's DA; every frame of stream 5's SA.
    pr.write_sid(e++, 1'b1, vg_psfp_model::SID_NULL, s_da[2], vg_psfp_model::TAG_PRIORITY, 0,
                 h_last - 2);
    pr.write_sid(e++, 1'b1, vg_psfp_model::SID_SMAC_VLAN, s_sa[5], vg_psfp_model::TAG_ALL,
                 12'h0, h_last - 1);
    // A copy of entry 0 with another handle: the lower entry wins.
    if (e < n_sid)
      pr.write_sid(e++, 1'b1, vg_psfp_model::SID_NULL, s_da[0], vg_psfp_model::TAG_TAGGED,
                   s_vid[0], h_last);
    // Filters: the lowest index wins among matching filters.
    for (int f = 0; f < n_flt; f++) begin
      int h = f % (2 * half);
      bit pw = (f % 3) != 1;
      int sdu = (f % 5 == 4) ? 600 : 0;
      if (f == n_flt - 1) pr.write_filter(f, 1'b1, 1'b1, 0, 1'b0, 3'd7, 0, 0, 1'b0, 0, 1'b0);
      else if (f == n_flt - 2)
        pr.write_filter(f, 1'b1, 1'b0, h_last, 1'b1, 0, 1 % n_gates, 0, 1'b0, 0, 1'b0);
      else if (f == n_flt - 3)
        pr.write_filter(f, 1'b1, 1'b0, h_last - 2, 1'b1, 0, (n_gates > 2) ? 2 : 0, 0, 1'b0, 0,
                        1'b0);
      else if (f == n_flt - 4)
        pr.write_filter(f, 1'b1, 1'b0, h_last - 1, 1'b1, 0, 1 % n_gates, 0, 1'b0, 0, 1'b0);
      else
        pr.write_filter(f, 1'b1, 1'b0, h, pw, 3'((h * 5) % 8), f % n_gates, sdu, 1'b0, 0, 1'b0);
    end
  endtask

  task random_tables();
    for (int i = 0; i < n_sid; i++) begin
      int s = $urandom_range(15);
      vg_psfp_model::sid_kind_e k = vg_psfp_model::sid_kind_e'($urandom_range(1));
      vg_psfp_model::tag_e t = vg_psfp_model::tag_e'($urandom_range(3, 1));
      bit [11:0] vid = ($urandom_range(4) == 0) ? 12'($urandom_range(4095, 1)) : s_vid[s];
      pr.write_sid(i, $urandom_range(4) != 0, k, (k == vg_psfp_model::SID_NULL) ? s_da[s] :
                   s_sa[s], t, vid, $urandom_range(n_sid / 2));
    end
    for (int f = 0; f < n_flt; f++) begin
      int sdu = ($urandom_range(3) == 0) ? $urandom_range(1600, 100) : 0;
      pr.write_filter(f, $urandom_range(4) != 0, $urandom_range(6) == 0,
                      $urandom_range(n_sid / 2), $urandom_range(2) != 0, 3'($urandom),
                      int'($urandom_range(n_gates)) - 1, sdu, 1'b0, 0, 1'b0);
    end
    for (int g = 0; g < n_gates; g++)
      pr.write_gate_admin(g, 1'b0, $urandom_range(3) != 0, $urandom_range(1), 3'($urandom), 1'b0,
                          1'b0);
  endtask

  // Every frame of the set (the sensor port: up to 1,522 octets, its buffer's frame limit is
  // below 9,216) and ten copies of set frames with a bad FCS (start decision only: no counter),
  // in random order.
  task send_set(string phase);
    vg_frame order[$];
    foreach (set_f[i]) if (gateway || set_f[i].data.size() <= 1522) order.push_back(set_f[i]);
    for (int k = 0; k < 10; k++) begin
      vg_frame b = new();
      b.data = order[$urandom_range(order.size() - 1)].data;
      b.data[b.data.size()-1] ^= 8'h01;
      order.push_back(b);
    end
    order.shuffle();
    clear_psfp_counters();
    foreach (order[i]) begin
      vg_frame w = new();
      w.data = order[i].data;
      w.smd = 8'hd5;
      send_frame(w);
      throttle(16);
    end
    psfp_drain();
    report_psfp(phase);
    check_counters(phase);
    check_irq(phase);
  endtask

  virtual task run();
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    read_stream_set(set_f, set_k);
    learn_streams();
    admin_gates();
    directed_tables();
    send_set("directed");
    for (int r = 0; r < rounds; r++) begin
      pr.write_ctrl(1'b1, 3'($urandom));
      random_tables();
      send_set($sformatf("random %0d", r));
    end
  endtask
endclass
