// psfp_meter_rate_25g: accuracy of the flow meter's rate, link partner at 25G, back-to-back
// frames of one stream (far above the meter's rates), colour-blind. Runs: 64-octet frames,
// 1518-octet frames and mixed sizes (64 to 1518), each 2,400 frames (N_FRAMES), with an
// uncoupled meter (CIR 5 Gb/s, EIR 0) and a coupled one (CIR 4 Gb/s, EIR 3 Gb/s, CF 1). The
// passed rate is the octets of the frames the host received (DA to FCS, the length the meter
// charges) from the first red frame on (the buckets run empty from there; at least 2,000
// frames), over the meter time from that frame to the last; it must be within 1 % of CIR
// (+ EIR where coupled). Every frame is also checked against the model. Prints METRIC
// psfp_meter_rate_<run>_ppm (the passed rate's deviation from the target, parts per million)
// and psfp_meter_rate_<run> (the passed rate, Mb/s).
class vg_psfp_test_meter_rate extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_88_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_05;
  int n_frames = 2400;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 200_000_000;
    void'($value$plusargs("N_FRAMES=%d", n_frames));
  endfunction

  task run_one(string run, int lo, int hi, longint cir, longint cbs, longint eir, longint ebs,
               bit cf);
    longint oct = 0;
    longint t0 = -1;
    longint t1 = 0;
    longint first = psb.done.size();
    int n_win = 0;
    real rate;
    real target = real'(cir + (cf ? eir : 0));
    real dev;
    clear_psfp_counters();
    // The buckets are full after an idle line (at least 10 us: far longer than either burst
    // size takes to refill at these rates).
    env.g_core.wait_cycles(4000);
    pr.write_meter(0, cir, cbs, eir, ebs, cf, 1'b0, 1'b0, 1'b0);
    for (int k = 0; k < n_frames; k++) begin
      send_frame(stream_frame($urandom_range(hi, lo), DA0, SA0, 1'b1, 12'd400, 3'd0, 1'b0));
      throttle(8);
    end
    psfp_drain();
    // From the first red frame on, both buckets run empty (less than one frame each at the
    // first red frame and at the end): the octets passed after it over the meter time from it
    // to the last frame. (The full buckets of the start are not counted: while the committed
    // bucket drains, the full excess bucket loses its refill, as MEF 10.3 has it.)
    for (longint i = first; i < psb.done.size(); i++) begin
      vg_psfp_exp e = psb.done[i];
      bit passed = e.chosen >= 0 && e.host[e.chosen] != null;
      if (t0 < 0 && !passed) begin
        t0 = e.t_eof;
        n_win = 0;
      end
      if (t0 < 0) continue;
      n_win++;
      t1 = e.t_eof;
      if (passed) oct += longint'(e.host[e.chosen].data.size());
    end
    if (t0 < 0 || t1 <= t0 || n_win < 2000) begin
      fail($sformatf("%s: no time span of 2,000 frames measured (%0d)", run, n_win));
      return;
    end
    rate = real'(oct) * 8.0e9 / real'(t1 - t0);
    dev = (rate - target) / target;
    $display("INFO  %s: %0d frames, from the first red one %0d, %0d octets passed in %0d ns",
             run, psb.done.size() - first, n_win, oct, t1 - t0);
    $display("INFO  %s: %0.1f Mb/s, target %0.1f Mb/s", run, rate / 1.0e6, target / 1.0e6);
    $display("METRIC psfp_meter_rate_%s %0.1f Mb/s", run, rate / 1.0e6);
    $display("METRIC psfp_meter_rate_%s_ppm %0d ppm", run, longint'(dev * 1.0e6));
    if (dev > 0.01 || dev < -0.01)
      fail($sformatf("%s: passed rate %0.1f Mb/s is %0.3f %% off the target %0.1f Mb/s", run,
                     rate / 1.0e6, dev * 100.0, target / 1.0e6));
    report_psfp(run);
    check_counters(run);
  endtask

  virtual task run();
    start_psfp(1'b1);
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    pr.write_sid(0, 1'b1, vg_psfp_model::SID_NULL, DA0, vg_psfp_model::TAG_TAGGED, 12'd400, 0);
    pr.write_filter(0, 1'b1, 1'b0, 0, 1'b1, 0, -1, 0, 1'b1, 0, 1'b0);
    run_one("64", 64, 64, 64'd5_000_000_000, 4_000, 0, 0, 1'b0);
    run_one("1518", 1518, 1518, 64'd5_000_000_000, 4_000, 0, 0, 1'b0);
    run_one("mixed", 64, 1518, 64'd5_000_000_000, 4_000, 0, 0, 1'b0);
    run_one("64_coupled", 64, 64, 64'd4_000_000_000, 4_000, 64'd3_000_000_000, 4_000, 1'b1);
    run_one("1518_coupled", 1518, 1518, 64'd4_000_000_000, 4_000, 64'd3_000_000_000, 4_000, 1'b1);
    run_one("mixed_coupled", 64, 1518, 64'd4_000_000_000, 4_000, 64'd3_000_000_000, 4_000, 1'b1);
  endtask
endclass
