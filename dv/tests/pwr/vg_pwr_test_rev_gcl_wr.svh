// Gate control list writes through the selector window with TSEL closing between accesses
// (pwr_rev_gcl_wr_25g; register page, selector window GCL_ACC_* and GCL_RD_*; power page,
// "Clock gating": a register access keeps its window's gates open from the request to the
// answer, and a list write is posted and done within 7 core cycles). A list write done twice,
// or its done pulse missed by a closed selector, advances the entry field of GCL_ACC_ADDR
// twice or writes an entry twice; the test reads every entry back and compares it with what
// it wrote (expected values are the test's own writes: GCL_ACC_CMD writes the administrative
// entry GCL_ACC_ADDR and advances the entry field by one, wrapping at the 256 entries of the
// gateway list). A write done twice writes the same data into the same entry, which no read
// shows: the list-write probe (vg_pwr_test_rev_q_gcl_if.sv, bound into the list memory)
// counts the register-window writes the memory grants, and every GCL_ACC_CMD must give
// exactly one within 8 core cycles of its answer.
// - RUN: gating on for every gate at PWR_CG_HOLD 0; 16 entries from a random base (wrapping
//   past entry 255 in some seeds), each GCL_ACC_GATES (random gates, operation 0..2),
//   GCL_ACC_INTERVAL (random, below 10^9), GCL_ACC_CMD WRITE, with random gaps of 3..30 core
//   cycles before every access; GCL_ACC_ADDR then reads base + 16 (entry field), bank 0.
// - DRAIN: MAX_FRAME_LEN 16383 (bound 2151 core cycles at 25G), a host that stalls inside a
//   frame keeps the sequencer in DRAIN (deny with BOUND expected at the bound); 6 entries
//   written the same way while the hold is skipped; the state reads DRAIN after the last
//   write, with neither accept nor deny at the ports; then every gate but TXQ_HOST, TXQ_CORE
//   and STATS has its last edge within 64 core cycles of the last access and stays closed for
//   300 cycles (own measurement, METRIC cg_off_drain_cycles_max), still in DRAIN.
// - Then every entry of both phases is read back (GCL_ACC_ADDR write, GCL_RD_GATES [9:0],
//   GCL_RD_INTERVAL [29:0]) with the same random gaps, and compared.
// The gating monitor judges the idle gaps (METRIC cg_off_cycles_max), in the DRAIN phase for
// every gate but TXQ_HOST, TXQ_CORE and STATS, which may run for the frame the stalled host has
// begun (the block holds it), and RXCLS_CORE, which the deny's release of the stops reopens
// (resume term) while the request is still high, a moment the monitor does not count as the
// end of an idle gap; line scoreboard against the model for the stalled host frame.
class vg_pwr_test_rev_gcl_wr extends vg_pwr_test_rev_base;
  localparam int GE = 256;  // gateway gate control list entries
  localparam bit [15:0] A_GCL_STATUS = 16'h5014;
  localparam bit [15:0] A_ACC_ADDR = 16'h5070;
  localparam bit [15:0] A_ACC_GATES = 16'h5074;
  localparam bit [15:0] A_ACC_INTERVAL = 16'h5078;
  localparam bit [15:0] A_ACC_CMD = 16'h507c;
  localparam bit [15:0] A_RD_GATES = 16'h5080;
  localparam bit [15:0] A_RD_INTERVAL = 16'h5084;
  bit [9:0] exp_gates[int];
  bit [29:0] exp_interval[int];
  int n_checked = 0;
  int n_writes = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g);
    max_len = 16383;
  endfunction

  task gap();
    env.g_core.wait_cycles($urandom_range(30, 3));
  endtask

  // n entries from base through GCL_ACC_*; the expected list is updated with each write.
  task write_entries(int base, int n, string when);
    bit [31:0] v;
    longint    w0;
    gap();
    env.reg_write(A_ACC_ADDR, 32'(base));
    for (int i = 0; i < n; i++) begin
      int        e = (base + i) % GE;
      bit [ 9:0] g = {2'($urandom_range(2)), 8'($urandom)};
      bit [29:0] t = 30'($urandom_range(999_999_999, 1));
      gap();
      env.reg_write(A_ACC_GATES, 32'(g));
      gap();
      env.reg_write(A_ACC_INTERVAL, 32'(t));
      gap();
      w0 = vg_pwr_rev_gcl_probe::vif.writes;
      env.reg_write(A_ACC_CMD, 32'h1);
      exp_gates[e] = g;
      exp_interval[e] = t;
      // The write is done within 7 core cycles of the access (register page); the next
      // access comes later still.
      env.g_core.wait_cycles(8);
      if (vg_pwr_rev_gcl_probe::vif.writes - w0 != 1)
        fail($sformatf("%s: GCL_ACC_CMD for entry %0d: %0d list writes done, 1 expected", when,
                       e, vg_pwr_rev_gcl_probe::vif.writes - w0));
      n_writes++;
    end
    gap();
    env.reg_read(A_ACC_ADDR, v);
    if (v[16] !== 1'b0 || int'(v[7:0]) != (base + n) % GE)
      fail($sformatf("%s: GCL_ACC_ADDR 0x%08x after %0d writes from entry %0d, entry %0d expected",
                     when, v, n, base, (base + n) % GE));
  endtask

  task read_back(string when);
    foreach (exp_gates[e]) begin
      bit [31:0] g;
      bit [31:0] t;
      gap();
      env.reg_write(A_ACC_ADDR, 32'(e));
      gap();
      env.reg_read(A_RD_GATES, g);
      gap();
      env.reg_read(A_RD_INTERVAL, t);
      n_checked++;
      if (g[9:0] != exp_gates[e] || t[29:0] != exp_interval[e])
        fail($sformatf("%s: entry %0d reads gates 0x%03x interval %0d, written 0x%03x %0d", when,
                       e, g[9:0], t[29:0], exp_gates[e], exp_interval[e]));
    end
  endtask

  virtual task run();
    bit [31:0] v;
    int        base;
    bit [ 8:0] drain_mask = vg_pwr_model::CG_ALL & ~(9'h1 << vg_pwr_model::G_TXQ_HOST) &
        ~(9'h1 << vg_pwr_model::G_TXQ_CORE) & ~(9'h1 << vg_pwr_model::G_STATS);
    ts_pct = 0;
    setup();
    check_bound();
    env.reg_read(A_GCL_STATUS, v);
    if (v[0]) fail($sformatf("GCL_STATUS 0x%08x: CONFIG_PENDING at the start", v));
    set_gating(vg_pwr_model::CG_ALL, 0);
    env.g_core.wait_cycles(300);
    // RUN, hold 0.
    base = $urandom_range(GE - 1);
    write_entries(base, 16, "RUN, hold 0");
    wait_closed(vg_pwr_model::CG_ALL, 200, "RUN, hold 0, after the list writes");
    // DRAIN: a host stalled inside a frame keeps the drain until the bound.
    base = (base + 16 + $urandom_range(GE - 40)) % GE;
    // The stalled frame is held by the block (power page, "Clock gating": a frame the block
    // holds has its last event still to come): TXQ_HOST, TXQ_CORE and STATS (which follows
    // TXQ_CORE) may run for it and are not judged by the gating monitor in this phase. Nor is
    // RXCLS_CORE: the deny releases the stops with the request still high, and the resume term
    // opens RXCLS_CORE then, which the monitor does not count as the end of an idle gap (it
    // counts the request falling); the test's own check covers it in the drain instead.
    chk.set_mask(drain_mask & ~(9'h1 << vg_pwr_model::G_RXCLS_CORE), 0, vg_pwr_model::CG_ALL);
    fork
      host_stall_frame(512, 3, int'(bound) + 200);
      begin
        longint t0;
        longint t_idle;
        while (env.misc.quiesce_req !== 1'b1) env.g_core.wait_cycles(1);
        t0 = now();
        env.g_core.wait_cycles(20);
        write_entries(base, 6, "DRAIN");
        $display("INFO  %s: DRAIN: 6 list entries written in %0d core cycles after the request",
                 name, now() - t0);
        if (env.misc.quiesce_accept === 1'b1 || env.misc.quiesce_deny === 1'b1)
          fail("DRAIN: the list writes outlasted the drain (answer at the ports)");
        read_q_status(v);
        if (v[1:0] != 2'(vg_pwr_model::Q_DRAIN))
          fail($sformatf("DRAIN: PWR_Q_STATUS 0x%08x after the list writes, DRAIN expected", v));
        // The rest of the drain: every gate but the three that the held frame may keep open
        // closes within the target of the last access (hold skipped), and stays closed.
        t_idle = now();
        own_off_check(drain_mask, t_idle, 300, "DRAIN, after the list writes");
        if (env.misc.quiesce_accept === 1'b1 || env.misc.quiesce_deny === 1'b1)
          fail("DRAIN: answer at the ports before the end of the gate-off check");
      end
    join
    release_req("host stall with list writes");
    wait_quiet();
    chk.set_mask(vg_pwr_model::CG_ALL, 200, vg_pwr_model::CG_ALL);
    // Every entry of both phases.
    read_back("read back");
    $display("INFO  %s: %0d list entries written and read back", name, n_checked);
    if (n_checked != 22) fail($sformatf("%0d entries read back, 22 expected", n_checked));
    if (n_writes != 22) fail($sformatf("%0d list writes checked, 22 expected", n_writes));
    env.g_core.wait_cycles(300);
    if (own_checks > 0) vg_report::metric("cg_off_drain_cycles_max", own_off_max, "core cycles");
    rev_end(1'b1, 1'b1, 1'b0);
  endtask
endclass
