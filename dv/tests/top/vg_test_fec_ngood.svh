// fec_lock_ngood1_25g / sensor_fec_lock_ngood1_10g: BASE-R FEC block lock with
// PRX_FEC_LOCK.N_GOOD = 1 (registers, pcs_rx window: N_GOOD 1 to 255; M_BAD 8), loopback
// through the SerDes model with FEC on in both directions. PRX_FEC_LOCK = 0x0801 is written
// with PTX_CTRL.FEC_EN and PRX_FEC_CTRL while MAC_CTRL.SOFT_RST holds the datapath (the
// fields are quasi-static). The decoder hunts from the power-on boundary and then from a new
// boundary after each of n_slips slips of the receive stream (a new SerDes bit offset, drawn
// so that the FEC word boundary and the position inside the FEC block both move). After each
// lock: PRX_FEC_STATUS locked, the link up, and 30 random frames through the loopback arrive
// intact and in order (line and host RX scoreboards, zlib FCS). Every block the decoder hands
// to the PCS while fec_lock is high must belong to the locked candidate: the decoder's bound
// checker (vg_fec_dec_sva, in every build of the bench) requires, in lock, block index k + 1
// after k, and after 31 one empty cycle and block 0, and stops the run otherwise.
// METRIC fec_ngood1_locks.
class vg_test_fec_ngood extends vg_test_fec;
  int n_slips;
  int n_locks = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g, vg_test_fec::M_LOCK);
    n_slips = s25g ? 12 : 6;
    watchdog_cycles = 200_000_000;
  endfunction

  task setup_ngood();
    int off = $urandom_range(65);
    rx_line = new("rx_line", env.serdes.vif);
    rx_line.tap_en = 1'b1;
    rx_line.check_blocks = 1'b0;
    rx_line.dfr.report_errors = 1'b0;
    rx_line.track_time = 1'b1;
    env.line_mon.track_time = 1'b1;
    env.serdes.rx_line = rx_line;
    env.serdes.bit_offset = off;
    $display("INFO  %s: SerDes bit offset %0d", name, off);
    power_on(s25g, 0.0, vg_serdes::LOOPBACK);
    env.line_monitor_stop();
    env.set_fec(1'b1);
    env.reg_write(16'h0010, 32'h100 | (32'(s25g) << 4));
    env.g_core.wait_cycles(64);
    env.reg_write(PTX_CTRL, 32'h2);
    env.reg_write(PRX_FEC_CTRL, 32'h3);
    env.reg_write(PRX_FEC_LOCK, 32'h0801);
    env.g_core.wait_cycles(64);
    env.reg_write(16'h0010, 32'(s25g) << 4);
    env.g_core.wait_cycles(64);
    env.line_monitor_restart();
    env.reg_expect(PRX_FEC_LOCK, 32'h0801, 32'hffff_ffff, "PRX_FEC_LOCK written");
    env.reg_write(16'h0014, 32'(max_len()));  // MAX_FRAME_LEN
    env.reg_write(16'h9000, 32'h5);           // PROMISC, BCAST_EN, DEFAULT_CLASS 0
    enable_mac(s25g);
  endtask

  task after_lock(string what);
    recover_and_check(what);
    env.reg_expect(PRX_FEC_STATUS, 32'h1, 32'h1, {what, ": FEC block lock"});
    n_locks++;
  endtask

  virtual task run();
    setup_ngood();
    env.discard = 1'b1;
    after_lock("power-on");
    for (int i = 0; i < n_slips; i++) begin
      int k;
      do k = $urandom_range(65);
      while (k == env.serdes.bit_offset);
      env.discard = 1'b1;
      fresh_checkers($sformatf("slip%0d", i));
      $display("INFO  %s: SerDes bit offset %0d -> %0d", name, env.serdes.bit_offset, k);
      env.serdes.bit_offset = k;
      rx_line.reset_lock();
      // the decoder first loses its lock (M_BAD uncorrectable FEC blocks), then hunts
      env.g_core.wait_cycles(4000);
      after_lock($sformatf("slip %0d", i));
    end
    vg_report::metric("fec_ngood1_locks", n_locks, "locks");
  endtask
endclass
