// psfp_ipv_25g: the IPV of the stream gate's current entry as the frame's RX queue class
// (host TDEST), link partner at 25G. The classifier's PCP map is reversed (PCP p to class
// 7 - p), so that the class of an IPV and of the frame's PCP differ. Gate 0 runs a list of
// eight open entries of 1,250 ns, IPV 0..6 and one null IPV (the class then follows the PCP);
// back-to-back tagged frames of 64 to 256 octets of one stream with random PCPs for 30 cycles;
// each host frame's class is the model's (a frame decided within the page's tolerance of an
// entry change may carry either IPV). Every IPV must have been seen at the host. Then the
// gate disabled: its admin IPV is the class of every frame; then a null admin IPV.
class vg_psfp_test_ipv extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_55_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_02;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 40_000_000;
  endfunction

  function vg_frame fr(int size);
    return stream_frame(size, DA0, SA0, 1'b1, 12'd77, 3'($urandom), 1'($urandom));
  endfunction

  task run_frames(longint span);
    longint t_end = ptp_now() + span;
    while (ptp_now() < t_end) begin
      send_frame(fr($urandom_range(256, 64)));
      throttle(6);
    end
  endtask

  virtual task run();
    vg_psfp_model::gce_t l[$];
    int seen[8];
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    env.reg_write(16'h9004, 32'h0005_3977);  // PCP p to class 7 - p
    clear_psfp_counters();
    pr.write_sid(0, 1'b1, vg_psfp_model::SID_NULL, DA0, vg_psfp_model::TAG_TAGGED, 12'd77, 4);
    pr.write_filter(0, 1'b1, 1'b0, 4, 1'b1, 0, 0, 0, 1'b0, 0, 1'b0);
    for (int k = 0; k < 8; k++) begin
      vg_psfp_model::gce_t e;
      e.open = 1'b1;
      e.interval = 1_250;
      e.ipv_valid = (k != 7);
      e.ipv = 3'(k);
      e.octet_max = 0;
      l.push_back(e);
    end
    pr.write_gate_admin(0, 1'b1, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    pr.write_gate_list(0, l, 0, 10_000, 0);
    pr.config_change(0);
    run_frames(30 * 10_000);
    psfp_drain();
    foreach (seen[c]) seen[c] = 0;
    foreach (psb.done[i]) begin
      vg_psfp_exp e = psb.done[i];
      if (e.chosen >= 0 && e.res[e.chosen].ipv_valid && e.host[e.chosen] != null)
        seen[e.res[e.chosen].ipv]++;
    end
    for (int c = 0; c < 7; c++) begin
      $display("INFO  list: %0d frames with IPV %0d at the host", seen[c], c);
      if (seen[c] == 0) fail($sformatf("list: no host frame with IPV %0d", c));
    end
    report_psfp("list");
    check_counters("list");
    clear_psfp_counters();
    pr.write_gate_admin(0, 1'b0, 1'b1, 1'b1, 3'd2, 1'b0, 1'b0);
    for (int k = 0; k < 40; k++) send_frame(fr($urandom_range(1518, 64)));
    psfp_drain();
    pr.write_gate_admin(0, 1'b0, 1'b1, 1'b0, 3'd2, 1'b0, 1'b0);
    for (int k = 0; k < 40; k++) send_frame(fr($urandom_range(1518, 64)));
    psfp_drain();
    report_psfp("admin");
    check_counters("admin");
  endtask
endclass
