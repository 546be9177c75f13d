// Loss across a wake (test plan, "Power"; power page, "Clock gating": register access
// wake, the TXQ_HOST wake by s_axis_tx_tvalid), pwr_wake_loss_25g, gateway at 25G, gating on
// for every unit at the reset hold. The accesses and the TVALID are aimed at the moment a
// gate closes, from the gate's run level in its own clock domain (power probe vg_pwr_if):
// - Register access: per gated window (txq, tsel, txmm, txfr, rxmac, rxcls, stats; gate of the
//   register map), every gate stopped; access A (a write) opens the window's gate; access B
//   (in turn a write of another register of the window and a read of one written before)
//   starts at A's end plus the time the gate took to close behind the last A, plus d (-24 ..
//   +12 core cycles, every value once per window): B comes while the hold runs out, as the gate
//   closes, or while it is closed. Then every register of the window used here is read back.
//   Expected values: the register map's reset values (register model vg_reg_model) and the
//   values written (the value under the register's write mask); any mismatch, PSLVERR or
//   time-out fails. Outcome per B: the cycles the gate was closed before B's wake reopened it
//   (0: B held it open); the sweep must give 0, 1 to 2 and more than 2 for every window.
// - Host TX: every gate stopped; host frame A; frame B's first TVALID at A's last beat plus the
//   time TXQ_HOST took to close behind the last A plus d (-6 .. +4 host cycles, each three
//   times); the line scoreboard takes every frame once and intact (none lost, none
//   duplicated); TREADY low while TXQ_HOST is stopped (bound checker vg_pwr_xfer_sva).
//   Outcome per B: host cycles TXQ_HOST was closed at B's first TVALID (0: still running);
//   the sweep must give 0, 1 to 2 and more than 2.
// The gating monitor and both scoreboards judge the whole run.
class vg_pwr_test_wake_loss extends vg_pwr_test_base;
  localparam int RD_MIN = -24;
  localparam int RD_MAX = 12;
  localparam int TD_MIN = -6;
  localparam int TD_MAX = 4;
  virtual vg_pwr_if pif;
  // Per gate, from its run level in its own domain: cycle counts of its clock domain.
  longint           cyc[vg_pwr_model::NG];
  longint           close_cyc[vg_pwr_model::NG];  // first cycle without an edge, last close
  longint           open_cyc[vg_pwr_model::NG];   // first edge after the last close
  bit               run_q[vg_pwr_model::NG];
  bit [31:0]        shadow[bit [15:0]];
  int               gap_bins[int][3];  // per window: B held the gate open, closed 1..3, > 3
  int               gap_hist[int][9];  // per window: closed cycles 0 .. 7, 8 or more
  int               near_kind[int][2];  // per window: writes and reads B with gap 0 .. 3
  int               tv_bins[3];
  bit               tv_q = 1'b0;
  int               tv_closed = 0;  // TXQ_HOST cycles closed at the last TVALID rise (0: ran)
  longint           tv_count = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    ts_pct = 0;
    pif = vg_pwr_probe::vif;
    foreach (cyc[g]) begin
      cyc[g] = 0;
      close_cyc[g] = -1;
      open_cyc[g] = -1;
      run_q[g] = 1'b1;
    end
  endfunction

  task watch_core();
    forever begin
      @(posedge pif.clk_core);
      for (int g = 0; g < vg_pwr_model::NG; g++) if (!vg_pwr_model::host_domain(g)) step(g);
    end
  endtask

  task watch_host();
    forever begin
      @(posedge pif.clk_host);
      step(vg_pwr_model::G_TXQ_HOST);
      step(vg_pwr_model::G_RXCLS_HOST);
      // TVALID rising: how long TXQ_HOST had been closed (this cycle included), 0 if running.
      if (pif.host_tx_valid === 1'b1 && !tv_q) begin
        int g = vg_pwr_model::G_TXQ_HOST;
        tv_closed = run_q[g] ? 0 : int'(cyc[g] - close_cyc[g]) + 1;
        tv_count++;
      end
      tv_q = (pif.host_tx_valid === 1'b1);
    end
  endtask

  function void step(int g);
    bit r = (pif.run[g] === 1'b1);
    cyc[g]++;
    if (!r && run_q[g]) close_cyc[g] = cyc[g];
    if (r && !run_q[g]) open_cyc[g] = cyc[g];
    run_q[g] = r;
  endfunction

  // Registers of a window used here: RW registers that no traffic of this test depends on,
  // and read-only registers whose reset value the register map gives and that stay there.
  function void window_regs(int w, output bit [15:0] rw[$], output bit [15:0] ro[$]);
    rw.delete();
    ro.delete();
    case (w)
      4: begin rw = '{16'h4004}; ro = '{16'h4030}; end  // TXQ_CT_THRESH (CT_EN 0); TXQ_FILL0
      5: begin rw = '{16'h5024, 16'h5028, 16'h503c}; ro = '{16'h5040}; end  // admin base, GB
      6: begin rw = '{16'h6008, 16'h6010}; end  // TXMM_VERIFY_TIME, TXMM_MS_CYCLES (no verify)
      7: begin rw = '{16'h7030, 16'h7034, 16'h7038}; end  // TXFR_FC_SA_LO/HI, XOFF_QUANTA
      8: begin rw = '{16'h8004, 16'h8008}; ro = '{16'h800c}; end  // RXM_STATION_LO/HI
      9: begin rw = '{16'h9178, 16'h917c, 16'h921c}; ro = '{16'h90c0}; end  // UC 15 (invalid)
      default: begin rw = '{16'hb010}; end  // STATS_WR_HI
    endcase
  endfunction

  // A legal random value for a register of the model (write mask, accepted range); the valid
  // bit of RXC_UC_HI15 stays 0.
  function bit [31:0] legal_value(bit [15:0] a);
    vg_reg_def d = env.regs.get(a);
    bit [31:0] v = $urandom & d.wmask;
    if (a == 16'h917c) v[31] = 1'b0;
    if (a == 16'h4004) v = 32'h40 + ($urandom & 32'h3f);
    if (!d.write_ok(v)) v = d.wr_min + ($urandom % (d.wr_max - d.wr_min + 1));
    return v & d.wmask;
  endfunction

  function bit [31:0] expect_of(bit [15:0] a);
    vg_reg_def d = env.regs.get(a);
    if (!shadow.exists(a)) shadow[a] = d.reset_val;
    return shadow[a];
  endfunction

  task wr(bit [15:0] a, bit [31:0] v);
    env.reg_write(a, v);
    shadow[a] = v & env.regs.get(a).wmask;
  endtask

  task rd_check(bit [15:0] a, string when);
    bit [31:0] v;
    bit [31:0] e = expect_of(a);
    env.reg_read(a, v);
    if (v != e)
      fail($sformatf("%s: %s (0x%04x) reads 0x%08x, register model 0x%08x", when,
                     env.regs.get(a).name, a, v, e));
  endtask

  task wait_all_closed(string when);
    int n = 0;
    while (chk.running() != 0 && n < 4000) begin
      env.g_core.wait_cycles(1);
      n++;
    end
    if (chk.running() != 0)
      fail($sformatf("%s: gates %s still running 4000 cycles after the last activity", when,
                     vg_pwr_model::mask_names(chk.running())));
  endtask

  task reg_sweep();
    int ws[7] = '{4, 5, 6, 7, 8, 9, 11};
    foreach (ws[wi]) begin
      int        w = ws[wi];
      int        g = vg_pwr_model::window_gate(w);
      bit [15:0] rw[$];
      bit [15:0] ro[$];
      int        ds[$];
      int        c_close = 20;  // core cycles from A's end to the close (measured)
      window_regs(w, rw, ro);
      gap_bins[w] = '{0, 0, 0};
      gap_hist[w] = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
      near_kind[w] = '{0, 0};
      // Reset values first, every gate stopped.
      wait_all_closed($sformatf("window 0x%0x", w));
      foreach (rw[i]) rd_check(rw[i], $sformatf("window 0x%0x, reset value", w));
      foreach (ro[i]) rd_check(ro[i], $sformatf("window 0x%0x, reset value", w));
      for (int d = RD_MIN; d <= RD_MAX; d++) ds.push_back(d);
      ds.shuffle();
      // Calibration: one write alone, the close behind it.
      begin
        longint a_end;
        wr(rw[0], legal_value(rw[0]));
        a_end = cyc[g];
        wait_all_closed($sformatf("window 0x%0x, calibration", w));
        if (close_cyc[g] > a_end) c_close = int'(close_cyc[g] - a_end);
      end
      foreach (ds[i]) begin
        string     when = $sformatf("window 0x%0x, d %0d", w, ds[i]);
        bit [15:0] a = rw[$urandom_range(rw.size() - 1)];
        bit [15:0] b = rw[$urandom_range(rw.size() - 1)];
        bit        b_read = i % 2;
        longint    a_end;
        longint    c0;
        longint    t_b;
        int        gap;
        wait_all_closed(when);
        env.g_core.wait_cycles($urandom_range(40, 0));
        wr(a, legal_value(a));
        a_end = cyc[g];
        c0 = close_cyc[g];
        t_b = a_end + c_close + ds[i];
        while (cyc[g] < t_b) env.g_core.wait_cycles(1);
        if (b_read) rd_check(b, when);
        else wr(b, legal_value(b));
        // A close behind A (B cannot move it) calibrates the next aim; the cycles until B's
        // wake reopened the gate are the outcome.
        if (close_cyc[g] != c0 && close_cyc[g] > a_end) begin
          gap = int'(open_cyc[g] - close_cyc[g]);
          if (open_cyc[g] < close_cyc[g]) gap = -1;
          c_close = int'(close_cyc[g] - a_end);
        end else gap = 0;
        if (gap < 0) fail($sformatf("%s: the gate did not reopen for access B", when));
        else begin
          gap_bins[w][(gap == 0) ? 0 : (gap <= 3) ? 1 : 2]++;
          gap_hist[w][(gap > 8) ? 8 : gap]++;
          if (gap <= 3) near_kind[w][b_read]++;
        end
        foreach (rw[j]) rd_check(rw[j], when);
        foreach (ro[j]) rd_check(ro[j], when);
      end
      $display("INFO  window 0x%0x (gate %s): B held the gate open %0d, %s %0d, %s %0d; %s %0d",
               w, vg_pwr_model::gate_name[g], gap_bins[w][0], "closed 1..3 cycles",
               gap_bins[w][1], "longer", gap_bins[w][2], "close cycles after A", c_close);
      $display("INFO  window 0x%0x: %s %p; %s %0d writes, %0d reads", w,
               "cycles closed before B reopened the gate, 0..7, 8+:", gap_hist[w],
               "B within 3 cycles of the close:", near_kind[w][0], near_kind[w][1]);
      // The sweep must reach the close itself (B's wake at most 3 cycles after it, or before
      // it), with a write and with a read, and the closed gate.
      if (near_kind[w][0] == 0 || near_kind[w][1] == 0)
        fail($sformatf("window 0x%0x: sweep missed a %s within 3 cycles of the close", w,
                       (near_kind[w][0] == 0) ? "write" : "read"));
      if (gap_bins[w][2] == 0)
        fail($sformatf("window 0x%0x: sweep missed an access to the closed gate", w));
    end
  endtask

  task tx_sweep();
    int ds[$];
    int g = vg_pwr_model::G_TXQ_HOST;
    int c_close = 24;  // host cycles from A's last beat to the close (measured)
    tv_bins = '{0, 0, 0};
    for (int r = 0; r < 3; r++) for (int d = TD_MIN; d <= TD_MAX; d++) ds.push_back(d);
    ds.shuffle();
    env.tx_drv.gap_pct = 0;
    foreach (ds[i]) begin
      string  when = $sformatf("host TX, d %0d", ds[i]);
      longint a_end;
      longint c0;
      longint t_b;
      int     gap;
      wait_all_closed(when);
      env.g_host.wait_cycles($urandom_range(20, 0));
      send_tx(tx_frame($urandom_range(200, 64)));
      while (env.tx_drv.busy || env.tx_drv.req.num() > 0) env.g_host.wait_cycles(1);
      a_end = cyc[g];
      c0 = close_cyc[g];
      // The driver raises TVALID at the first host edge after it takes the frame.
      t_b = a_end + c_close + ds[i] - 1;
      while (cyc[g] < t_b) env.g_host.wait_cycles(1);
      begin
        longint n0 = tv_count;
        send_tx(tx_frame($urandom_range(1518, 64)));
        while (tv_count == n0) @(posedge pif.clk_host);
      end
      gap = tv_closed;
      if (close_cyc[g] != c0 && close_cyc[g] > a_end) c_close = int'(close_cyc[g] - a_end);
      tv_bins[(gap == 0) ? 0 : (gap <= 2) ? 1 : 2]++;
      while (env.tx_drv.busy || env.tx_drv.req.num() > 0) env.g_host.wait_cycles(1);
      wait_quiet();
    end
    $display("INFO  host TX: B's first TVALID with TXQ_HOST running %0d, %s %0d, %s %0d; %s %0d",
             tv_bins[0], "closed 1..2 host cycles", tv_bins[1], "longer", tv_bins[2],
             "close host cycles after A", c_close);
    foreach (tv_bins[k])
      if (tv_bins[k] == 0)
        fail($sformatf("host TX: sweep missed outcome %0d (0 running, 1 closed 1..2, 2 longer)",
                       k));
  endtask

  task run();
    setup();
    fork
      watch_core();
      watch_host();
    join_none
    set_gating(vg_pwr_model::CG_ALL);
    env.g_core.wait_cycles(300);
    expect_cg_status(vg_pwr_model::CG_ALL, "after enabling the gating");
    reg_sweep();
    tx_sweep();
    final_checks(1'b1, 1'b0);
  endtask
endclass
