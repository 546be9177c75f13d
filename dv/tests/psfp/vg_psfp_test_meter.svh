// psfp_meter_25g, psfp_sensor_meter_10g: flow meters (IEEE 802.1Q flow meter, the MEF 10.3
// bandwidth profile: CIR, CBS, EIR, EBS, coupling flag, colour mode), link partner at the
// configuration's speed. One stream, filter 0 to meter 0, bursts of 1 to 24 back-to-back frames
// of 64 to 1518 octets with DEI 0 or 1 and gaps of 0 to 6 us, so that the buckets run empty and
// refill. Phases: "blind_cir" (colour-blind, EIR 0: green or red), "blind" (colour-blind with
// EIR: yellow frames pass with DEI set), "coupled" (CF 1: the committed bucket's overflow
// fills the excess bucket, EIR small), "aware" (colour-aware: a frame with DEI 1 is yellow on
// arrival and only the excess bucket can pass it), "drop_yellow" (DropOnYellow: yellow frames
// are discarded), "mark_red" (MarkAllFramesRedEnable: after the first red frame every frame is
// red until software clears MarkAllFramesRed), "untagged" (colour-aware with untagged frames:
// green on arrival, no DEI to set). Every host frame (passed or not, DEI, class) is checked
// against the model, and the six counters after each phase.
class vg_psfp_test_meter extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_77_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_04;
  int n_frames = 400;
  longint rate_div = 1;  // 10G: rates scaled to the line

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 60_000_000;
    void'($value$plusargs("N_FRAMES=%d", n_frames));
  endfunction

  function vg_frame fr(bit tag, int size);
    return stream_frame(size, DA0, SA0, tag, 12'd300, 3'($urandom), 1'($urandom));
  endfunction

  // After each burst, once every frame of it is decided in the model, the design's stored
  // buckets (MTR_RB5, MTR_RB6) must equal the model's.
  task bursts(string phase, bit tag = 1'b1);
    int k = 0;
    int b = 0;
    while (k < n_frames) begin
      int n = $urandom_range(24, 1);
      for (int j = 0; j < n && k < n_frames; j++, k++)
        send_frame(fr(tag, $urandom_range(1518, 64)));
      while (!lp.framer.idle() || sent.size() > 0) env.g_rxp.wait_cycles(16);
      env.g_core.wait_cycles(mon.lag + 16);
      pr.expect_buckets(0, $sformatf("%s, burst %0d", phase, b++));
      #($urandom_range(6000) * 1ns);
    end
    psfp_drain();
    report_psfp(phase);
    check_counters(phase);
  endtask

  // Rates in Mb/s.
  task phase(string name, longint cir, longint cbs, longint eir, longint ebs, bit cf, bit aware,
             bit dy, bit mafr, bit tag = 1'b1);
    clear_psfp_counters();
    pr.write_meter(0, cir * 1_000_000 / rate_div, cbs, eir * 1_000_000 / rate_div, ebs, cf,
                   aware, dy, mafr);
    bursts(name, tag);
  endtask

  virtual task run();
    bit s25 = !$test$plusargs("SPEED_10G");
    start_psfp(s25);
    if (!s25) rate_div = 2;
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    pr.write_sid(0, 1'b1, vg_psfp_model::SID_NULL, DA0, vg_psfp_model::TAG_ALL, 0, 0);
    pr.write_filter(0, 1'b1, 1'b0, 0, 1'b1, 0, -1, 0, 1'b1, 0, 1'b0);
    phase("blind_cir", 5000, 6_000, 0, 0, 1'b0, 1'b0, 1'b0, 1'b0);
    phase("blind", 3000, 4_000, 2000, 3_000, 1'b0, 1'b0, 1'b0, 1'b0);
    phase("coupled", 3000, 3_000, 200, 6_000, 1'b1, 1'b0, 1'b0, 1'b0);
    phase("aware", 3000, 4_000, 2000, 3_000, 1'b0, 1'b1, 1'b0, 1'b0);
    phase("aware_coupled", 3000, 3_000, 500, 5_000, 1'b1, 1'b1, 1'b0, 1'b0);
    phase("drop_yellow", 3000, 4_000, 2000, 3_000, 1'b0, 1'b0, 1'b1, 1'b0);
    phase("mark_red", 4000, 8_000, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
    pr.expect_mark_red(0, 1'b1, "mark_red");
    pr.clear_mark_red(0);
    pr.expect_mark_red(0, 1'b0, "mark_red, after the clear");
    clear_psfp_counters();
    n_frames = 40;
    bursts("mark_red, after the clear");
    n_frames = 400;
    phase("untagged", 3000, 4_000, 2000, 3_000, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    check_irq("meters");
  endtask
endclass
