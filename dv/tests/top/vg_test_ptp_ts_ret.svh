// ptp_ts_ret_25g / ptp_ts_ret_10g / ptp_ts_ret_pma_fast_25g / ptp_ts_ret_pma_fast_10g: TX
// timestamps with the phase-record return of pcs_tx at its busiest (interfaces page, "TX
// timestamps"; PCS transmit page, "Timestamp records", "Record presentation"). Loopback,
// gateway; the PMA clocks +PMA_PPM ppm off the core clock: -100 (the core clock faster, the
// PCS TX FIFO at its highest level, about 7 to 8 blocks by that page) or +100. Bursts of
// back-to-back frames (no host gap), every one with a two-step command: three in four of 64
// octets (one marked block every 10.5 blocks at the line's minimum IPG, so the return's
// handshake is busy with every record: two records per handshake word), the others of 64 to
// 140 octets, so that the /S/ blocks fall on every gearbox phase. PTP clock at a random time
// and trim, random TSU_EGRESS_LAT. Checks: every completion within one core cycle of the PTP
// time at which the first bit of its /S/ block left the PMA interface plus TSU_EGRESS_LAT
// (vg_ts_checker, the SerDes model's block times), all 32 TX gearbox phases taken,
// PTX_TS_DROPS zero (the page: frames of 64 octets or more never drop a record), host RX and
// line scoreboards; the bound checker vg_pcs_tx_tsdly_sva checks every record's return
// against its slot and its presentation 42 core cycles after its pop, and must have seen and
// presented a record for every timestamped frame. METRIC ptx_ts_return_max_cycles (worst
// return: core edges from the first edge after the pop to the edge that takes the record; the
// slot ends at 41), ptx_ts_return_min_cycles, ptx_ts_depth_max (highest write-side FIFO level
// of a marked block), ptx_ts_pop_gap_min_cycles (closest two marked pops: about 10.2 core
// cycles when 64-octet frames leave back to back at 25G) and ts_tx_err_max_cycles.
class vg_test_ptp_ts_ret extends vg_test_ptp_base;
  int bursts = 40;
  int burst_len = 64;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 60_000_000;
    void'($value$plusargs("BURSTS=%d", bursts));
  endfunction

  virtual task run();
    real             ppm = -100.0;
    int              n_frames = 0;
    bit [31:0]       v;
    bit [23:0]       eg = 24'($urandom_range(400 * 256, 0));
    longint unsigned sec0 = {$urandom_range(65535), $urandom};
    longint unsigned ns0 = $urandom_range(999_000_000, 0);
    bit [31:0]       incr = 32'(longint'(2.56 * (1.0 + (real'($urandom_range(100)) - 50.0) * 1.0e-6)
                                         * 16777216.0 + 0.5));
    void'($value$plusargs("PMA_PPM=%f", ppm));
    bring_up($urandom_range(65), ppm);
    set_incr(incr);
    set_time(sec0, ns0);
    set_latencies(eg, 24'd0);
    set_rx_ts_en(1'b1);
    env.g_core.wait_cycles(200);
    env.sb_line.prio_check = 1'b0;
    env.sb_rx.allow_skip = 1'b0;
    env.tx_drv.gap_pct = 0;
    // PTX_TS_DROPS is read-clear: start from zero.
    env.reg_read(16'h101c, v);
    for (int b = 0; b < bursts; b++) begin
      for (int i = 0; i < burst_len; i++) begin
        int hlen = ($urandom_range(3) != 0) ? 60 : $urandom_range(136, 60);
        send(make_frame(hlen, 3'($urandom_range(env.num_classes - 1)), 2'd1));
        n_frames++;
      end
      drain();
      chk.take_rx_line();
    end
    drain();
    env.reg_read(16'h101c, v);
    if (v != 0) fail($sformatf("PTX_TS_DROPS %0d with frames of at least 64 octets", v));
    ts_metrics(1'b1, 1'b0);
    if (chk.phases_seen(1'b1) != 32)
      fail($sformatf("/S/ blocks left on %0d of the 32 TX gearbox phases", chk.phases_seen(1'b1)));
    if (chk.n_tx < n_frames)
      fail($sformatf("%0d TX timestamps checked of %0d frames", chk.n_tx, n_frames));
    if (vg_sva_meas_pkg::ptx_ts_recs < n_frames || vg_sva_meas_pkg::ptx_ts_presented < n_frames)
      fail($sformatf("record checker: %0d records taken, %0d presented, of %0d frames (not bound?)",
                     vg_sva_meas_pkg::ptx_ts_recs, vg_sva_meas_pkg::ptx_ts_presented, n_frames));
    vg_report::metric("ptx_ts_return_max_cycles", real'(vg_sva_meas_pkg::ptx_ts_ret_max), "cycles");
    vg_report::metric("ptx_ts_return_min_cycles", real'(vg_sva_meas_pkg::ptx_ts_ret_min), "cycles");
    vg_report::metric("ptx_ts_depth_max", real'(vg_sva_meas_pkg::ptx_ts_depth_max), "blocks");
    vg_report::metric("ptx_ts_pop_gap_min_cycles", real'(vg_sva_meas_pkg::ptx_ts_pop_gap_min),
                      "cycles");
    if (env.sb_line.report() != 0) fail("line scoreboard");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
