// tx_reset_async: gateway at 25G, every reset asserted at a random point inside a clock cycle
// under host TX traffic and under a register write, with the rounds and checks of
// tx_reset_traffic (vg_test_tx_reset_traffic.svh: line frames before the reset match the model;
// the host's frame cut by a datapath reset is lost, its remaining beats are discarded as a tail
// and the next frames arrive whole and in order; configuration kept or reset as the integration
// guide, "Resets", says; counters zero after the reset). Added here:
// - Before each reset, random values are written to SCRATCH (0x0030) and TSU_PPS_WIDTH (0xA050),
//   and a write of a new random value to TSU_SET_SEC_LO (0xA034) is started; the reset is
//   asserted while that write is under way. The write's request in clk_core is found by the
//   tsu window's request probe (ptp_if.rb_req). A host reset is asserted inside that one-cycle
//   request, at a random sub-cycle point (the register path's reset then meets the write in
//   clk_core); every other reset at a random point of a clk_host cycle after the request: half
//   of them uniform over the cycle, half within 2 % of a rising edge of clk_host (the setup and
//   hold window of the host's flops), never on an edge.
// - The host's APB master is in reset with rst_host_n: a write cut by the host reset is
//   abandoned (PSEL and PENABLE low at once); any other write completes after the reset.
// - After the reset: SCRATCH and TSU_PPS_WIDTH keep their values through every reset but the core
//   reset (which gives their reset values, 0 and 39062500), and TSU_SET_SEC_LO holds the old or
//   the new value (0 or the new value after a core reset), never another.
// The bound edge checker (dv/sva/vg_clk_edge_sva.sv, dv/sva/clk_edge_bind.sv) runs in this bench
// as in every top-level bench: each host-side handshake output changes only at a rising edge of
// clk_host and the register bridge's rb_req only at a rising edge of clk_core, so a reset that
// reaches those flops between the edges fails the run. Rounds: soft reset, host reset during a
// register write, core, TX PMA and RX PMA resets, a second host reset during a register write,
// and a soft reset with the buffer full (TREADY low).
class vg_test_tx_reset_async extends vg_test_tx_reset_traffic;
  localparam bit [15:0] SCRATCH = 16'h0030;
  localparam bit [15:0] TSU_SET_SEC_LO = 16'ha034;
  localparam bit [15:0] TSU_PPS_WIDTH = 16'ha050;
  bit [31:0] keep_scratch;
  bit [31:0] keep_pps;
  bit [31:0] race_old;
  bit [31:0] race_new;
  bit        race_done;
  bit        race_cut;
  int        n_cut = 0;

  function new(vg_env env, int tx_bytes);
    super.new(env, tx_bytes);
    name = "tx_reset_async";
  endfunction

  // One APB write driven on the bus (the master's lock held): abandoned, PSEL and PENABLE
  // dropped at once, when rst_host_n falls before PREADY (the host's own reset).
  task raw_write(bit [15:0] addr, bit [31:0] data);
    virtual vg_apb_if v = env.apb.vif;
    bit cut = 1'b0;
    int waits = 0;
    env.apb.lock.get();
    @(posedge v.clk);
    v.psel <= 1'b1;
    v.penable <= 1'b0;
    v.pwrite <= 1'b1;
    v.paddr <= addr;
    v.pwdata <= data;
    v.pstrb <= 4'hf;
    v.pprot <= 3'b000;
    @(posedge v.clk);
    v.penable <= 1'b1;
    forever begin
      fork
        @(posedge v.clk);
        wait (env.g_host.vif.rst_n === 1'b0);
      join_any
      disable fork;
      if (env.g_host.vif.rst_n === 1'b0) begin
        cut = 1'b1;
        break;
      end
      if (v.pready === 1'b1) break;
      waits++;
      if (waits > 20000) begin
        fail($sformatf("raced write 0x%04x: no PREADY in %0d host cycles", addr, waits));
        break;
      end
    end
    v.psel = 1'b0;
    v.penable = 1'b0;
    if (!cut && v.pslverr === 1'b1) fail($sformatf("raced write 0x%04x: PSLVERR", addr));
    race_cut = cut;
    if (cut) n_cut++;
    race_done = 1'b1;
    env.apb.lock.put();
  endtask

  // A point of a clk_host cycle, as a fraction of the period after a rising edge: uniform, or
  // within 2 % of a rising edge (before or after it).
  function real draw_frac();
    int k = $urandom_range(3);
    real u = real'($urandom_range(1_000_000, 1)) / 1_000_001.0;
    if (k < 2) return u;
    if (k == 2) return 1.0 - 0.02 * u;
    return 0.02 * u;
  endfunction

  virtual task before_reset(int kind, int dom);
    longint t0;
    bit     host_race = (kind == 1 && dom == 0);
    keep_scratch = $urandom;
    keep_pps = $urandom_range(32'h0fff_ffff, 1);
    env.reg_write(SCRATCH, keep_scratch);
    env.reg_write(TSU_PPS_WIDTH, keep_pps);
    env.reg_read(TSU_SET_SEC_LO, race_old);
    race_new = $urandom;
    if (race_new == race_old) race_new = ~race_old;
    race_done = 1'b0;
    race_cut = 1'b0;
    fork
      raw_write(TSU_SET_SEC_LO, race_new);
    join_none
    t0 = env.g_core.vif.cycles;
    while (env.ptp_vif.rb_req !== 1'b1 && env.g_core.vif.cycles - t0 < 2000)
      @(env.ptp_vif.rb_req or posedge env.g_core.vif.clk);
    if (env.ptp_vif.rb_req !== 1'b1) fail("raced write: no tsu window request within 2000 cycles");
    if (host_race) begin
      // Inside the one-cycle request, away from both core edges.
      real d = (0.05 + 0.9 * real'($urandom_range(1_000_000)) / 1_000_000.0) *
          env.g_core.period_ps();
      #(d);
      $display("INFO  %s: host reset %0.1f ps into the register write's clk_core request", name,
               d);
      env.g_host.assert_reset();
    end else begin
      real f = draw_frac();
      $display("INFO  %s: reset kind %0d domain %0d at %0.4f of a clk_host cycle", name, kind,
               dom, f);
      if (kind == 1) begin
        vg_clk_rst_gen g = (dom == 1) ? env.g_core : (dom == 2) ? env.g_txp : env.g_rxp;
        g.assert_reset_in_cycle(env.g_host.vif, f);
      end else begin
        @(posedge env.g_host.vif.clk);
        #(f * env.g_host.period_ps());
      end
    end
  endtask

  virtual task after_reset(int kind, int dom, string tag);
    bit [31:0] v;
    bit        core_reset = (kind == 2) || (kind == 1 && dom == 1);
    longint    t0 = env.g_core.vif.cycles;
    string     how = "completed";
    while (!race_done && env.g_core.vif.cycles - t0 < 100_000) env.g_core.wait_cycles(10);
    if (!race_done) fail({tag, ": raced register write never ended"});
    if (race_cut) how = "cut by the host reset";
    env.reg_read(TSU_SET_SEC_LO, v);
    $display("INFO  %s: %s: TSU_SET_SEC_LO 0x%08x (old 0x%08x, new 0x%08x, write %s)", name, tag,
             v, race_old, race_new, how);
    if (!(v == race_new || v == (core_reset ? 32'h0 : race_old)))
      fail($sformatf("%s: TSU_SET_SEC_LO 0x%08x after a write of 0x%08x over 0x%08x raced the reset",
                     tag, v, race_new, core_reset ? 32'h0 : race_old));
    if (!race_cut && !core_reset && v != race_new)
      fail($sformatf("%s: completed write of TSU_SET_SEC_LO 0x%08x lost (reads 0x%08x)", tag,
                     race_new, v));
    env.reg_read(SCRATCH, v);
    if (v != (core_reset ? 32'h0 : keep_scratch))
      fail($sformatf("%s: SCRATCH 0x%08x, expected 0x%08x", tag, v,
                     core_reset ? 32'h0 : keep_scratch));
    env.reg_read(TSU_PPS_WIDTH, v);
    if (v != (core_reset ? 32'd39062500 : keep_pps))
      fail($sformatf("%s: TSU_PPS_WIDTH %0d, expected %0d", tag, v,
                     core_reset ? 32'd39062500 : keep_pps));
  endtask

  virtual task run();
    fork
      watch_tready();
    join_none
    bring_up(1'b1, 1518);
    apply_config();
    reset_round(0, 0);
    reset_round(1, 0);
    for (int d = 1; d < 4; d++) reset_round(1, d);
    reset_round(1, 0);
    reset_round(0, 0, 1'b1);
    $display("INFO  %s: %0d raced register writes cut by a host reset", name, n_cut);
    if (n_cut != 2) fail($sformatf("%0d raced writes cut by the host reset, expected 2", n_cut));
  endtask
endclass
