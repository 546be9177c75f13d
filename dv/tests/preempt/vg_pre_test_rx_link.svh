// preempt_rx_link_25g / sensor_preempt_rx_link_10g: link failures and an unknown SMD inside an
// open reassembly (IEEE 802.3 Clause 99 receive side), gateway at 25G and sensor port at 10G.
// The link partner (vg_lp_encoder) sends crafted mPackets as in preempt_rx_errors_25g, whose
// helpers this test reuses. The cases, each followed by a good three-fragment frame and whole
// express and preemptable frames that must arrive intact:
//  loss of block lock (40 invalid sync headers) starting 10 blocks into a middle continuation
//  fragment and into a final fragment, with the lock seen lost while the partner is still
//  sending that fragment; hi_ber (PRX_BER_THRESH 8, one invalid header every fifth block, so
//  the lock holds) rising while the partner is still sending a middle or a final continuation
//  fragment, and hi_ber whose last invalid header falls 10 blocks into the fragment (the
//  other seven in the idle before it, the reassembly open); an mPacket with an unknown SMD
//  between two fragments followed by the expected frag_count (after the first fragment and
//  between two continuations) and by the next frag_count (the unknown one took the place of
//  a fragment). Rules of the RX MAC page ("End of mPacket", "Merge and reassembly", "Reassembly
//  discard"): a fragment ended by a code or link error discards the open reassembly (one
//  MM_ASM_ERR, no frame and no octet of it at the host); a continuation sent after the link
//  returns finds no reassembly (MM_SMD_ERR); an unknown SMD is an SMD error that is discarded
//  to its end and leaves the open reassembly as it was, so the expected frag_count completes
//  the frame (MM_ASM_OK) and another frag_count discards it (MM_ASM_ERR). Closing checks: the
//  host RX scoreboard in order with no skip (nothing else delivered), MM_ASM_OK, MM_ASM_ERR,
//  MM_SMD_ERR, MM_FRAG_RX exactly, PRX_LOCK_LOSSES at least 2, PRX_HI_BER_EVENTS at least 3.
class vg_pre_test_rx_link extends vg_pre_test_rx;
  localparam bit [15:0] PRX_BER_THRESH = 16'h2004;
  localparam int BER_THRESH = 8;
  int k_case = 0;

  function new(vg_env env, string name, bit s25g);
    super.new(env, name, s25g);
    watchdog_cycles = 8_000_000;
  endfunction

  // Good traffic after a case: a three-fragment frame and a whole pair.
  task after_case();
    good_three(k_case % 4);
    whole_pair(11 + k_case);
    wait_partner_idle();
    k_case++;
  endtask

  // Polls LINK_STATUS until bit b reads val; fails when the partner has finished the fragment
  // (framer idle) before that, naming the case.
  task expect_inside(int b, bit val, string what);
    bit [31:0] v;
    int        n = 0;
    do begin
      env.reg_read(16'h0028, v);
      n++;
    end while (v[b] != val && n < 400);
    if (v[b] != val) fail($sformatf("%s: LINK_STATUS 0x%02x, bit %0d never %0b", what, v, b, val));
    else if (env.serdes.lp.framer.idle())
      fail($sformatf("%s: the fragment had ended before LINK_STATUS bit %0d read %0b", what, b,
                     val));
    else $display("INFO  %s: LINK_STATUS bit %0d read %0b inside the fragment", what, b, val);
  endtask

  // n invalid sync headers, one every fifth block (at most 13 in a 64-block window).
  task bad_headers(int n);
    for (int i = 0; i < n; i++) begin
      longint b0 = env.serdes.lp.blocks;
      env.serdes.lp.force_bad_sh = 1;
      while (env.serdes.lp.blocks < b0 + 5) @(posedge env.serdes.vif.rx_clk);
    end
  endtask

  // Loss of block lock 10 blocks into the continuation that is the k-th mPacket sent here.
  task case_lock(bit in_final);
    vg_frame p = full(2, 4000);
    string   what = in_final ? "lock loss in a final fragment" : "lock loss in a middle fragment";
    send(frag(p, 0, 200, SMD_S[1], 1'b0, 0, 1'b0));
    if (in_final) begin
      send(frag(p, 200, 400, SMD_C[1], 1'b1, FCNT[0], 1'b0));
      send(frag(p, 400, 0, SMD_C[1], 1'b1, FCNT[1], 1'b1));
      frag_rx++;
    end else send(frag(p, 200, 3400, SMD_C[1], 1'b1, FCNT[0], 1'b0));
    wait_into_frame(in_final ? 2 : 1, 10);
    env.serdes.lp.force_bad_sh = 40;
    expect_inside(0, 1'b0, what);
    asm_err++;
    wait_partner_idle();
    wait_link(300);
    if (!in_final) begin
      // The rest of the frame, sent after the relock, finds no open reassembly.
      send(frag(p, 3400, 0, SMD_C[1], 1'b1, FCNT[1], 1'b1));
      smd_err++;
    end
    after_case();
  endtask

  // hi_ber rising inside a continuation fragment (all invalid headers inside it).
  task case_hi_ber(bit in_final);
    vg_frame p = full(3, 4000);
    string   what = in_final ? "hi_ber in a final fragment" : "hi_ber in a middle fragment";
    send(frag(p, 0, 200, SMD_S[2], 1'b0, 0, 1'b0));
    if (in_final) begin
      send(frag(p, 200, 400, SMD_C[2], 1'b1, FCNT[0], 1'b0));
      send(frag(p, 400, 0, SMD_C[2], 1'b1, FCNT[1], 1'b1));
      frag_rx++;
    end else send(frag(p, 200, 3400, SMD_C[2], 1'b1, FCNT[0], 1'b0));
    wait_into_frame(in_final ? 2 : 1, 10);
    bad_headers(BER_THRESH);
    expect_inside(1, 1'b1, what);
    check_locked(what);
    asm_err++;
    wait_partner_idle();
    wait_link(300);
    if (!in_final) begin
      send(frag(p, 3400, 0, SMD_C[2], 1'b1, FCNT[1], 1'b1));
      smd_err++;
    end
    after_case();
  endtask

  // hi_ber reached by the one invalid header 10 blocks into a continuation, the others in the
  // idle before it while the reassembly is open.
  task case_hi_ber_edge();
    vg_frame   p = full(4, 4000);
    string     what = "hi_ber at the last invalid header, inside a fragment";
    bit [31:0] v;
    send(frag(p, 0, 300, SMD_S[0], 1'b0, 0, 1'b0));
    wait_partner_idle();
    bad_headers(BER_THRESH - 1);
    env.reg_read(16'h0028, v);
    if (v[1]) fail($sformatf("%s: hi_ber before the last invalid header (0x%02x)", what, v));
    send(frag(p, 300, 3400, SMD_C[0], 1'b1, FCNT[0], 1'b0));
    wait_into_frame(0, 10);
    env.serdes.lp.force_bad_sh = 1;
    expect_inside(1, 1'b1, what);
    check_locked(what);
    asm_err++;
    wait_partner_idle();
    wait_link(300);
    send(frag(p, 3400, 0, SMD_C[0], 1'b1, FCNT[1], 1'b1));
    smd_err++;
    after_case();
  endtask

  task check_locked(string what);
    bit [31:0] v;
    env.reg_read(16'h0028, v);
    if (!v[0]) fail($sformatf("%s: block lock lost (LINK_STATUS 0x%02x)", what, v));
  endtask

  // An unknown SMD between two fragments. mid: between two continuations, else right after the
  // first fragment. next_fc: the frag_count that follows it is the one after the expected one.
  task case_unknown_smd(bit mid, bit next_fc);
    vg_frame p = full(5, 700);
    vg_frame u = full(6, 200);
    int      fc = mid ? 1 : 0;
    send(frag(p, 0, 200, SMD_S[3], 1'b0, 0, 1'b0));
    if (mid) begin
      send(frag(p, 200, 400, SMD_C[3], 1'b1, FCNT[0], 1'b0));
      frag_rx++;
    end
    send(frag(u, 0, 120, 8'hab, 1'b0, 0, 1'b0));
    smd_err++;
    send(frag(p, mid ? 400 : 200, 0, SMD_C[3], 1'b1, FCNT[fc+int'(next_fc)], 1'b1));
    if (next_fc) asm_err++;
    else begin
      deliver(p, 1'b1);
      asm_ok++;
      frag_rx++;
    end
    wait_partner_idle();
    after_case();
  endtask

  virtual task run();
    bit [31:0] v;
    setup(vg_serdes::PARTNER);
    env.loopback_predict = 1'b0;
    env.sb_rx.allow_skip = 1'b0;
    env.rx_slv.ready_pct = 100;
    env.serdes.lp.framer.ipg = 12;
    stats_clear();
    good_three(0);
    whole_pair(1);
    wait_partner_idle();
    case_lock(1'b0);
    case_lock(1'b1);
    // The BER timer keeps its reset period (125 us), so that a period boundary falls inside the
    // 40 to 200 blocks of a case's invalid headers with a chance below one percent.
    env.reg_write(PRX_BER_THRESH, 32'(BER_THRESH));
    env.g_core.wait_cycles(200);
    case_hi_ber(1'b0);
    case_hi_ber(1'b1);
    case_hi_ber_edge();
    case_unknown_smd(1'b0, 1'b0);
    case_unknown_smd(1'b1, 1'b0);
    case_unknown_smd(1'b0, 1'b1);
    env.g_core.wait_cycles(3000);
    stat_expect(STAT_MM_ASM_OK, asm_ok, "MM_ASM_OK");
    stat_expect(STAT_MM_ASM_ERR, asm_err, "MM_ASM_ERR");
    stat_expect(STAT_MM_SMD_ERR, smd_err, "MM_SMD_ERR");
    stat_expect(STAT_MM_FRAG_RX, frag_rx, "MM_FRAG_RX");
    env.reg_read(16'h2028, v);
    if (v < 2) fail($sformatf("PRX_LOCK_LOSSES %0d after two losses of lock", v));
    env.reg_read(16'h2030, v);
    if (v < 3) fail($sformatf("PRX_HI_BER_EVENTS %0d after three hi_ber cases", v));
    $display("INFO  %0d frames expected at the host RX", n_deliver);
    if (env.sb_rx.report() != 0) fail("host RX scoreboard");
  endtask
endclass
