// preempt_verify_ret_10g / sensor_preempt_verify_ret_10g: the verify count and spacing when
// the verification restarts after a link failure and after a soft reset (register map, txmm
// window: with MERGE_EN set the link coming up enters VERIFYING, "a verify mPacket goes at the
// next mPacket boundary ..., then one every TXMM_VERIFY_TIME ms until a respond mPacket is
// received ... or the TXMM_VERIFY_LIMIT-th verify has waited"; INITIAL after every link
// failure; IEEE 802.3 Clause 99, verify process). A link partner that sends idles and never
// answers (SerDes PARTNER); TXMM_MS_CYCLES 2000, TXMM_VERIFY_TIME 1 (one verify time is 2000
// core cycles, 5.12 us), TXMM_VERIFY_LIMIT 3, class 0 preemptable, MERGE_EN with verification.
// Rounds: setting MERGE_EN; then, each twice, signal detect low for 0.3 to 6 us, invalid sync
// headers (receive bit errors at a rate of 0.3 for 3 us, which loses block lock), and
// MAC_CTRL.SOFT_RST set for 300 ns and cleared with MERGE_EN kept; the order shuffled. After
// each event, from its start: exactly three verify mPackets on the TX line (mPacket checker),
// each one verify time after the one before (within 0.5 us), the first within one verify time
// of the link being up again (LINK_STATUS clean); TXMM_STATUS VERIFYING before the third one's
// wait has ended and FAILED from 5 us after it, and no fourth verify mPacket then.
// METRIC verify_ret_rounds.
class vg_pre_test_verify_ret extends vg_pre_test_base;
  localparam int unsigned MS_CYC = 2000;
  int n_rounds = 0;

  function new(string name, vg_env env);
    super.new(name, env, 1'b0);
    watchdog_cycles = 20_000_000;
  endfunction

  // The verification of one round: verify mPackets started after t0 (the event), t_up the
  // time the link was seen up again.
  task check_round(string what, int v0, realtime t_up);
    realtime per = real'(MS_CYC) * env.g_core.period_ps();
    realtime t_fail;
    bit [31:0] v;
    longint c0 = env.g_core.vif.cycles;
    while (env.mpkt.n_verify == v0 && env.g_core.vif.cycles - c0 < 4 * MS_CYC)
      env.g_core.wait_cycles(10);
    if (env.mpkt.n_verify == v0) begin
      fail($sformatf("%s: no verify mPacket within %0d cycles of the link being up", what,
                     4 * MS_CYC));
      return;
    end
    if (env.mpkt.verify_t[v0] > t_up + per)
      fail($sformatf("%s: first verify mPacket %0.3f us after the link was seen up", what,
                     (env.mpkt.verify_t[v0] - t_up) / 1.0e6));
    t_fail = env.mpkt.verify_t[v0] + 3 * per;
    if (t_fail - 1.5us > $realtime) #(t_fail - 1.5us - $realtime);
    env.reg_read(TXMM_STATUS, v);
    if (v[6:4] != 3'(vg_ref_model::MM_VERIFYING))
      fail($sformatf("%s: TXMM_STATUS 0x%08x before the third verify's wait has ended, expected VERIFYING",
                     what, v));
    #(t_fail - $realtime + 5us);
    env.reg_read(TXMM_STATUS, v);
    if (v[6:4] != 3'(vg_ref_model::MM_FAILED))
      fail($sformatf("%s: TXMM_STATUS 0x%08x after three unanswered verify mPackets, expected FAILED",
                     what, v));
    #(per);
    if (env.mpkt.n_verify - v0 != 3)
      fail($sformatf("%s: %0d verify mPackets, expected 3 (TXMM_VERIFY_LIMIT)", what,
                     env.mpkt.n_verify - v0));
    for (int i = v0 + 1; i < env.mpkt.n_verify; i++) begin
      realtime d = env.mpkt.verify_t[i] - env.mpkt.verify_t[i-1];
      $display("INFO  %s: verify mPacket %0d %0.3f us after the one before", what, i - v0,
               d / 1.0e6);
      if (d < per - 0.5us || d > per + 0.5us)
        fail($sformatf("%s: verify mPackets %0d and %0d %0.3f us apart, expected %0.3f us", what,
                       i - v0, i - v0 + 1, d / 1.0e6, per / 1.0e6));
    end
    n_rounds++;
  endtask

  task link_event(int kind, output string what);
    case (kind)
      0: begin
        int ns_low = $urandom_range(6000, 300);
        what = $sformatf("signal detect low for %0d ns", ns_low);
        env.serdes.vif.signal_detect <= 1'b0;
        #(ns_low * 1ns);
        env.serdes.vif.signal_detect <= 1'b1;
      end
      1: begin
        what = "invalid sync headers for 3 us";
        env.serdes.set_ber(0.3);
        #(3us);
        env.serdes.set_ber(0.0);
      end
      default: begin
        what = "soft reset with MERGE_EN set";
        env.line_monitor_stop();
        env.reg_write(16'h0010, 32'h103);
        #(300ns);
        env.reg_write(16'h0010, 32'h3);
        env.line_monitor_restart();
      end
    endcase
  endtask

  virtual task run();
    int kinds[$] = '{0, 0, 1, 1, 2, 2};
    int v0;
    string what;
    setup(vg_serdes::PARTNER);
    env.serdes.lp.framer.ipg = 12;
    env.reg_write(TXMM_MS_CYCLES, 32'(MS_CYC));
    env.reg_write(TXMM_VERIFY_TIME, 32'd1);
    env.reg_write(TXMM_VERIFY_LIMIT, 32'd3);
    v0 = env.mpkt.n_verify;
    set_merge(8'h01, 1'b1, 1'b0, 0);
    check_round("MERGE_EN set", v0, $realtime);
    env.model.verify_done(1'b0);
    sync_checker();
    kinds.shuffle();
    foreach (kinds[i]) begin
      realtime t_up;
      v0 = env.mpkt.n_verify;
      link_event(kinds[i], what);
      wait_link(300);
      t_up = $realtime;
      check_round(what, v0, t_up);
    end
    if (n_rounds != 7) fail($sformatf("%0d of 7 rounds checked", n_rounds));
    vg_report::metric("verify_ret_rounds", n_rounds, "rounds");
  endtask
endclass
