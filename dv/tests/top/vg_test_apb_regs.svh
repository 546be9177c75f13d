// apb_regs: every register of doc/registers.rst through APB4 with the line silent:
// - reset value of every register whose reset value is fixed; page-dependent ones (free
//   pages, limits) against TXQ_PAGE_INFO / RXC_PAGE_INFO (pages x page octets = buffer bytes);
// - RW: zeros, ones, random patterns read back under the writable-bit mask (bits outside the
//   fields read 0), then the reset value restored; a register with a range of accepted write
//   values (MAX_FRAME_LEN, JABBER_LEN: 64 to 16383) also gets the range edges, and a value
//   outside the range must give PSLVERR and leave the register unchanged;
// - RO: a write is ignored without PSLVERR;
// - RC: a write clears; W1C: IRQ_CAUSE bits clear on a one; an aborted host frame raises
//   TX_DROP (IRQ_CAUSE, IRQ_PENDING under IRQ_MASK, irq pin) and counts one in the statistics
//   counter TX_ABORT_DROPS (the per-frame counters are in the stats window only: their former
//   offsets in the unit windows are undefined and covered by the PSLVERR sweep below);
// - PSTRB other than 4'hf on a write: PSLVERR, value unchanged;
// - every offset 0x000..0x3fc of the built windows and samples above, and samples of the
//   undefined windows (0xE000..0xF000): PSLVERR, reads 0, and
//   no register changed (all defined registers compared before and after);
// - soft reset keeps configuration; the statistics counters are cleared by it (the statistics
//   unit page, "Initialization after reset") and a counter access while the datapath is held
//   in reset gives PSLVERR and reads 0;
// - CFG_LOCK (W1S): writing 0 keeps it, lockable registers then give PSLVERR and keep their
//   value, other RW registers stay writable; a clk_core reset clears the lock.
class vg_test_apb_regs extends vg_test_base;
  bit [31:0] snap[bit [15:0]];

  function new(vg_env env);
    super.new("apb_regs", env);
    watchdog_cycles = 12_000_000;
  endfunction

  function bit [31:0] rnd32();
    return $urandom;
  endfunction

  task check_reset_values();
    vg_reg_model rm = env.regs;
    bit [31:0] v;
    bit [31:0] tx_info;
    bit [31:0] rx_info;
    int        tx_pages;
    int        rx_pages;
    foreach (rm.regs[i]) begin
      vg_reg_def r = rm.regs[i];
      env.reg_read(r.addr, v);
      if (r.reset_known && !r.is_volatile && v != r.reset_val)
        fail($sformatf("%s (0x%04x) reset value 0x%08x, expected 0x%08x", r.name, r.addr, v,
                       r.reset_val));
    end
    env.reg_read(16'h400c, tx_info);
    env.reg_read(16'h907c, rx_info);
    tx_pages = tx_info[31:16];
    rx_pages = rx_info[31:16];
    $display("INFO  TXQ_PAGE_INFO 0x%08x RXC_PAGE_INFO 0x%08x", tx_info, rx_info);
    if (tx_info[31:16] * tx_info[15:0] != (1 << ((rm.config_val >> 20) & 4'hf)) * 1024)
      fail($sformatf("TXQ_PAGE_INFO 0x%08x: pages x octets is not the TX buffer size", tx_info));
    if (rx_info[31:16] * rx_info[15:0] != (1 << ((rm.config_val >> 24) & 4'hf)) * 1024)
      fail($sformatf("RXC_PAGE_INFO 0x%08x: pages x octets is not the RX buffer size", rx_info));
    env.reg_expect(16'h4008, tx_pages, 32'hffff, "TXQ_FREE = pages");
    // Each of the two RX write contexts holds one spare page (registers page, RXC_FREE).
    env.reg_expect(16'h9074, rx_pages - 2, 32'hffff, "RXC_FREE = pages - 2");
    for (int c = 0; c < rm.num_classes; c++) begin
      env.reg_expect(16'h4010 + 16'(4 * c), tx_pages, 32'hffffffff, $sformatf("TXQ_LIMIT%0d", c));
      env.reg_expect(16'h9010 + 16'(4 * c), rx_pages, 32'hffffffff, $sformatf("RXC_LIMIT%0d", c));
    end
  endtask

  // One write of an RW register: a value the register accepts reads back under the writable
  // mask; any other value gives PSLVERR and leaves the register as it was.
  task rw_write_check(vg_reg_def r, bit [31:0] v);
    bit [31:0] before_v;
    if (r.write_ok(v)) begin
      env.reg_write(r.addr, v);
      env.reg_expect(r.addr, v & r.wmask, 32'hffff_ffff, $sformatf("%s RW readback", r.name));
    end else begin
      env.reg_read(r.addr, before_v);
      env.reg_write(r.addr, v, 1'b1);
      env.reg_expect(r.addr, before_v, 32'hffff_ffff,
                     $sformatf("%s unchanged after refused write 0x%08x", r.name, v));
    end
  endtask

  task check_rw();
    vg_reg_model rm = env.regs;
    foreach (rm.regs[i]) begin
      vg_reg_def r = rm.regs[i];
      bit [31:0] orig;
      bit [31:0] pat[4];
      bit [31:0] mac0;
      if (r.acc != vg_reg_def::RW) continue;
      // FEC_EN, N_GOOD and M_BAD change only under soft reset (register map): the patterns
      // are written with MAC_CTRL.SOFT_RST set and the register restored before its release
      if (r.quasi_static) begin
        env.reg_read(16'h0010, mac0);
        env.reg_write(16'h0010, mac0 | 32'h100);
      end
      env.reg_read(r.addr, orig);
      pat = '{32'h0, 32'hffff_ffff, rnd32(), rnd32()};
      foreach (pat[k]) rw_write_check(r, pat[k]);
      if (r.wr_min != 0 || r.wr_max != 32'hffff_ffff) begin
        // The edges of the accepted range and random values inside it.
        rw_write_check(r, r.wr_min - 1);
        rw_write_check(r, r.wr_min);
        rw_write_check(r, r.wr_max);
        rw_write_check(r, r.wr_max + 1);
        repeat (2) rw_write_check(r, 32'($urandom_range(r.wr_max, r.wr_min)));
      end
      env.reg_write(r.addr, orig);
      env.reg_expect(r.addr, orig, 32'hffff_ffff, $sformatf("%s restored", r.name));
      if (r.quasi_static) env.reg_write(16'h0010, mac0);
    end
  endtask

  task check_ro_rc();
    vg_reg_model rm = env.regs;
    bit [31:0] v;
    foreach (rm.regs[i]) begin
      vg_reg_def r = rm.regs[i];
      if (r.acc == vg_reg_def::RO) begin
        env.reg_write(r.addr, ~r.reset_val);
        if (r.reset_known) env.reg_expect(r.addr, r.reset_val, 32'hffff_ffff, {r.name, " RO"});
      end else if (r.acc == vg_reg_def::RC) begin
        env.reg_write(r.addr, rnd32());
        env.reg_read(r.addr, v);
        if (!r.is_volatile && v != 0) fail($sformatf("%s RC: 0x%08x after clear", r.name, v));
      end
    end
  endtask

  task check_pstrb();
    bit [15:0] addrs[4] = '{16'h0030, 16'h0014, 16'h9000, 16'h7000};
    foreach (addrs[i]) begin
      bit [31:0] before_v;
      bit [3:0] strb;
      env.reg_read(addrs[i], before_v);
      do strb = 4'($urandom); while (strb == 4'hf);
      env.reg_write(addrs[i], ~before_v, 1'b1, strb);
      env.reg_expect(addrs[i], before_v, 32'hffff_ffff, $sformatf("after PSTRB %h write", strb));
    end
  endtask

  task take_snapshot();
    foreach (env.regs.regs[i]) begin
      vg_reg_def r = env.regs.regs[i];
      bit [31:0] v;
      if (r.acc == vg_reg_def::RW || r.acc == vg_reg_def::W1S) begin
        env.reg_read(r.addr, v);
        snap[r.addr] = v;
      end
    end
  endtask

  task compare_snapshot(string when);
    foreach (snap[a]) env.reg_expect(a, snap[a], 32'hffff_ffff, {"unchanged ", when});
  endtask

  task undefined_access(bit [15:0] a);
    bit [31:0] v;
    env.reg_read(a, v, 1'b1);
    if (v != 0) fail($sformatf("undefined 0x%04x reads 0x%08x, expected 0", a, v));
    env.reg_write(a, rnd32(), 1'b1);
  endtask

  task check_undefined();
    int n = 0;
    // Put non-reset values into the RW registers first, so that a write landing on the wrong
    // register shows.
    env.reg_write(16'h0030, 32'h5a5a_1234);
    env.reg_write(16'h9104, 32'h8000_1234);
    take_snapshot();
    for (int w = 0; w < 12; w++) begin
      for (int off = 0; off < 12'h400; off += 4) begin
        bit [15:0] a = 16'(w << 12) | 16'(off);
        if (!env.regs.defined(a)) begin
          undefined_access(a);
          n++;
        end
      end
      repeat (16) begin
        bit [15:0] a = 16'(w << 12) | 16'($urandom_range(12'hfff, 12'h400) & 12'hffc);
        if (!env.regs.defined(a)) begin
          undefined_access(a);
          n++;
        end
      end
    end
    // The psfp window (0xC000) and the per stream filter counters (0xD000) are defined by the
    // register map; their registers are not in this model, so neither window is swept here.
    for (int w = 14; w < 16; w++) begin
      undefined_access(16'(w << 12));
      repeat (8) undefined_access(16'(w << 12) | 16'($urandom_range(12'hfff) & 12'hffc));
      n += 9;
    end
    // Unaligned addresses of defined registers.
    undefined_access(16'h0031);
    undefined_access(16'h0002);
    compare_snapshot("after undefined accesses");
    $display("INFO  %0d undefined addresses accessed", n);
    env.reg_write(16'h0030, 32'h0);
    env.reg_write(16'h9104, 32'h0);
  endtask

  task check_abort_irq();
    vg_frame f = new();
    bit [31:0] v;
    longint    drops0;
    longint    drops1;
    void'(f.randomize() with {size_bin == 2;});
    f.abort = 1'b1;
    f.abort_beat = (f.data.size() - 1) / env.host_octets;
    env.reg_write(16'h0020, 32'hfff);  // clear causes from the link coming out of reset
    env.reg_write(16'h0024, 32'h080);  // TX_DROP
    // The counter RAMs have no reset: the count is taken as a difference.
    stat_read(STAT_TX_ABORT_DROPS, drops0);
    env.tx_drv.req.put(f);
    #(3us);
    stat_read(STAT_TX_ABORT_DROPS, drops1);
    if (drops1 != drops0 + 1)
      fail($sformatf("TX_ABORT_DROPS %0d -> %0d after one aborted frame", drops0, drops1));
    env.reg_expect(16'h0020, 32'h080, 32'h080, "IRQ_CAUSE.TX_DROP");
    env.reg_expect(16'h002c, 32'h080, 32'hfff, "IRQ_PENDING = TX_DROP only");
    env.g_host.wait_cycles(8);
    if (env.misc.irq !== 1'b1) fail("irq low with IRQ_PENDING set");
    env.reg_write(16'h0020, 32'h080);
    env.reg_expect(16'h0020, 32'h0, 32'h080, "IRQ_CAUSE.TX_DROP after W1C");
    env.reg_expect(16'h002c, 32'h0, 32'hfff, "IRQ_PENDING after W1C");
    env.g_host.wait_cycles(8);
    if (env.misc.irq !== 1'b0) fail("irq high after the cause was cleared");
    env.reg_write(16'h0024, 32'h0);
    // Soft reset: configuration kept; statistics counters cleared, and not accessible while the
    // datapath is held in reset.
    env.reg_write(16'h0014, 32'd2000);
    env.reg_write(16'h0030, 32'hc0ffee11);
    env.reg_write(16'h0010, 32'h100);
    env.g_core.wait_cycles(64);
    env.reg_read(STAT_TX_ABORT_DROPS, v, 1'b1);
    if (v != 0) fail($sformatf("TX_ABORT_DROPS read in soft reset returned 0x%08x", v));
    env.reg_write(STAT_TX_ABORT_DROPS, 32'h0, 1'b1);
    env.reg_write(16'h0010, 32'h000);
    env.g_core.wait_cycles(64);
    env.reg_expect(16'h0014, 32'd2000, 32'hffff_ffff, "MAX_FRAME_LEN kept over soft reset");
    env.reg_expect(16'h0030, 32'hc0ffee11, 32'hffff_ffff, "SCRATCH kept over soft reset");
    // The refused write in reset changed nothing, and the init sweep cleared the count.
    stat_read(STAT_TX_ABORT_DROPS, drops0);
    if (drops0 != 0)
      fail($sformatf("TX_ABORT_DROPS %0d after soft reset, %0d before", drops0, drops1));
    env.reg_write(16'h0014, 32'd1518);
    env.reg_write(16'h0030, 32'h0);
  endtask

  task check_lock();
    vg_reg_model rm = env.regs;
    env.reg_write(16'h001c, 32'h0);
    env.reg_expect(16'h001c, 32'h0, 32'h1, "CFG_LOCK after writing 0");
    env.reg_write(16'h001c, 32'h1);
    env.reg_expect(16'h001c, 32'h1, 32'h1, "CFG_LOCK set");
    env.reg_write(16'h001c, 32'h0);
    env.reg_expect(16'h001c, 32'h1, 32'h1, "CFG_LOCK stays set (W1S)");
    foreach (rm.regs[i]) begin
      vg_reg_def r = rm.regs[i];
      bit [31:0] v;
      if (r.acc != vg_reg_def::RW) continue;
      env.reg_read(r.addr, v);
      if (r.lockable) begin
        env.reg_write(r.addr, ~v, 1'b1);
        env.reg_expect(r.addr, v, 32'hffff_ffff, {r.name, " locked"});
      end
    end
    env.reg_write(16'h0030, 32'h1234_5678);
    env.reg_expect(16'h0030, 32'h1234_5678, 32'hffff_ffff, "SCRATCH writable while locked");
    // A soft reset does not clear the lock.
    env.reg_write(16'h0010, 32'h100);
    env.g_core.wait_cycles(32);
    env.reg_write(16'h0010, 32'h0);
    env.reg_expect(16'h001c, 32'h1, 32'h1, "CFG_LOCK kept over soft reset");
    // A clk_core reset clears it.
    env.assert_all_resets();
    env.g_core.wait_cycles(8);
    env.release_all_resets();
    env.g_core.wait_cycles(64);
    env.reg_expect(16'h001c, 32'h0, 32'h1, "CFG_LOCK after reset");
    env.reg_write(16'h0014, 32'd1600);
    env.reg_expect(16'h0014, 32'd1600, 32'hffff_ffff, "MAX_FRAME_LEN writable after reset");
    env.reg_write(16'h0014, 32'd1518);
  endtask

  virtual task run();
    bit [31:0] v;
    power_on(1'b0, 0.0, vg_serdes::SILENT);
    // The register tests put the datapath in soft reset at random; the TX line is checked by
    // the other tests.
    env.line_monitor_stop();
    env.g_core.wait_cycles(200);
    env.reg_expect(16'h0000, 32'h5647_4d43, 32'hffff_ffff, "ID");
    check_reset_values();
    check_rw();
    check_ro_rc();
    check_pstrb();
    check_undefined();
    check_abort_irq();
    check_lock();
    vg_report::metric("apb_max_wait_states", env.apb.max_waits, "cycles");
    vg_report::metric("apb_accesses", env.apb.accesses, "accesses");
  endtask
endclass
