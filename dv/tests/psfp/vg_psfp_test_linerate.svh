// psfp_linerate_25g: stream filtering at line rate with every table full, link partner at
// 25G. Every identification entry is valid (null and source MAC and VLAN kinds, alternating),
// every filter valid (one per handle), every gate enabled with a full list (every entry open,
// intervals of 1,000 to 2,000 ns, IPVs), every meter in use with rates above the line rate (no
// frame red). Back-to-back 64-octet frames with the minimum average IPG, streams in random
// order, the last identification entry and the last filter among them, for N_FRAMES frames:
// every frame must get its decision (the model's, per frame) and reach the host (no drop added
// by the unit: classifier and host keep up), and the counters of every filter must equal the
// model's. Prints METRIC psfp_linerate_util (host frames over frames sent) and
// psfp_linerate_decisions (the design's MatchingFramesCount of all filters over frames sent).
class vg_psfp_test_linerate extends vg_psfp_test_base;
  int n_frames = 6000;
  bit [47:0] e_mac[];
  bit [11:0] e_vid[];
  bit e_smac[];

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 60_000_000;
    void'($value$plusargs("N_FRAMES=%d", n_frames));
  endfunction

  virtual task run();
    longint matched = 0;
    longint sent_n = 0;
    start_psfp(1'b1);
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    e_mac = new[n_sid];
    e_vid = new[n_sid];
    e_smac = new[n_sid];
    for (int i = 0; i < n_sid; i++) begin
      e_smac[i] = i[0];
      e_mac[i] = {8'h02, 8'h5a, 16'(i), 16'h0001};
      e_vid[i] = 12'(500 + i);
      pr.write_sid(i, 1'b1, e_smac[i] ? vg_psfp_model::SID_SMAC_VLAN : vg_psfp_model::SID_NULL,
                   e_mac[i], vg_psfp_model::TAG_TAGGED, e_vid[i], i);
    end
    for (int f = 0; f < n_flt; f++)
      pr.write_filter(f, 1'b1, 1'b0, f % n_sid, 1'b1, 0, f % n_gates, 1522, 1'b1, f % n_mtr,
                      1'b0);
    for (int m = 0; m < n_mtr; m++)
      pr.write_meter(m, 64'd30_000_000_000, 20_000, 64'd1_000_000_000, 10_000, 1'b0, 1'b0,
                     1'b0, 1'b0);
    for (int g = 0; g < n_gates; g++) begin
      vg_psfp_model::gce_t l[$];
      longint cyc = 0;
      for (int k = 0; k < n_gcl; k++) begin
        vg_psfp_model::gce_t e;
        e.open = 1'b1;
        e.interval = 1_000 + 64 * k;
        e.ipv_valid = (k % 3) != 2;
        e.ipv = 3'(k + g);
        e.octet_max = 0;
        cyc += e.interval;
        l.push_back(e);
      end
      pr.write_gate_admin(g, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
      pr.write_gate_list(g, l, 0, cyc, 0);
      pr.config_change(g);
    end
    clear_psfp_counters();
    env.g_core.wait_cycles(20000);
    lp.framer.ipg = 12;
    lp.framer.dic_en = 1'b1;
    for (int k = 0; k < n_frames; k++) begin
      int i = (k % 7 == 0) ? n_sid - 1 : $urandom_range(n_sid - 1);
      bit [47:0] da = e_smac[i] ? 48'h02_77_00_00_00_01 : e_mac[i];
      bit [47:0] sa = e_smac[i] ? e_mac[i] : 48'h02_66_00_00_00_01;
      send_frame(stream_frame(64, da, sa, 1'b1, e_vid[i], 3'($urandom), 1'b0));
      sent_n++;
      throttle(32);
    end
    psfp_drain();
    report_psfp("linerate");
    check_counters("linerate");
    matched = match_sum;
    $display("METRIC psfp_linerate_util %0.4f frames/frame", real'(host_frames) / real'(sent_n));
    $display("METRIC psfp_linerate_decisions %0.4f frames/frame", real'(matched) / real'(sent_n));
    if (host_frames != sent_n)
      fail($sformatf("linerate: %0d of %0d frames reached the host", host_frames, sent_n));
    if (matched != sent_n)
      fail($sformatf("linerate: the filters' MatchingFramesCount add up to %0d of %0d frames",
                     matched, sent_n));
    if (lp.framer.gap_min < 9)
      fail($sformatf("linerate: partner gap %0d octets", lp.framer.gap_min));
    $display("INFO  linerate: partner gaps %0d..%0d octets, average %0.2f", lp.framer.gap_min,
             lp.framer.gap_max, real'(lp.framer.gap_sum) / real'(lp.framer.gaps));
  endtask
endclass
