// Quiesce tests (doc/testplan.rst, "Power"; power page, "Quiesce"), one class with three modes.
// The accept target is the requirement's: one maximum frame time at the active speed plus 100
// core cycles (vg_pwr_model::q_bound from MAX_FRAME_LEN and the speed), measured at the ports
// from the request to accept; PWR_Q_BOUND must read the same figure.
// - QUIESCE (pwr_quiesce_25g, sensor_pwr_quiesce_10g): rounds of host TX and partner RX
//   traffic with maximum-length frames; the feeders stop (a frame in progress on either side
//   goes on) and the request rises at a random point. Accept expected: accept time within the
//   target and PWR_Q_BOUND, PWR_Q_TIME no later than the port figure, every gated clock
//   stopped at accept, state QUIESCED, interrupt cause QUIESCE_ACC; while quiesced nothing
//   moves and no host TX beat is taken (gating monitor); the request falls, RUN, traffic
//   resumes; line and host RX scoreboards. Gating off (PWR_CG_EN 0) in half the rounds: the
//   sequencer gates anyway. METRIC quiesce_accept_cycles_max.
// - DENY (pwr_quiesce_deny_25g): each deny case of the power page, directed: a partner /S/
//   during the drain, a PWR_WAKE write during the drain, host TVALID of a new frame after the
//   ingress stopped (WAKE_PENDING); a class above XOFF with automatic flow control on
//   (FC_ACTIVE: TXFR_FC_CTRL.AUTO_EN set, host RX held, eight frames of class 0 in the buffer,
//   RXC_XOFF[0] 1 page; the PAUSE frames are not modelled, so the line and host RX
//   scoreboards are off there and the frames are counted at host RX); a receive longer than the
//   bound and a host that stalls inside a frame past the bound (BOUND). Each: deny, state
//   DENIED with exactly that reason bit, QUIESCE_DENY cause (and irq with the cause masked
//   in), no QUIESCE_ACC; the stops are released while deny is high; RUN after the request
//   falls; every frame through as the model predicts. Then an accept with a PWR_WAKE write
//   while quiesced: wake, cause WAKE.
// - RACE (pwr_quiesce_race_25g): the requirement's corner cases with random timing: frames
//   queued behind a PFC pause (accept, the frames leave after the pause once RUN); a PFC frame
//   arriving during the drain (deny, WAKE_PENDING, the pause then acts); mid-frame traffic in
//   both directions at random points of the frames (accept); a partner frame and a PWR_WAKE
//   write while quiesced raise wake, a register access while quiesced is served without a
//   wake, and frames received while quiesced reach the host only after the request falls.
class vg_pwr_test_quiesce extends vg_pwr_test_base;
  typedef enum int {
    QUIESCE,
    DENY,
    RACE
  } mode_e;
  mode_e       mode;
  int          n_rounds = 6;
  int unsigned bound;
  int          acc_max = -1;
  int          n_acc = 0;
  bit          deny_checked = 1'b0;

  function new(string name, vg_env env, bit s25g, mode_e mode);
    super.new(name, env, s25g);
    this.mode = mode;
    void'($value$plusargs("N_ROUNDS=%d", n_rounds));
  endfunction

  // PWR_Q_BOUND against the model, for the MAX_FRAME_LEN in force.
  task check_bound();
    bit [31:0] v;
    bound = vg_pwr_model::q_bound(max_len, s25g);
    env.reg_read(vg_pwr_model::A_Q_BOUND, v);
    $display("INFO  %s: MAX_FRAME_LEN %0d at %0dG: target %0d core cycles, PWR_Q_BOUND %0d",
             name, max_len, s25g ? 25 : 10, bound, v[19:0]);
    if (v[19:0] != bound)
      fail($sformatf("PWR_Q_BOUND %0d, expected %0d (MAX_FRAME_LEN %0d, %0dG)", v[19:0], bound,
                     max_len, s25g ? 25 : 10));
  endtask

  // Request expected to be accepted: the accept checks, then quiesced for hold cycles.
  task expect_accept(string when, int hold);
    bit        acc;
    int        cyc;
    bit [31:0] v;
    request(4 * bound + 200, acc, cyc);
    if (!acc) begin
      bit [31:0] st;
      read_q_status(st);
      fail($sformatf("%s: %s after %0d cycles, accept expected (PWR_Q_STATUS 0x%08x)", when,
                     (cyc < 0) ? "no answer" : "deny", cyc, st));
      release_req(when);
      return;
    end
    n_acc++;
    if (cyc > acc_max) acc_max = cyc;
    if (cyc > int'(bound))
      fail($sformatf("%s: accept %0d core cycles after the request, target %0d", when, cyc,
                     bound));
    env.g_core.wait_cycles(3);
    if (chk.running() != 0)
      fail($sformatf("%s: gated clocks running at accept: %s", when,
                     vg_pwr_model::mask_names(chk.running())));
    read_q_status(v);
    if (v[1:0] != 2'(vg_pwr_model::Q_QUIESCED) || v[4])
      fail($sformatf("%s: PWR_Q_STATUS 0x%08x at accept, expected QUIESCED without wake", when,
                     v));
    env.reg_read(vg_pwr_model::A_Q_TIME, v);
    if (int'(v[19:0]) > cyc || v[19:0] > bound)
      fail($sformatf("%s: PWR_Q_TIME %0d, accept seen at the ports after %0d (target %0d)", when,
                     v[19:0], cyc, bound));
    expect_irq(32'h1 << vg_pwr_model::IRQ_QUIESCE_ACC,
               32'h1 << vg_pwr_model::IRQ_QUIESCE_DENY | 32'h1 << vg_pwr_model::IRQ_WAKE, when);
    if (hold > 0) hold_quiesced(hold, when);
  endtask

  // Request expected to be denied with exactly the reason bit rbit (power page, "Quiesce").
  task expect_deny(string when, int rbit, int min_cyc = 0);
    bit        acc;
    int        cyc;
    bit [31:0] v;
    request(4 * bound + 200, acc, cyc);
    if (cyc < 0 || acc) begin
      fail($sformatf("%s: %s, deny expected", when, acc ? "accept" : "no answer"));
      release_req(when);
      return;
    end
    $display("INFO  %s: deny after %0d core cycles", when, cyc);
    if (cyc < min_cyc)
      fail($sformatf("%s: deny after %0d cycles, not before %0d expected", when, cyc, min_cyc));
    if (cyc > int'(bound) + 32)
      fail($sformatf("%s: deny after %0d cycles, bound %0d", when, cyc, bound));
    read_q_status(v);
    if (v[1:0] != 2'(vg_pwr_model::Q_DENIED) || v[10:8] != 3'(1 << (rbit - 8)))
      fail($sformatf("%s: PWR_Q_STATUS 0x%08x, expected DENIED with reason bit %0d only", when,
                     v, rbit));
    // irq: the cause masked in must raise the level (two-flop synchronized).
    env.reg_write(vg_pwr_model::A_IRQ_MASK, 32'h1 << vg_pwr_model::IRQ_QUIESCE_DENY);
    env.g_host.wait_cycles(8);
    if (env.misc.irq !== 1'b1) fail($sformatf("%s: irq low with QUIESCE_DENY masked in", when));
    env.reg_write(vg_pwr_model::A_IRQ_MASK, 32'h0);
    expect_irq(32'h1 << vg_pwr_model::IRQ_QUIESCE_DENY, 32'h1 << vg_pwr_model::IRQ_QUIESCE_ACC,
               when);
  endtask

  // Traffic in both directions for a while, then the feeders stop and the request comes at a
  // random point of the frames in progress (a partner /S/ sent before the request is not a
  // wake: the request waits 64 core cycles after the partner's last frame started).
  task traffic_then_stop(int cycles);
    feed_tx_on = 1'b1;
    feed_rx_on = 1'b1;
    env.g_core.wait_cycles(cycles);
    stop_feeders();
    env.g_core.wait_cycles(64 + $urandom_range(int'(bound) / 2));
  endtask

  task run_quiesce();
    tx_min = 64;
    tx_max = max_len;
    rx_min = 64;
    rx_max = max_len;
    for (int r = 0; r < n_rounds; r++) begin
      string when = $sformatf("round %0d", r);
      bit [8:0] m = (r % 2) ? vg_pwr_model::CG_ALL : 9'h0;
      set_gating(m);
      env.tx_drv.gap_pct = $urandom_range(1) ? 0 : 5;
      env.rx_slv.ready_pct = $urandom_range(100, 70);
      traffic_then_stop($urandom_range(3000, 300));
      expect_accept(when, $urandom_range(1500, 200));
      release_req(when);
    end
    stop_feeders();
    wait_quiet();
    // Longest frames at the bound's edge: a maximum-length frame on each side in progress.
    for (int r = 0; r < 2; r++) begin
      string when = $sformatf("maximum frames %0d", r);
      send_tx(tx_frame(max_len));
      send_rx(rx_frame(max_len));
      env.g_core.wait_cycles(64 + 20 * r);
      expect_accept(when, 300);
      release_req(when);
      wait_quiet();
    end
  endtask

  // Hold the drain with a partner frame of n octets in progress at the request.
  task rx_in_progress(int n);
    send_rx(rx_frame(n));
    while (env.serdes.lp.framer.q.size() != 0) env.g_core.wait_cycles(1);
    env.g_core.wait_cycles(64);
  endtask

  // Host frame driven beat by beat with a stall of stall host cycles after beat k; the
  // request rises during the stall (BOUND).
  task host_stall_frame(int size, int k, int stall);
    vg_frame           f = tx_frame(size);
    virtual vg_axis_if vif = env.tx_drv.vif;
    int                bpb = env.host_octets;
    int                nb = (f.data.size() + bpb - 1) / bpb;
    deny_checked = 1'b0;
    f.tscmd = 2'd0;
    while (env.tx_drv.busy || env.tx_drv.req.num() != 0) env.g_host.wait_cycles(1);
    for (int b = 0; b < nb; b++) begin
      logic [127:0] d = '0;
      logic [ 15:0] kp = '0;
      for (int i = 0; i < bpb; i++)
        if (b * bpb + i < f.data.size()) begin
          d[8*i+:8] = f.data[b*bpb+i];
          kp[i] = 1'b1;
        end
      vif.tdata <= d;
      vif.tkeep <= kp;
      vif.tlast <= (b == nb - 1);
      vif.tdest <= f.tx_class;
      vif.tuser <= '0;
      vif.tvalid <= 1'b1;
      do @(posedge vif.clk); while (vif.tready !== 1'b1);
      if (b == k) begin
        vif.tvalid <= 1'b0;
        fork
          begin
            expect_deny("host stall inside a frame", vg_pwr_model::R_BOUND, int'(bound) - 8);
            deny_checked = 1'b1;
          end
        join_none
        env.g_host.wait_cycles(stall);
        wait (env.misc.quiesce_deny === 1'b1 || deny_checked);
      end
    end
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
    wait (deny_checked);
  endtask

  task run_deny();
    bit [31:0] v;
    bit [31:0] fc_ctrl;
    int        rx0;
    // Partner /S/ during the drain: a frame queued behind the one in progress.
    rx_in_progress(max_len);
    send_rx(rx_frame($urandom_range(200, 64)));
    expect_deny("partner /S/ during the drain", vg_pwr_model::R_WAKE_PENDING);
    release_req("partner /S/");
    wait_quiet();
    // PWR_WAKE write during the drain.
    rx_in_progress(max_len);
    fork
      begin
        env.g_host.wait_cycles(4);
        env.reg_write(vg_pwr_model::A_WAKE, 32'h1);
      end
    join_none
    expect_deny("PWR_WAKE write during the drain", vg_pwr_model::R_WAKE_PENDING);
    release_req("PWR_WAKE write");
    wait_quiet();
    // Host TVALID of a new frame after the ingress stopped: taken once deny released the stop.
    rx_in_progress(max_len);
    fork
      begin
        env.g_host.wait_cycles(24);
        send_tx(tx_frame(256));
      end
    join_none
    expect_deny("host TVALID after the stop", vg_pwr_model::R_WAKE_PENDING);
    begin
      int n = 0;
      while ((env.tx_drv.busy || env.tx_drv.req.num() != 0) && n < 2000) begin
        env.g_host.wait_cycles(1);
        n++;
      end
      if (n >= 2000) fail("host TX frame not taken while deny is high (stops not released)");
    end
    release_req("host TVALID");
    wait_quiet();
    // Flow control active: class 0 above XOFF (host RX held, frames in the buffer) with
    // automatic flow control on (TXFR_FC_CTRL.AUTO_EN set, PAUSE mode): FC_ACTIVE counts only
    // then (power page, "Quiesce"). The framer then sends PAUSE frames, which the line
    // scoreboard does not model: the line and host RX scoreboards are off in this block, the
    // partner frames are not predicted, and the host RX frame count is checked instead.
    env.reg_read(16'h7004, fc_ctrl);  // TXFR_FC_CTRL, restored after the block
    env.reg_write(16'h7004, fc_ctrl | 32'h2);  // AUTO_EN
    env.line_sb_off = 1'b1;
    rx0 = env.rx_mon.frames;
    env.reg_write(16'h9080, 32'h1);  // RXC_XOFF[0] = 1 page
    env.reg_write(16'h90a0, 32'h1);  // RXC_XON[0] = 1 page
    env.rx_slv.ready_pct = 0;
    for (int i = 0; i < 8; i++) env.serdes.lp.framer.push(rx_frame(max_len, 0));
    while (!env.serdes.lp.framer.idle()) env.g_core.wait_cycles(10);
    env.g_core.wait_cycles(400);
    env.reg_read(16'h90c0, v);  // RXC_FC_STATUS
    if (!v[0]) begin
      bit [31:0] fill;
      env.reg_read(16'h9030, fill);  // RXC_FILL[0]
      fail($sformatf("RXC_FC_STATUS 0x%08x: class 0 not above XOFF 1 (RXC_FILL[0] %0d)", v,
                     fill[15:0]));
    end
    expect_deny("class above XOFF", vg_pwr_model::R_FC_ACTIVE);
    release_req("class above XOFF");
    env.rx_slv.ready_pct = 100;
    begin
      int n = 0;
      while (env.rx_mon.frames - rx0 < 8 && n < 20000) begin
        env.g_core.wait_cycles(10);
        n++;
      end
    end
    if (env.rx_mon.frames - rx0 != 8)
      fail($sformatf("class above XOFF: %0d of 8 frames reached the host",
                     env.rx_mon.frames - rx0));
    env.reg_write(16'h9080, 32'hffff);
    env.reg_write(16'h90a0, 32'h0);
    // XON sent, the line back to idle, then automatic flow control as before the block.
    env.g_core.wait_cycles(2000);
    while (env.line_mon.dfr.state != 0) env.g_core.wait_cycles(1);
    env.reg_write(16'h7004, fc_ctrl);
    env.g_core.wait_cycles(200);
    env.line_sb_off = 1'b0;
    // Bound: a receive longer than the bound (an oversize frame, counted and dropped).
    send_rx(rx_frame((int'(bound) + 200) * (s25g ? 8 : 4)));
    while (env.serdes.lp.framer.q.size() != 0) env.g_core.wait_cycles(1);
    env.g_core.wait_cycles(64);
    expect_deny("receive longer than the bound", vg_pwr_model::R_BOUND, int'(bound) - 8);
    release_req("receive longer than the bound");
    wait_quiet();
    // Bound: a host that stalls inside a frame.
    host_stall_frame(512, 3, int'(bound) + 200);
    release_req("host stall");
    wait_quiet();
    // Accept, then a PWR_WAKE write while quiesced: wake and its cause.
    env.g_core.wait_cycles(200);
    expect_accept("accept before PWR_WAKE", 100);
    env.reg_write(vg_pwr_model::A_WAKE, 32'h1);
    env.g_host.wait_cycles(16);
    if (env.misc.wake !== 1'b1) fail("wake low after a PWR_WAKE write while quiesced");
    read_q_status(v);
    if (!v[4] || v[1:0] != 2'(vg_pwr_model::Q_QUIESCED))
      fail($sformatf("PWR_Q_STATUS 0x%08x after PWR_WAKE while quiesced", v));
    expect_irq(32'h1 << vg_pwr_model::IRQ_WAKE, 32'h1 << vg_pwr_model::IRQ_QUIESCE_DENY,
               "PWR_WAKE while quiesced");
    release_req("PWR_WAKE while quiesced");
  endtask

  task run_race();
    bit [31:0] v;
    int        c = env.num_classes - 1;
    int        rx0;
    // PFC mode; frames of class c queued behind a pause of 2000 quanta (about 16000 cycles).
    env.reg_write(16'h8000, 32'h3);  // RXM_CTRL: FC_EN, PFC_MODE
    send_rx(pfc_frame(8'(1 << c), 16'd2000));
    wait_quiet();
    env.reg_read(16'h800c, v);  // RXM_FC_STATUS
    if (!v[c]) fail($sformatf("RXM_FC_STATUS 0x%08x: class %0d not paused", v, c));
    for (int i = 0; i < 4; i++) begin
      vg_frame f = tx_frame(pick_len(64, max_len));
      f.tx_class = 3'(c);
      f.build(f.data.size());
      send_tx(f);
    end
    while (env.tx_drv.busy || env.tx_drv.req.num() != 0) env.g_core.wait_cycles(1);
    env.g_core.wait_cycles($urandom_range(300, 64));
    expect_accept("frames queued behind a PFC pause", $urandom_range(2000, 500));
    release_req("frames queued behind a PFC pause");
    wait_quiet(400_000);
    // A PFC frame arriving during the drain: deny, then the pause acts.
    rx_in_progress(max_len);
    send_rx(pfc_frame(8'h1, 16'd100));
    expect_deny("PFC frame during the drain", vg_pwr_model::R_WAKE_PENDING);
    env.reg_read(16'h800c, v);  // RXM_FC_STATUS: the pause of 100 quanta acts
    if (!v[0]) fail($sformatf("RXM_FC_STATUS 0x%08x after the PFC frame of the drain", v));
    release_req("PFC frame during the drain");
    wait_quiet();
    // Mid-frame traffic in both directions at random points of the frames.
    for (int r = 0; r < n_rounds; r++) begin
      string when = $sformatf("mid-frame %0d", r);
      send_tx(tx_frame(max_len));
      send_rx(rx_frame(max_len));
      while (env.serdes.lp.framer.q.size() != 0 || env.tx_drv.req.num() != 0)
        env.g_core.wait_cycles(1);
      env.g_core.wait_cycles(64 + $urandom_range(100));
      expect_accept(when, 100);
      release_req(when);
      wait_quiet();
    end
    // Wake events while quiesced.
    expect_accept("before a partner frame", 200);
    rx0 = env.rx_mon.frames;
    env.reg_read(16'h8004, v);  // an access while quiesced: served, no wake
    env.g_host.wait_cycles(16);
    if (env.misc.wake === 1'b1) fail("wake after a register access while quiesced");
    send_rx(rx_frame(300));
    begin
      int n = 0;
      while (env.misc.wake !== 1'b1 && n < 2000) begin
        env.g_core.wait_cycles(1);
        n++;
      end
      if (env.misc.wake !== 1'b1) fail("no wake after a partner frame while quiesced");
    end
    env.g_core.wait_cycles(1000);
    if (env.rx_mon.frames != rx0) fail("frame received while quiesced delivered before resume");
    expect_irq(32'h1 << vg_pwr_model::IRQ_WAKE, 32'h1 << vg_pwr_model::IRQ_QUIESCE_DENY,
               "partner frame while quiesced");
    release_req("partner frame while quiesced");
    wait_quiet();
    if (env.rx_mon.frames != rx0 + 1) fail("frame received while quiesced not delivered");
    expect_accept("before PWR_WAKE", 100);
    env.reg_write(vg_pwr_model::A_WAKE, 32'h1);
    env.g_host.wait_cycles(16);
    if (env.misc.wake !== 1'b1) fail("no wake after PWR_WAKE while quiesced");
    release_req("PWR_WAKE while quiesced");
    env.reg_write(16'h8000, 32'h1);
  endtask

  virtual task run();
    if (mode == QUIESCE && env.host_octets == 8) max_len = 1518;
    setup();
    chk.stop_grace = 8;
    check_bound();
    case (mode)
      QUIESCE: run_quiesce();
      DENY: run_deny();
      default: run_race();
    endcase
    stop_feeders();
    final_checks(1'b0, 1'b0);
    if (n_acc > 0) vg_report::metric("quiesce_accept_cycles_max", acc_max, "core cycles");
    else if (mode != DENY) fail("no quiesce accepted");
  endtask
endclass
