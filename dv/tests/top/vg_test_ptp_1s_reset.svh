// ptp_onestep_reset_10g / sensor_ptp_onestep_reset_10g: one-step timestamps as the first PTP
// frame after each kind of datapath reset at 10G. The datapath reset is the AND of the four
// external resets and the inverse of MAC_CTRL.SOFT_RST (interfaces page, "Resets"); the
// register windows and the PTP clock keep their state through a soft reset and through the
// resets of the host and PMA domains. Kinds: power-on (random initial state), MAC_CTRL.SOFT_RST,
// and the external resets rst_tx_pma_n, rst_rx_pma_n and rst_host_n, each asserted alone for
// 20 of its clock cycles and released; every kind after power-on three times, in a shuffled
// order. After each reset (no frame in flight) and the link up again: the first timestamped
// frame is a one-step Sync of the Scapy PTP frame set with the origin command
// (VG_TSCMD_ORIGIN) or the transparent command (VG_TSCMD_ONE_STEP), or a two-step frame with
// the one-step Sync right behind it, then eight more frames with random commands. Checks, by
// the timestamp checker (vg_ts_checker) against the SerDes model's departure of the first bit
// of the /S/ block at the PMA interface plus TSU_EGRESS_LAT and the PTP clock model: every
// completion in order with its status; every timestamp within one core cycle plus the
// rounding to whole nanoseconds (two-step: to the nearest, +-0.5 ns; one-step: fraction
// dropped, up to 1 ns early); the one-step line frame equal, octet by octet, to the model's
// frame for its completion's time (originTimestamp or correctionField), FCS by zlib.
// METRIC onestep_first_err_max_ns (worst error of the first one-step frame after a reset),
// ts_tx_err_max_cycles.
class vg_test_ptp_1s_reset extends vg_test_ptp_onestep;
  real first_err_max = 0.0;
  int  n_trials = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 40_000_000;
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

  // Every frame sent has been seen on the line and every completion has come.
  task settle();
    longint t0;
    drain();
    t0 = env.g_core.vif.cycles;
    while (sent_by_sa.size() != 0 && (env.g_core.vif.cycles - t0) < 2_000_000)
      env.g_core.wait_cycles(100);
    env.g_core.wait_cycles(2000);
    if (sent_by_sa.size() != 0)
      fail($sformatf("%0d host frames never on the line", sent_by_sa.size()));
  endtask

  // The receive-side line monitor is taken off the SerDes during the reset (the words of a
  // datapath reset are no 64b/66b stream) and locks again afterwards.
  task do_reset(int kind, output string what);
    env.line_monitor_stop();
    env.serdes.rx_line = null;
    case (kind)
      0: begin
        what = "MAC_CTRL.SOFT_RST";
        env.reg_write(16'h0010, 32'h103);
        env.g_core.wait_cycles(64);
        env.reg_write(16'h0010, 32'h3);
      end
      1: begin
        what = "rst_tx_pma_n";
        env.g_txp.assert_reset();
        env.g_txp.release_reset(20);
      end
      2: begin
        what = "rst_rx_pma_n";
        env.g_rxp.assert_reset();
        env.g_rxp.release_reset(20);
      end
      default: begin
        what = "rst_host_n";
        env.g_host.assert_reset();
        env.g_host.release_reset(20);
      end
    endcase
    env.g_core.wait_cycles(64);
    env.line_monitor_restart();
    wait_link(300);
    rx_line.reset_lock();
    env.serdes.rx_line = rx_line;
    env.reg_write(16'h0020, 32'h1f_ffff);
  endtask

  // The first timestamped frames after a reset; the error of the one-step frame is taken from
  // the checker's matched completions.
  task trial(string what, int variant);
    vg_frame s;
    bit [1:0] cmd = (variant % 2 == 0) ? VG_TSCMD_ORIGIN : VG_TSCMD_ONE_STEP;
    bit [7:0] id;
    bit       found = 1'b0;
    chk.matched.delete();
    if (variant >= 2) send(tag(make_frame($urandom_range(200, 46), 3'($urandom_range(7)),
                                          VG_TSCMD_TWO_STEP)));
    s = pframe($urandom_range(1) ? "ptp_sync" : "ptp_vlan_sync", cmd);
    id = s.tsid;
    send(s);
    for (int i = 0; i < 8; i++)
      case ($urandom_range(2))
        0: send(pframe("ptp_sync", rand_cmd()));
        1: send(tag(make_frame($urandom_range(600, 46), 3'($urandom_range(7)), VG_TSCMD_TWO_STEP)));
        default: send(tag(make_frame($urandom_range(600, 46), 3'($urandom_range(7)), rand_cmd())));
      endcase
    settle();
    foreach (chk.matched[i]) begin
      real d = budget(i, what);
      string behind;
      if (chk.matched[i].id != id || !chk.matched[i].onestep) continue;
      behind = (variant >= 2) ? ", behind a two-step frame" : "";
      $display("INFO  %s: first one-step (command %0d%s): %0.3f ns from the model", what, cmd,
               behind, d);
      if ((d < 0 ? -d : d) > first_err_max) first_err_max = (d < 0 ? -d : d);
      found = 1'b1;
    end
    if (!found) fail($sformatf("%s: no completion of the first one-step frame (ID %0d)", what, id));
    n_trials++;
  endtask

  virtual task run();
    int kinds[$];
    read_ptp_set();
    bring_up($urandom_range(65), 0.0);
    env.line_sb_off = 1'b1;
    chk.check_rx = 1'b0;
    chk.keep_matched = 1'b1;
    chk.tol_cycles = 1.0 + 1.0 / 2.56;  // the budget per command: budget()
    set_latencies(24'($urandom_range(300 * 256)), 24'($urandom_range(300 * 256)));
    set_time({$urandom_range(65535), $urandom}, $urandom_range(999_000_000));
    trial("power-on", $urandom_range(3));
    for (int r = 0; r < 3; r++) for (int k = 0; k < 4; k++) kinds.push_back(k);
    kinds.shuffle();
    foreach (kinds[i]) begin
      string what;
      do_reset(kinds[i], what);
      trial(what, $urandom_range(3));
    end
    ts_metrics(1'b1, 1'b0);
    if (chk.n_onestep_line != n_updated)
      fail($sformatf("%0d updated line frames, %0d compared with the model for their completion",
                     n_updated, chk.n_onestep_line));
    vg_report::metric("onestep_first_err_max_ns", first_err_max, "ns");
    $display("INFO  %0d resets with a one-step frame first", n_trials);
  endtask
endclass
