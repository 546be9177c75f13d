// Bound checker of the credit-based shapers of the transmission selector (vg_tsel_cbs; the
// transmission selector page, "Credit-based shapers"). For every enabled shaper of class c,
// with credit_rd the credit in bits x 2^8 (CBS_CREDIT) and the shaper's registers unchanged in
// the cycles looked at:
// - range: the credit stays within -loCredit .. hiCredit (a credit out of range after a
//   register change is clamped back at the next update with the gate open);
// - frozen while the gate of c is closed and no word of c is taken;
// - rising only while the class waits (queue non-empty or a frame granted and not finished) or
//   the credit is negative;
// - falling only when a word of c was taken by the merge;
// - zero at the next update when the class does not wait, its gate is open, no word is taken
//   and the credit is positive (the queue emptied with positive credit);
// - credit_ok[c] low exactly while an enabled shaper of c has a negative credit.
// The credit rules of the page, one update at a time (twins of dv/formal/vg_tsel_cbs_fv.sv,
// same names; a cycle "charges" c when a word of c was sent in the cycle before or the sent
// eop word of a class-c mPacket two cycles before; credit_rd drops 8 fraction bits, so a rule
// whose result is not exact in those units is checked as the range of results that the
// dropped bits allow):
// - a_disabled: a disabled shaper's credit is 0 after the update;
// - a_freeze: no charge and the gate closed: unchanged;
// - a_zero: no charge, gate open, c not waiting, credit not negative: 0;
// - a_wait_rise: no charge, gate open, c waiting: min(credit + idleSlope, hiCredit);
// - a_recover: no charge, gate open, c not waiting, credit negative: min(credit + idleSlope, 0);
// - in a_wait_rise and a_recover, a credit below -loCredit (left there by a loCredit rewritten
//   while the gate was closed: page, "Bounds rewritten") becomes exactly -loCredit instead, the
//   accrual of that cycle not applied; no other result is allowed for it;
// - a_word: a word charge and no overhead pending: max(credit - sendSlope, -loCredit).
// The page registers the word handshake once; the conditions are therefore required to hold
// over the three cycles before the update looked at, so one or two input stages are allowed.
// Bound by dv/sva/tsel_bind.sv.
module vg_tsel_cbs_sva #(
  parameter int NUM_CLASSES = 8,
  parameter int NUM_CBS     = 4
) (
  // clock and datapath reset
  input logic                   clk,
  input logic                   rst_n,
  // ports of vg_tsel_cbs
  input logic [    NUM_CBS-1:0] cbs_en,
  input logic [  NUM_CBS*3-1:0] cbs_class,
  input logic [ NUM_CBS*23-1:0] cbs_idle,
  input logic [ NUM_CBS*23-1:0] cbs_send,
  input logic [ NUM_CBS*23-1:0] cbs_hi,
  input logic [ NUM_CBS*23-1:0] cbs_lo,
  input logic                   word_exp,
  input logic [            2:0] word_exp_class,
  input logic                   word_pre,
  input logic [            2:0] word_pre_class,
  // the sent class word is an mPacket's last (eop) word
  input logic                   word_eop,
  input logic [NUM_CLASSES-1:0] waiting,
  input logic [NUM_CLASSES-1:0] gate_state,
  input logic [NUM_CLASSES-1:0] credit_ok,
  input logic [ NUM_CBS*32-1:0] credit_rd
);

  // Negative credit per class from the enabled shapers.
  logic [NUM_CLASSES-1:0] neg_cls;
  always_comb begin
    neg_cls = '0;
    for (int s = 0; s < NUM_CBS; s++)
    if (cbs_en[s] && credit_rd[32*s+31] && int'(cbs_class[3*s+:3]) < NUM_CLASSES)
      neg_cls[cbs_class[3*s+:3]] = 1'b1;
  end

  a_credit_ok :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok == ~neg_cls)
  else
    $error(
        "vg_tsel_cbs_sva: credit_ok %b, negative credit of enabled shapers %b", credit_ok, neg_cls
    );

  for (genvar s = 0; s < NUM_CBS; s++) begin : g_shaper
    wire [2:0] cls = cbs_class[3*s+:3];
    wire signed [31:0] cr = $signed(credit_rd[32*s+:32]);
    wire signed [31:0] hi_lim = $signed({1'b0, cbs_hi[23*s+:23], 8'h00});
    wire signed [31:0] lo_lim = -$signed({1'b0, cbs_lo[23*s+:23], 8'h00});
    wire [73:0] regs = {
      cbs_en[s], cls, cbs_idle[23*s+:23], cbs_hi[23*s+:23], cbs_lo[23*s+:23], 1'b0
    };
    wire word = (word_exp && word_exp_class == cls) || (word_pre && word_pre_class == cls);
    wire wait_c = waiting[cls];
    wire gate_c = gate_state[cls];

    // History over the last cycles (index 0: the previous cycle).
    logic signed [31:0] cr_q;
    logic [73:0] regs_q[3];
    logic [3:0] word_h;
    logic [2:0] wait_h;
    logic [2:0] gate_h;
    logic [2:0] seen_h;  // cycles out of reset
    logic [2:0] eop_h;  // eop word of c sent, index 0: the previous cycle
    logic [22:0] send_q;  // sendSlope of the previous cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cr_q   <= '0;
        word_h <= '0;
        wait_h <= '0;
        gate_h <= '0;
        seen_h <= '0;
        eop_h  <= '0;
        send_q <= '0;
        for (int k = 0; k < 3; k++) regs_q[k] <= '0;
      end else begin
        cr_q      <= cr;
        regs_q[0] <= regs;
        regs_q[1] <= regs_q[0];
        regs_q[2] <= regs_q[1];
        word_h    <= {word_h[2:0], word};
        wait_h    <= {wait_h[1:0], wait_c};
        gate_h    <= {gate_h[1:0], gate_c};
        seen_h    <= {seen_h[1:0], 1'b1};
        eop_h     <= {eop_h[1:0], word && word_eop};
        send_q    <= cbs_send[23*s+:23];
      end
    end

    // The update from cr_q (previous cycle) to cr (this cycle) looked at: registers the same
    // in this cycle and the three before, enabled, and three cycles out of reset.
    wire stable = cbs_en[s] && seen_h == 3'b111 && regs_q[0] == regs && regs_q[1] == regs &&
        regs_q[2] == regs;
    wire in_range_q = cr_q <= hi_lim && cr_q >= lo_lim;
    wire no_word = word_h == 4'b0000;

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) stable && (in_range_q || gate_h[0]) |->
                     cr <= hi_lim && cr >= lo_lim)
    else
      $error(
          "vg_tsel_cbs_sva: shaper %0d credit %0d outside %0d .. %0d (bits x 2^8)",
          s,
          cr,
          lo_lim,
          hi_lim
      );

    a_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) stable && gate_h == 3'b000 && no_word
                     |-> cr == cr_q)
    else $error("vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d with the gate closed", s, cr_q, cr);

    a_rise :
    assert property (@(posedge clk) disable iff (!rst_n) stable && cr > cr_q |->
                     wait_h != 3'b000 || cr_q < 0)
    else
      $error("vg_tsel_cbs_sva: shaper %0d credit rose %0d -> %0d, class not waiting", s, cr_q, cr);

    a_fall :
    assert property (@(posedge clk) disable iff (!rst_n) stable && cr < cr_q && in_range_q |->
                     word_h[2:0] != 3'b000 || cr_q > 0)
    else
      $error("vg_tsel_cbs_sva: shaper %0d credit fell %0d -> %0d with no word taken", s, cr_q, cr);

    a_zero_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n) stable && gate_h == 3'b111 &&
                     wait_h == 3'b000 && no_word && cr_q > 0 |-> cr == 0)
    else
      $error("vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, queue empty, gate open", s, cr_q, cr);

    a_fall_positive :
    assert property (@(posedge clk) disable iff (!rst_n) stable && cr < cr_q && cr_q > 0 |->
                     word_h[2:0] != 3'b000 || (cr == 0 && wait_h != 3'b111))
    else
      $error(
          "vg_tsel_cbs_sva: shaper %0d positive credit %0d -> %0d, no word, class waits",
          s,
          cr_q,
          cr
      );
    // ---- the credit rules of the update from cr_q to cr (the rule of the previous cycle)
    wire charged_p = word_h[1] || eop_h[2];
    function automatic longint lmin(longint a, longint b);
      return (a < b) ? a : b;
    endfunction
    function automatic longint lmax(longint a, longint b);
      return (a > b) ? a : b;
    endfunction
    longint idle_f;
    longint send_f;
    longint hi_f;
    longint lo_f;
    longint old_lo;
    longint old_hi;
    longint cr_l;
    longint rise_lo;
    longint rise_hi;
    longint rec_lo;
    longint rec_hi;
    longint word_lo;
    longint word_hi;
    always_comb begin
      idle_f = longint'(cbs_idle[23*s+:23]);
      send_f = longint'(cbs_send[23*s+:23]);
      hi_f = longint'(cbs_hi[23*s+:23]) <<< 16;
      lo_f = -(longint'(cbs_lo[23*s+:23]) <<< 16);
      old_lo = longint'(cr_q) <<< 8;
      old_hi = old_lo + 255;
      cr_l = longint'(cr);
      rise_lo = lmin(old_lo + idle_f, hi_f) >>> 8;
      rise_hi = lmin(old_hi + idle_f, hi_f) >>> 8;
      rec_lo = lmin(old_lo + idle_f, 0) >>> 8;
      rec_hi = lmin(old_hi + idle_f, 0) >>> 8;
      // Below -loCredit (only after a loCredit rewrite): the clamp to -loCredit, exactly.
      if (cr_q < lo_lim) begin
        rise_lo = longint'(lo_lim);
        rise_hi = longint'(lo_lim);
        rec_lo  = longint'(lo_lim);
        rec_hi  = longint'(lo_lim);
      end
      word_lo = lmax(old_lo - send_f, lo_f) >>> 8;
      word_hi = lmax(old_hi - send_f, lo_f) >>> 8;
    end

    a_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) seen_h[0] && !regs_q[0][73] |-> cr == 0)
    else $error("vg_tsel_cbs_sva: disabled shaper %0d credit %0d", s, cr);

    a_freeze :
    assert property (@(posedge clk) disable iff (!rst_n) stable && !charged_p && !gate_h[0] |->
                     cr == cr_q)
    else
      $error("vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, gate closed, no charge", s, cr_q, cr);

    a_zero :
    assert property (@(posedge clk) disable iff (!rst_n) stable && !charged_p && gate_h[0] &&
                     !wait_h[0] && cr_q >= 0 |-> cr == 0)
    else $error("vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, nothing waits", s, cr_q, cr);

    a_wait_rise :
    assert property (@(posedge clk) disable iff (!rst_n) stable && !charged_p && gate_h[0] &&
                     wait_h[0] |-> cr_l >= rise_lo && cr_l <= rise_hi)
    else
      $error(
          "vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, waiting: expected %0d .. %0d",
          s,
          cr_q,
          cr,
          rise_lo,
          rise_hi
      );

    a_recover :
    assert property (@(posedge clk) disable iff (!rst_n) stable && !charged_p && gate_h[0] &&
                     !wait_h[0] && cr_q < 0 |-> cr_l >= rec_lo && cr_l <= rec_hi)
    else
      $error(
          "vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, recovering: expected %0d .. %0d",
          s,
          cr_q,
          cr,
          rec_lo,
          rec_hi
      );

    a_word :
    assert property (@(posedge clk) disable iff (!rst_n) stable &&
                     send_q == cbs_send[23*s+:23] && word_h[1] && !eop_h[2] |->
                     cr_l >= word_lo && cr_l <= word_hi)
    else
      $error(
          "vg_tsel_cbs_sva: shaper %0d credit %0d -> %0d, word charged: expected %0d .. %0d",
          s,
          cr_q,
          cr,
          word_lo,
          word_hi
      );

    // Cycles in which each rule's condition held (simulation statistics, printed with
    // +TSEL_SVA_STATS: which rules the run reached). Initial values, no reset.
    /* verilator lint_off PROCASSINIT */
    longint n_disabled = 0;
    longint n_freeze = 0;
    longint n_zero = 0;
    longint n_rise = 0;
    longint n_recover = 0;
    longint n_word = 0;
    /* verilator lint_on PROCASSINIT */
    always @(posedge clk) begin
      if (rst_n) begin
        if (seen_h[0] && !regs_q[0][73]) n_disabled++;
        if (stable && !charged_p && !gate_h[0]) n_freeze++;
        if (stable && !charged_p && gate_h[0] && !wait_h[0] && cr_q >= 0 && cr_q != 0) n_zero++;
        if (stable && !charged_p && gate_h[0] && wait_h[0]) n_rise++;
        if (stable && !charged_p && gate_h[0] && !wait_h[0] && cr_q < 0) n_recover++;
        if (stable && word_h[1] && !eop_h[2]) n_word++;
      end
    end
    final begin
      if ($test$plusargs("TSEL_SVA_STATS"))
        $display(
            "INFO  vg_tsel_cbs_sva %m: %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d",
            "disabled",
            n_disabled,
            "freeze",
            n_freeze,
            "zero (from positive)",
            n_zero,
            "wait_rise",
            n_rise,
            "recover",
            n_recover,
            "word",
            n_word
        );
    end
  end

endmodule
