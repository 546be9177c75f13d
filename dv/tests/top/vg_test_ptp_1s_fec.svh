// ptp_onestep_fec_25g / ptp_onestep_fec_10g / sensor_ptp_onestep_fec_10g: one-step timestamps
// with BASE-R FEC on in both directions (PTX_CTRL.FEC_EN and PRX_FEC_CTRL written under
// MAC_CTRL.SOFT_RST), loopback, PMA clocks on their nominal rates. The BASE-R FEC page
// ("Timestamps") keeps the time-stamp unit's reference points and error budget: the departure
// of a block is that of its first bit (its transcode bit), k UI into word k of its FEC block
// for block position k. One-step Syncs and Delay_Reqs of the Scapy PTP frame sets with the
// origin command (VG_TSCMD_ORIGIN) and the transparent command (VG_TSCMD_ONE_STEP), among
// two-step PTP frames, frames of random lengths (46 to 1500 octets) with random commands and
// no command, back to back and with gaps, so that the /S/ blocks of the one-step frames fall on
// every one of the 32 block positions of the FEC block. Checks, by the timestamp checker
// (vg_ts_checker) against the SerDes and line models and the PTP clock model: every completion
// in order with its status; every timestamp within one core cycle plus the rounding to whole
// nanoseconds (two-step: to the nearest, +-0.5 ns; one-step: fraction dropped, up to 1 ns
// early) of the departure of the first bit of the /S/ block plus TSU_EGRESS_LAT;
// every one-step line frame equal to the model's frame for its completion's time, FCS by zlib.
// The test fails unless one-step frames were checked at all 32 block positions.
// METRIC onestep_fec_positions, onestep_fec_err_max_ns, ts_tx_err_max_cycles.
class vg_test_ptp_1s_fec extends vg_test_ptp_onestep;
  real err_lo[32];
  real err_hi[32];
  bit  pos_seen[32];

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    fec = 1'b1;
    watchdog_cycles = 80_000_000;
  endfunction

  // The error budget of each matched completion (time-stamp unit page, "Error budget": one
  // core cycle; TX framer and completion word: a two-step time is rounded to the nearest
  // nanosecond, a one-step time has its fraction dropped, up to 1 ns early): two-step within
  // +-(T_c + 0.5 ns), one-step within -(T_c + 1 ns) .. +T_c. Returns the error in ns.
  function real budget(int i, string what);
    bit [95:0] w = chk.matched[i].cpl;
    real d = vg_ptp_model::diff_ns(w[79:32], real'(w[31:0]), chk.matched[i].sec,
                                   chk.matched[i].ns);
    real lo = chk.matched[i].onestep ? -(2.56 + 1.0) : -(2.56 + 0.5);
    real hi = chk.matched[i].onestep ? 2.56 : 2.56 + 0.5;
    if (chk.matched[i].valid && (d < lo || d > hi))
      fail($sformatf("%s: %s timestamp ID %0d %0.3f ns from the model, budget %0.2f .. %0.2f ns (phase %0d)",
                     what, chk.matched[i].onestep ? "one-step" : "two-step", chk.matched[i].id, d,
                     lo, hi, chk.matched[i].phase));
    return d;
  endfunction

  function void take_matched();
    foreach (chk.matched[i]) begin
      int  k = chk.matched[i].phase;
      real d = budget(i, $sformatf("FEC block position %0d", k));
      if (!chk.matched[i].onestep || !chk.matched[i].valid || k < 0 || k >= 32) continue;
      if (!pos_seen[k] || d < err_lo[k]) err_lo[k] = d;
      if (!pos_seen[k] || d > err_hi[k]) err_hi[k] = d;
      pos_seen[k] = 1'b1;
    end
    chk.matched.delete();
  endfunction

  virtual task run();
    string kinds[4] = '{"ptp_sync", "ptp_vlan_sync", "ptp_delay_req", "ptp_vlan_delay_req"};
    int    n_pos = 0;
    real   worst = 0.0;
    read_ptp_set();
    bring_up($urandom_range(65), 0.0);
    env.line_sb_off = 1'b1;
    chk.check_rx = 1'b0;
    chk.keep_matched = 1'b1;
    chk.tol_cycles = 1.0 + 1.0 / 2.56;  // the budget per command: budget()
    set_latencies(24'($urandom_range(300 * 256)), 24'($urandom_range(300 * 256)));
    set_time({$urandom_range(65535), $urandom}, $urandom_range(999_000_000));
    for (int r = 0; r < 8; r++) begin
      env.tx_drv.gap_pct = (r % 2 == 0) ? 0 : 30;
      for (int i = 0; i < 80; i++) begin
        send(pframe(kinds[$urandom_range(3)], rand_cmd()));
        case ($urandom_range(3))
          0: send(tag(make_frame($urandom_range(1500, 46), 3'($urandom_range(7)), rand_cmd())));
          1: send(tag(make_frame($urandom_range(1500, 46), 3'($urandom_range(7)),
                                 VG_TSCMD_TWO_STEP)));
          2: send(tag(make_frame($urandom_range(1500, 46), 3'($urandom_range(7)), VG_TSCMD_NONE)));
          default: send(pframe("ptp_follow_up", VG_TSCMD_TWO_STEP));
        endcase
      end
      drain();
      begin
        longint t0 = env.g_core.vif.cycles;
        while (sent_by_sa.size() != 0 && (env.g_core.vif.cycles - t0) < 4_000_000)
          env.g_core.wait_cycles(100);
      end
      env.g_core.wait_cycles(2000);
      take_matched();
    end
    ts_metrics(1'b1, 1'b0);
    if (sent_by_sa.size() != 0) fail($sformatf("%0d host frames never on the line", sent_by_sa.size()));
    if (chk.n_onestep_line != n_updated)
      fail($sformatf("%0d updated line frames, %0d compared with the model for their completion",
                     n_updated, chk.n_onestep_line));
    foreach (pos_seen[k]) begin
      if (!pos_seen[k]) continue;
      n_pos++;
      if (-err_lo[k] > worst) worst = -err_lo[k];
      if (err_hi[k] > worst) worst = err_hi[k];
      $display("INFO  FEC block position %2d: one-step error %0.3f .. %0.3f ns", k, err_lo[k],
               err_hi[k]);
    end
    if (n_pos != 32) fail($sformatf("one-step /S/ blocks at %0d of the 32 FEC block positions", n_pos));
    vg_report::metric("onestep_fec_positions", n_pos, "positions");
    vg_report::metric("onestep_fec_err_max_ns", worst, "ns");
  endtask
endclass
