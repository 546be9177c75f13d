// preempt_rx_cmd_25g / sensor_preempt_rx_cmd_10g: stress of the RX classifier's write-context
// command FIFOs at the top level (RX classifier page, "Write contexts", "Command FIFO bound":
// at most three commands owed in both FIFOs together on the gateway, two on the 10G sensor
// port; the FIFOs have no full handling). The link partner (as in preempt_rx_errors_25g, whose
// helpers this test reuses) sends, at the minimum IPG, a random mix in which words of both
// write contexts interleave as closely as the line allows: minimum express frames (64 octets),
// preemptable frames cut into minimum fragments (64 octets with the mCRC) with a minimum
// express frame between fragments, reassembly discards (a frag_count skipped: the RX MAC's
// FRAG_ERR marker, whose frame holds pages; an SMD-S while a reassembly is open), express
// runts (40 octets, dropped at eof) and express frames with a bad FCS (dropped). The host RX
// is stalled (TREADY low) for whole chunks of the stream, with RXC_LIMIT of every class at 8
// pages, so the classes fill and frames are
// tail-dropped (RET commands for frames holding pages, failed takes). The bound checkers
// vg_rxcls_cmd_sva (every push finds room, each FIFO within its depth less one, both
// together within the page's bound) and vg_rxcls_sva check every cycle. Closing checks: host
// RX scoreboard in order per class with tail drops allowed (no mismatch, nothing unexpected:
// no discarded or dropped frame delivered); RX_TAIL_DROPS of each class at least its frames
// not delivered, and in all at most those plus the frames sent to be dropped anyway (the page:
// one record per dropped frame, tail drop before discard and bad); MM_ASM_OK and MM_ASM_ERR
// exactly; the checker must have seen command pushes. A last phase loses block lock inside an
// express frame while a reassembly is open (eight times, host running), then twelve times
// aimed at the blocks just after a good 64-octet express frame's /T/, so that the express
// frame's end and the reassembly's discard marker come in consecutive words (an aimed frame
// may or may not be hit: per class the aimed frames are allowed among those not delivered).
// METRIC rxc_cmd_sum_max (highest count of commands in both FIFOs), rxc_cmd_level_max_exp and
// rxc_cmd_level_max_pre.
class vg_pre_test_rx_cmd extends vg_pre_test_rx;
  int chunks = 16;
  int chunk_len = 60;
  int n_dropped = 0;  // frames sent that are dropped whatever the buffer (runt, bad, discard)
  int n_maybe[8] = '{default: 0};  // aimed express frames per class, delivered or not

  function new(vg_env env, string name, bit s25g);
    super.new(env, name, s25g);
    watchdog_cycles = 20_000_000;
    void'($value$plusargs("CMD_CHUNKS=%d", chunks));
  endfunction

  function int exp_cls();
    return (env.num_classes == 2) ? 7 : 6 + $urandom_range(1);
  endfunction

  // A preemptable frame of nf minimum fragments (nf - 1 of 60 data octets with the mCRC, the
  // last of at least 60 with the FCS), a minimum express frame after every fragment but the
  // last; k gives the frame count.
  function void pre_frame(int k, int nf);
    vg_frame p = full(1 + $urandom_range(2), 60 * nf + 4 + $urandom_range(20));
    for (int i = 0; i < nf; i++) begin
      bit      fin = (i == nf - 1);
      vg_frame e = full(exp_cls(), 64);
      if (i == 0) send(frag(p, 0, 60, SMD_S[k%4], 1'b0, 0, 1'b0));
      else send(frag(p, 60 * i, fin ? 0 : 60 * (i + 1), SMD_C[k%4], 1'b1, FCNT[(i-1)%4], fin));
      if (!fin) begin
        send(e);
        deliver(e, 1'b0);
      end
    end
    deliver(p, 1'b1);
    asm_ok++;
  endfunction

  function void one_item(int k);
    int      r = $urandom_range(99);
    vg_frame e;
    vg_frame p;
    vg_frame q;
    if (r < 40) begin
      e = full(exp_cls(), 64);
      send(e);
      deliver(e, 1'b0);
    end else if (r < 75) pre_frame(k, 2 + $urandom_range(2));
    else if (r < 83) begin
      // frag_count skipped: the reassembly (first fragment in the buffer) is discarded
      p = full(2, 250);
      e = full(exp_cls(), 64);
      send(frag(p, 0, 60, SMD_S[k%4], 1'b0, 0, 1'b0));
      send(e);
      deliver(e, 1'b0);
      send(frag(p, 60, 0, SMD_C[k%4], 1'b1, FCNT[1], 1'b1));
      asm_err++;
      n_dropped++;
    end else if (r < 89) begin
      // SMD-S while a reassembly is open: the open one discarded, the new one delivered
      p = full(3, 300);
      q = full(3, 64);
      send(frag(p, 0, 60, SMD_S[k%4], 1'b0, 0, 1'b0));
      send(frag(q, 0, 0, SMD_S[(k+1)%4], 1'b0, 0, 1'b1));
      deliver(q, 1'b1);
      asm_err++;
      n_dropped++;
    end else if (r < 95) begin
      // runt: 40 octets with a good FCS, dropped at eof
      e = mk_frame(exp_cls(), 40, 1'b1);
      vg_crc::append_fcs(e.data);
      send(e);
      n_dropped++;
    end else begin
      // bad FCS: dropped (FWD_BAD clear)
      e = full(exp_cls(), 64 + $urandom_range(60));
      e.data[e.data.size()-1] ^= 8'h01;
      send(e);
      n_dropped++;
    end
  endfunction

  virtual task run();
    longint v;
    int     missing;
    int     tails;
    setup(vg_serdes::PARTNER);
    env.loopback_predict = 1'b0;
    env.sb_rx.allow_skip = 1'b1;
    env.serdes.lp.framer.ipg = 12;
    // RXC_LIMIT of every class at 8 pages, so that a stalled host fills a class quickly.
    for (int c = 0; c < env.num_classes; c++) env.reg_write(16'h9010 + 16'(4 * c), 32'd8);
    stats_clear();
    for (int c = 0; c < chunks; c++) begin
      // Host RX stalled for every other pair of chunks.
      env.rx_slv.ready_pct = ((c / 2) % 2 == 1) ? 0 : 100;
      for (int i = 0; i < chunk_len; i++) one_item(c * chunk_len + i);
      while (env.serdes.lp.framer.q.size() > 8) @(posedge env.serdes.vif.rx_clk);
    end
    // Loss of block lock inside an express frame while a reassembly is open: the express frame
    // ends with LINK_ERR (dropped) and the link-bad event discards the reassembly, whose
    // marker follows the express frame's last word in the next free step (two drops of the
    // two contexts in consecutive words of the RX MAC stream).
    env.rx_slv.ready_pct = 100;
    wait_partner_idle();
    for (int k = 0; k < 8; k++) begin
      vg_frame p = full(1 + k % 3, 400);
      vg_frame e = full(exp_cls(), 200 + 8 * k);
      send(frag(p, 0, 60 + 8 * k, SMD_S[k%4], 1'b0, 0, 1'b0));
      send(e);
      wait_into_frame(1, 3 + k % 4);
      env.serdes.lp.force_bad_sh = 40;
      asm_err++;
      n_dropped += 2;
      wait_partner_idle();
      wait_link(300);
      for (int i = 0; i < 4; i++) one_item(k + i);
      wait_partner_idle();
    end
    // The same with a good 64-octet express frame and the invalid headers aimed at the blocks
    // just after its /T/ (8 to 13 blocks after its start, two rounds): the express EOF and
    // the discard marker in consecutive words. Whether the frame is hit depends on the aim,
    // so it is expected and may be missing (n_maybe).
    for (int k = 0; k < 12; k++) begin
      vg_frame p = full(1 + k % 3, 400);
      vg_frame e = full(exp_cls(), 64);
      int      n0[8] = n_exp;
      send(frag(p, 0, 60 + 8 * (k % 4), SMD_S[k%4], 1'b0, 0, 1'b0));
      send(e);
      deliver(e, 1'b0);
      foreach (n0[c]) if (n_exp[c] != n0[c]) n_maybe[c]++;
      wait_into_frame(1, 8 + k % 6);
      env.serdes.lp.force_bad_sh = 40;
      asm_err++;
      n_dropped++;
      wait_partner_idle();
      wait_link(300);
      wait_partner_idle();
    end
    env.g_core.wait_cycles(20000);
    stat_expect(STAT_MM_ASM_OK, asm_ok, "MM_ASM_OK");
    stat_expect(STAT_MM_ASM_ERR, asm_err, "MM_ASM_ERR");
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
    // The RX classifier page: one record per dropped frame, tail drop before discard and bad,
    // so a frame dropped anyway (runt, bad FCS, discarded reassembly, link error) that finds
    // its class full counts as a tail drop: per class at least the frames not delivered, in
    // all at most those plus the frames dropped anyway.
    missing = 0;
    tails = 0;
    for (int c = 0; c < env.num_classes; c++) begin
      int m = env.sb_rx.skipped[c] + env.sb_rx.exp_q[c].size();
      stat_read(stat_cls(STAT_RX_TAIL_DROPS0, c), v);
      $display("INFO  class %0d: %0d frames expected, %0d delivered, %0d not, RX_TAIL_DROPS %0d",
               c, n_exp[c], env.sb_rx.per_class_matched[c], m, v);
      if (v + n_maybe[c] < m)
        fail($sformatf("class %0d: %0d frames not delivered, RX_TAIL_DROPS %0d, %0d aimed",
                       c, m, v, n_maybe[c]));
      missing += m;
      tails += int'(v);
    end
    $display("INFO  RX_TAIL_DROPS %0d in all, %0d frames not delivered, %0d sent to be dropped",
             tails, missing, n_dropped);
    if (tails > missing + n_dropped)
      fail($sformatf("RX_TAIL_DROPS %0d above the %0d frames not delivered plus %0d dropped anyway",
                     tails, missing, n_dropped));
    if (missing == 0) fail("no tail drop: the host RX stall did not fill the buffer");
    if (vg_sva_meas_pkg::rxc_cmd_pushes == 0)
      fail("command FIFO checker saw no push (vg_rxcls_cmd_sva not bound?)");
    $display("INFO  %0d frames expected at the host RX, %0d not delivered", n_deliver, missing);
    vg_report::metric("rxc_cmd_sum_max", real'(vg_sva_meas_pkg::rxc_cmd_sum_max), "commands");
    vg_report::metric("rxc_cmd_level_max_exp", real'(vg_sva_meas_pkg::rxc_cmd_level_max[0]),
                      "commands");
    vg_report::metric("rxc_cmd_level_max_pre", real'(vg_sva_meas_pkg::rxc_cmd_level_max[1]),
                      "commands");
  endtask
endclass
