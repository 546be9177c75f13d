// ptp_step_25g / sensor_ptp_step_10g: steps of the PTP clock (registers, tsu window: a step
// "adds the signed offset on top of that cycle's increment, with the carry or borrow of the
// nanoseconds into the seconds in the same cycle"; TSU_OFS_SEC_HI.NEG subtracts the whole
// offset) against the testbench copy of the clock (vg_ptp_model), which compares the time bus
// on every core cycle and so the time right after every step. Grid, for the increments 2.56 ns
// (reset value), 0.0625 ns and 255.99 ns (the largest TSU_INCR): both signs; offset
// nanoseconds 0, 1, 147,483,648, 500,000,000 and 999,999,999 (both ends of the range of
// TSU_OFS_NS and values around 2^31 - 2 x 10^9); offset seconds 0, 1 and 2^48 - 1 (both ends
// of the 48-bit range); the clock just after the start of a second, in its middle and just
// before its end when the step takes effect. The clock is set first (TSU_SET_* also at 0 and
// 999,999,999 ns), the offset written, then TSU_CMD.STEP: a calibration step per increment gives
// the time between the set and the step so that the clock value before the step falls where
// intended; the value the bus showed in the cycle before each step is recorded and the test
// fails unless every (sign, end of the second) pair was reached within 6 increments plus
// 2 ns of the boundary. Two cases of a negative step with a borrow of more than the increment: from
// 401.000000004 s by -2.5 s and from 404.074 s by -0.466075062 s. Then 40 random steps from
// random times. Checks: a tsu_time_step pulse for every step, the bus equal to the model on
// every cycle (no mismatch).
// METRIC ptp_steps_checked.
class vg_test_ptp_step extends vg_test_ptp_base;
  // Bus values of the cycle before and of the cycle of the last step pulse.
  longint unsigned pre_sec;
  longint unsigned pre_ns;
  longint unsigned post_sec;
  longint unsigned post_ns;
  int              n_pulses = 0;
  int              n_steps = 0;
  bit              reached[string];

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    watchdog_cycles = 20_000_000;
  endfunction

  task step_monitor();
    longint unsigned ps = 0;
    longint unsigned pn = 0;
    forever begin
      @(posedge env.ptp_vif.clk);
      if (env.ptp_vif.step === 1'b1) begin
        pre_sec = ps;
        pre_ns = pn;
        post_sec = env.ptp_vif.sec;
        post_ns = env.ptp_vif.ns;
        n_pulses++;
      end
      ps = env.ptp_vif.sec;
      pn = env.ptp_vif.ns;
    end
  endtask

  // Offset registers, then set to (sec, ns), then the step command: the step takes effect a
  // fixed number of cycles (give or take one) after the set.
  task set_then_step(longint unsigned sec, longint unsigned ns, bit neg,
                     longint unsigned off_sec, longint unsigned off_ns);
    int p0;
    tsu_write(VG_TSU_OFS_NS, 32'(off_ns));
    tsu_write(VG_TSU_OFS_SEC_LO, 32'(off_sec));
    tsu_write(VG_TSU_OFS_SEC_HI, (32'(neg) << VG_TSU_OFS_NEG) | 32'(16'(off_sec >> 32)));
    set_time(sec, ns);
    p0 = n_pulses;
    ptp.expect_step(neg, off_sec, off_ns);
    tsu_write(VG_TSU_CMD, 32'h1 << VG_TSU_CMD_STEP);
    env.g_core.wait_cycles(8);
    if (ptp.step_pending || n_pulses != p0 + 1)
      fail("TSU_CMD.STEP: no tsu_time_step within 8 cycles of the write");
    n_steps++;
  endtask

  // Nanoseconds from the set to the clock value before the step, for the current increment.
  task calibrate(output longint unsigned e);
    set_then_step(1000, 0, 1'b0, 0, 0);
    e = (pre_sec - 1000) * 64'd1_000_000_000 + pre_ns;
    $display("INFO  %s: increment %0.4f ns: clock %0d ns past the set before the step", name,
             ptp.incr_ns(), e);
  endtask

  // One step with the clock before it at about target nanoseconds into a second.
  task step_at(longint unsigned sec, longint unsigned target, longint unsigned e, bit neg,
               longint unsigned off_sec, longint unsigned off_ns);
    longint t = longint'(target) - longint'(e);
    longint unsigned s = sec;
    real inc = ptp.incr_ns();
    string where;
    longint m0 = ptp.mismatches;
    while (t < 0) begin
      t += 1_000_000_000;
      s = (s + 64'hffff_ffff_ffff) & 64'hffff_ffff_ffff;
    end
    set_then_step(s, longint'(t), neg, off_sec, off_ns);
    if (pre_ns < 6.0 * inc + 2.0) where = "start";
    else if (pre_ns > 1_000_000_000 - 6.0 * inc - 3.0) where = "end";
    else where = "middle";
    reached[$sformatf("%0d_%s", neg, where)] = 1'b1;
    if (ptp.mismatches != m0)
      $display("INFO  step %0s%0d s %0d ns from %0d s %0d ns (increment %0.4f ns): bus %0d s %0d ns",
               neg ? "-" : "+", off_sec, off_ns, pre_sec, pre_ns, inc, post_sec, post_ns);
  endtask

  virtual task run();
    bit [31:0] incrs[3] = '{32'h028f_5c29, 32'h0010_0000, 32'hffff_ffff};
    longint unsigned offs_ns[5] = '{0, 1, 147_483_648, 500_000_000, 999_999_999};
    longint unsigned offs_sec[3] = '{0, 1, 48'hffff_ffff_ffff};
    build_checkers();
    power_on(s25g, 0.0, vg_serdes::LOOPBACK);
    fork
      ptp.run();
      step_monitor();
    join_none
    env.g_core.wait_cycles(20);
    // Sets at both ends of the nanoseconds.
    set_time(5000, 0);
    env.g_core.wait_cycles(50);
    set_time(5000, 999_999_999);
    env.g_core.wait_cycles(50);
    foreach (incrs[k]) begin
      longint unsigned e;
      longint unsigned inc = longint'(incrs[k][31:24]) + 1;
      longint unsigned targets[3];
      if (incrs[k] != 32'h028f_5c29) set_incr(incrs[k]);
      calibrate(e);
      targets = '{inc / 2 + 2, 500_000_000, 1_000_000_000 - inc / 2 - 3};
      foreach (targets[t])
      foreach (offs_ns[i])
      foreach (offs_sec[j])
      for (int neg = 0; neg < 2; neg++) begin
        longint unsigned sec = 64'h0000_1000_0000 + longint'($urandom_range(1_000_000));
        step_at(sec, targets[t], e, neg[0], offs_sec[j], offs_ns[i]);
      end
      // Seconds at both ends of the 48-bit range.
      step_at(0, inc / 2 + 2, e, 1'b1, 0, 999_999_999);
      step_at(1, inc / 2 + 2, e, 1'b1, 1, 999_999_999);
      step_at(48'hffff_ffff_ffff, 1_000_000_000 - inc / 2 - 3, e, 1'b0, 0, 999_999_999);
      step_at(48'hffff_ffff_fffe, 1_000_000_000 - inc / 2 - 3, e, 1'b0, 1, 999_999_999);
    end
    set_incr(32'h028f_5c29);
    // The two cases of a negative step with a large borrow.
    set_then_step(401, 4, 1'b1, 2, 500_000_000);
    set_then_step(404, 74_000_000, 1'b1, 0, 466_075_062);
    // Random steps from random times.
    for (int i = 0; i < 40; i++)
      set_then_step({$urandom_range(65535), $urandom}, $urandom_range(999_999_999),
                    1'($urandom), ($urandom_range(3) == 0) ? {$urandom_range(65535), $urandom} :
                    $urandom_range(3), $urandom_range(999_999_999));
    env.g_core.wait_cycles(100);
    for (int n = 0; n < 2; n++) begin
      string ends[2] = '{"start", "end"};
      foreach (ends[w])
      if (!reached.exists($sformatf("%0d_%s", n, ends[w])))
        fail($sformatf("no %s step from the %s of a second", (n != 0) ? "negative" : "positive",
                       ends[w]));
    end
    if (ptp.mismatches > 0) fail($sformatf("time bus left the model %0d times", ptp.mismatches));
    vg_report::metric("ptp_steps_checked", n_steps, "steps");
  endtask
endclass
