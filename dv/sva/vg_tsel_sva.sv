// Bound checker of the transmission selector's eligibility, map split and grant mask
// (transmission selector microarchitecture, "Structure and timing" and "Grant mask"). Bound into
// vg_tsel by dv/sva/tsel_bind.sv. It reads the unit's ports and the internal signals that the
// page names (elig, elig_exp, elig_pre, inflight, xhold_exp, xhold_pre, tsel_gate_open,
// tsel_credit_ok). Checks:
// - elig, elig_exp, elig_pre and inflight follow the page's equations, recomputed here from the
//   ports: the in-flight class of context X is tsel_X_class while tsel_X_grant or txq_X_busy;
// - xhold_exp / xhold_pre are the classes of the frames granted to the other context and not
//   yet finished there (a reference queue per context, pushed by the grant and popped by
//   txmm_X_done), and a full queue (eight frames) stops the context's grants;
// - the in-flight mask holds one bit per context in flight (one-hot with one context, zero
//   with none, two bits with two: no class is in flight in both contexts);
// - the express and preemptable eligible sets are disjoint;
// - a grant of class c to one context never follows a decision cycle in which c was in flight
//   in the other context;
// - each grant is the page's decision, recomputed from the ports of the decision cycle: a grant
//   exactly when pwr_tx_en is high, pwr_q_stop_tx low, the context is neither busy nor granted
//   nor in the cycle of its return pulse (txmm_X_ret), and its eligible set (not paused, gate
//   open, credit, the map's MAC, not in flight) is not empty, and then of the highest class of
//   that set;
// - a_exp_allowed / a_pre_allowed: a grant's class was, in the decision cycle, non-empty, not
//   paused, gate open, credit ok and of the context's MAC, and the decision cycle had
//   pwr_tx_en high, pwr_q_stop_tx low, the context not busy, not returning and not just
//   granted (twins of dv/formal/vg_tsel_grant_fv.sv, as are the elig, xhold, decision,
//   priority, mask and order checks; that harness ties txmm_X_ret low).
// Event counts (printed with +TSEL_SVA_STATS; with +TSEL_SVA_REQUIRE a count of zero among
// the last five is an error at the end of the run): map changes, map changes of a class in
// flight, map changes into the grant cycle of a class, of its queue's last frame, cycles in
// which the mask held back a class of the other MAC, and grants of a class to the other
// context than its previous grant, at the earliest cycle the page allows (the decision after
// its last frame finished in the other context).
module vg_tsel_sva #(
  parameter int NUM_CLASSES = 8
) (
  // clock and datapath reset (clk_core)
  input logic                   clk,
  input logic                   rst_n,
  // ports of vg_tsel
  input logic [NUM_CLASSES-1:0] nonempty,
  input logic                   exp_busy,
  input logic                   pre_busy,
  input logic [NUM_CLASSES-1:0] pause,
  input logic                   tx_en,
  // pwr_q_stop_tx: the quiesce drain, no new grant (power page, "Quiesce")
  input logic                   q_stop,
  input logic                   exp_grant,
  input logic [            2:0] exp_class,
  input logic                   pre_grant,
  input logic [            2:0] pre_class,
  input logic [NUM_CLASSES-1:0] pmac_map,
  input logic                   exp_done,
  input logic                   pre_done,
  // txmm_X_ret: return pulse, no grant decided for the context in its cycle
  input logic                   exp_ret,
  input logic                   pre_ret,
  // internal signals named on the transmission selector page
  input logic [NUM_CLASSES-1:0] gate_open,
  input logic [NUM_CLASSES-1:0] credit_ok,
  input logic [NUM_CLASSES-1:0] elig,
  input logic [NUM_CLASSES-1:0] elig_exp,
  input logic [NUM_CLASSES-1:0] elig_pre,
  input logic [NUM_CLASSES-1:0] inflight,
  input logic [NUM_CLASSES-1:0] xhold_exp,
  input logic [NUM_CLASSES-1:0] xhold_pre
);

  // ---- reference queues of the frames granted to each context and not finished
  localparam int CTXQ_DEPTH = 8;
  logic             [            2:0] q_exp           [$];
  logic             [            2:0] q_pre           [$];
  logic             [NUM_CLASSES-1:0] pres_exp;
  logic             [NUM_CLASSES-1:0] pres_pre;
  logic             [NUM_CLASSES-1:0] pres_exp_q;
  logic             [NUM_CLASSES-1:0] pres_pre_q;
  logic             [NUM_CLASSES-1:0] pres_exp_qq;
  logic             [NUM_CLASSES-1:0] pres_pre_qq;
  logic                             full_exp;
  logic                             full_pre;

  always_comb begin
    pres_exp = '0;
    pres_pre = '0;
    foreach (q_exp[i]) if (int'(q_exp[i]) < NUM_CLASSES) pres_exp[q_exp[i]] = 1'b1;
    foreach (q_pre[i]) if (int'(q_pre[i]) < NUM_CLASSES) pres_pre[q_pre[i]] = 1'b1;
  end
  assign full_exp = (q_exp.size() >= CTXQ_DEPTH);
  assign full_pre = (q_pre.size() >= CTXQ_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_exp.delete();
      q_pre.delete();
      pres_exp_q  <= '0;
      pres_pre_q  <= '0;
      pres_exp_qq <= '0;
      pres_pre_qq <= '0;
    end else begin
      if (exp_done) begin
        if (q_exp.size() == 0) $error("vg_tsel_sva: txmm_exp_done with no express frame granted");
        else void'(q_exp.pop_front());
      end
      if (pre_done) begin
        if (q_pre.size() == 0)
          $error("vg_tsel_sva: txmm_pre_done with no preemptable frame granted");
        else void'(q_pre.pop_front());
      end
      if (exp_grant) q_exp.push_back(exp_class);
      if (pre_grant) q_pre.push_back(pre_class);
      pres_exp_q  <= pres_exp;
      pres_pre_q  <= pres_pre;
      pres_exp_qq <= pres_exp_q;
      pres_pre_qq <= pres_pre_q;
    end
  end

  // ---- reference from the ports
  // Context in flight and its class as a one-hot vector (zero for a class at or above
  // NUM_CLASSES, which vg_if_tsel_grant_sva reports).
  logic                   exp_fly;
  logic                   pre_fly;
  logic [NUM_CLASSES-1:0] exp_dec;
  logic [NUM_CLASSES-1:0] pre_dec;
  logic [NUM_CLASSES-1:0] ref_elig;
  logic [NUM_CLASSES-1:0] ref_fly;
  logic [NUM_CLASSES-1:0] ref_elig_exp;
  logic [NUM_CLASSES-1:0] ref_elig_pre;
  logic                   ref_exp_take;
  logic                   ref_pre_take;
  logic [            2:0] ref_exp_top;
  logic [            2:0] ref_pre_top;

  assign exp_fly = exp_grant | exp_busy;
  assign pre_fly = pre_grant | pre_busy;
  always_comb begin
    exp_dec = '0;
    pre_dec = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      exp_dec[c] = exp_fly && (int'(exp_class) == c);
      pre_dec[c] = pre_fly && (int'(pre_class) == c);
    end
  end
  assign ref_fly = exp_dec | pre_dec;
  assign ref_elig = nonempty & ~pause & gate_open & credit_ok;
  assign ref_elig_exp = ref_elig & ~pmac_map & ~ref_fly & ~pres_pre;
  assign ref_elig_pre = ref_elig & pmac_map & ~ref_fly & ~pres_exp;
  assign ref_exp_take = tx_en && !q_stop && !exp_busy && !exp_ret && !exp_grant && !full_exp &&
      (ref_elig_exp != '0);
  assign ref_pre_take = tx_en && !q_stop && !pre_busy && !pre_ret && !pre_grant && !full_pre &&
      (ref_elig_pre != '0);

  // Highest class of each eligible set (the checker's own encoder: a loop is fine here).
  always_comb begin
    ref_exp_top = '0;
    ref_pre_top = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (ref_elig_exp[c]) ref_exp_top = 3'(c);
      if (ref_elig_pre[c]) ref_pre_top = 3'(c);
    end
  end

  // Decision cycle values (the cycle before a grant), and whether that cycle was out of reset.
  logic                   rst_seen_q;
  logic                   exp_take_q;
  logic                   pre_take_q;
  logic [            2:0] exp_top_q;
  logic [            2:0] pre_top_q;
  logic [NUM_CLASSES-1:0] exp_dec_q;
  logic [NUM_CLASSES-1:0] pre_dec_q;
  logic [NUM_CLASSES-1:0] exp_dec_qq;
  logic [NUM_CLASSES-1:0] pre_dec_qq;
  logic [NUM_CLASSES-1:0] map_q;
  logic [NUM_CLASSES-1:0] allow_exp_q;
  logic [NUM_CLASSES-1:0] allow_pre_q;
  logic                   block_exp_q;
  logic                   block_pre_q;
  always_ff @(posedge clk) begin
    allow_exp_q <= ref_elig & ~pmac_map;
    allow_pre_q <= ref_elig & pmac_map;
    block_exp_q <= !tx_en || q_stop || exp_busy || exp_ret || exp_grant;
    block_pre_q <= !tx_en || q_stop || pre_busy || pre_ret || pre_grant;
    rst_seen_q <= rst_n;
    exp_take_q <= ref_exp_take;
    pre_take_q <= ref_pre_take;
    exp_top_q  <= ref_exp_top;
    pre_top_q  <= ref_pre_top;
    exp_dec_q  <= exp_dec;
    pre_dec_q  <= pre_dec;
    exp_dec_qq <= exp_dec_q;
    pre_dec_qq <= pre_dec_q;
    map_q      <= pmac_map;
  end

  wire [2:0] exp_ci = (int'(exp_class) < NUM_CLASSES) ? exp_class : 3'd0;
  wire [2:0] pre_ci = (int'(pre_class) < NUM_CLASSES) ? pre_class : 3'd0;

  // ---- the page's equations on its named signals
  a_elig :
  assert property (@(posedge clk) disable iff (!rst_n) elig == ref_elig)
  else
    $error(
        "vg_tsel_sva: elig 0x%0h, expected 0x%0h (non-empty, not paused, gate open, credit)",
        elig,
        ref_elig
    );

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight == ref_fly)
  else
    $error(
        "vg_tsel_sva: inflight 0x%0h, expected 0x%0h (exp %0d class %0d, pre %0d class %0d)",
        inflight,
        ref_fly,
        exp_fly,
        exp_class,
        pre_fly,
        pre_class
    );

  a_inflight_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      inflight
  ) == int'(exp_fly) + int'(pre_fly))
  else
    $error(
        "vg_tsel_sva: inflight 0x%0h has %0d bit(s) with %0d context(s) in flight",
        inflight,
        $countones(
            inflight
        ),
        int'(exp_fly) + int'(pre_fly)
    );

  a_fly_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (exp_dec & pre_dec) == '0)
  else $error("vg_tsel_sva: class %0d in flight in both contexts", exp_class);

  a_xhold :
  assert property (@(posedge clk) disable iff (!rst_n) xhold_exp == pres_pre &&
    xhold_pre == pres_exp)
  else
    $error(
        "vg_tsel_sva: xhold_exp 0x%0h xhold_pre 0x%0h, expected 0x%0h 0x%0h (frames not finished)",
        xhold_exp,
        xhold_pre,
        pres_pre,
        pres_exp
    );

  a_order_exp :
  assert property (@(posedge clk) disable iff (!rst_n) exp_grant && rst_seen_q |->
    !pres_pre_q[exp_ci])
  else
    $error("vg_tsel_sva: express grant of class %0d with a frame unfinished in preemptable",
           exp_class);

  a_order_pre :
  assert property (@(posedge clk) disable iff (!rst_n) pre_grant && rst_seen_q |->
    !pres_exp_q[pre_ci])
  else
    $error("vg_tsel_sva: preemptable grant of class %0d with a frame unfinished in express",
           pre_class);

  a_elig_exp :
  assert property (@(posedge clk) disable iff (!rst_n) elig_exp == ref_elig_exp)
  else
    $error(
        "vg_tsel_sva: elig_exp 0x%0h, expected 0x%0h (map 0x%0h, in flight 0x%0h)",
        elig_exp,
        ref_elig_exp,
        pmac_map,
        ref_fly
    );

  a_elig_pre :
  assert property (@(posedge clk) disable iff (!rst_n) elig_pre == ref_elig_pre)
  else
    $error(
        "vg_tsel_sva: elig_pre 0x%0h, expected 0x%0h (map 0x%0h, in flight 0x%0h)",
        elig_pre,
        ref_elig_pre,
        pmac_map,
        ref_fly
    );

  a_split_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (elig_exp & elig_pre) == '0)
  else $error("vg_tsel_sva: eligible for both MACs: 0x%0h", elig_exp & elig_pre);

  // ---- grant mask and decision, from the ports only
  a_exp_mask :
  assert property (@(posedge clk) disable iff (!rst_n) exp_grant && rst_seen_q |->
    !pre_dec_q[exp_ci])
  else
    $error(
        "vg_tsel_sva: express grant of class %0d while it was in flight in the preemptable context",
        exp_class
    );

  a_pre_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pre_grant && rst_seen_q |->
    !exp_dec_q[pre_ci])
  else
    $error(
        "vg_tsel_sva: preemptable grant of class %0d while it was in flight in the express context",
        pre_class
    );

  a_exp_decision :
  assert property (@(posedge clk) disable iff (!rst_n) rst_seen_q |-> exp_grant == exp_take_q)
  else
    $error(
        "vg_tsel_sva: tsel_exp_grant %0d, the decision cycle gave %0d (class %0d)",
        exp_grant,
        exp_take_q,
        exp_top_q
    );

  a_exp_priority :
  assert property (@(posedge clk) disable iff (!rst_n) exp_grant && rst_seen_q |->
    exp_class == exp_top_q)
  else
    $error(
        "vg_tsel_sva: express grant of class %0d, highest eligible express class was %0d",
        exp_class,
        exp_top_q
    );

  a_pre_decision :
  assert property (@(posedge clk) disable iff (!rst_n) rst_seen_q |-> pre_grant == pre_take_q)
  else
    $error(
        "vg_tsel_sva: tsel_pre_grant %0d, the decision cycle gave %0d (class %0d)",
        pre_grant,
        pre_take_q,
        pre_top_q
    );

  a_pre_priority :
  assert property (@(posedge clk) disable iff (!rst_n) pre_grant && rst_seen_q |->
    pre_class == pre_top_q)
  else
    $error(
        "vg_tsel_sva: preemptable grant of class %0d, highest eligible preemptable class was %0d",
        pre_class,
        pre_top_q
    );

  a_exp_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) exp_grant && rst_seen_q |->
    allow_exp_q[exp_ci] && !block_exp_q)
  else
    $error("vg_tsel_sva: express grant of class %0d not allowed in the decision cycle (%b, %0d)",
           exp_class, allow_exp_q, block_exp_q);

  a_pre_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) pre_grant && rst_seen_q |->
    allow_pre_q[pre_ci] && !block_pre_q)
  else
    $error("vg_tsel_sva: preemptable grant of class %0d not allowed in the decision %s (%b, %0d)",
           pre_class, "cycle", allow_pre_q, block_pre_q);

  // ---- event counts (simulation statistics, not design state: initial values, no reset)
  /* verilator lint_off PROCASSINIT */
  longint                   n_map_change = 0;
  longint                   n_map_change_fly = 0;
  longint                   n_map_change_grant = 0;
  longint                   n_map_change_last = 0;
  longint                   n_mask_hold = 0;
  longint                   n_handover = 0;
  longint                   n_handover_first = 0;
  longint                   n_grant_exp = 0;
  longint                   n_grant_pre = 0;
  logic   [NUM_CLASSES-1:0] last_pre = '0;  // last grant of the class went to the pre context
  logic   [NUM_CLASSES-1:0] granted = '0;  // the class has had a grant
  logic                     last_cand = 1'b0;  // map change into the grant cycle, class below
  logic   [            2:0] last_cand_class = '0;
  /* verilator lint_on PROCASSINIT */

  wire    [NUM_CLASSES-1:0] map_flip = pmac_map ^ map_q;
  wire                      exp_grant_flip = exp_grant && map_flip[exp_ci];
  wire                      pre_grant_flip = pre_grant && map_flip[pre_ci];

  always @(posedge clk) begin
    if (rst_n && rst_seen_q) begin
      if (map_flip != '0) n_map_change++;
      if (exp_grant) n_grant_exp++;
      if (pre_grant) n_grant_pre++;
      if ((map_flip & ref_fly) != '0) n_map_change_fly++;
      if (exp_grant_flip || pre_grant_flip) n_map_change_grant++;
      if (last_cand && !nonempty[last_cand_class]) n_map_change_last++;
      if ((ref_elig & ~pmac_map & pre_dec & ~exp_dec) != '0 ||
          (ref_elig & pmac_map & exp_dec & ~pre_dec) != '0)
        n_mask_hold++;
      if (exp_grant && granted[exp_ci] && last_pre[exp_ci]) begin
        n_handover++;
        if (pres_pre_qq[exp_ci]) n_handover_first++;
      end
      if (pre_grant && granted[pre_ci] && !last_pre[pre_ci]) begin
        n_handover++;
        if (pres_exp_qq[pre_ci]) n_handover_first++;
      end
      if (exp_grant) begin
        granted[exp_ci]  <= 1'b1;
        last_pre[exp_ci] <= 1'b0;
      end
      if (pre_grant) begin
        granted[pre_ci]  <= 1'b1;
        last_pre[pre_ci] <= 1'b1;
      end
      last_cand <= exp_grant_flip || pre_grant_flip;
      last_cand_class <= exp_grant_flip ? exp_ci : pre_ci;
    end else last_cand <= 1'b0;
  end

  // A required event that never happened.
  function automatic bit missing_event();
    return n_map_change_fly == 0 || n_map_change_grant == 0 || n_map_change_last == 0 ||
        n_mask_hold == 0 || n_handover_first == 0;
  endfunction

  final begin
    if ($test$plusargs("TSEL_SVA_STATS")) begin
      $display("INFO  vg_tsel_sva %m: %0d express and %0d preemptable grants checked",
               n_grant_exp, n_grant_pre);
      $display("INFO  vg_tsel_sva %m: %0d map changes, %0d of a class in flight", n_map_change,
               n_map_change_fly);
      $display("INFO  vg_tsel_sva %m: %0d map changes into a grant cycle of the class, %0d %s",
               n_map_change_grant, n_map_change_last, "of its queue's last frame");
      $display("INFO  vg_tsel_sva %m: mask held a class back in %0d cycles", n_mask_hold);
      $display("INFO  vg_tsel_sva %m: %0d grants to the other context, %0d at the earliest cycle",
               n_handover, n_handover_first);
    end
    if ($test$plusargs("TSEL_SVA_REQUIRE") && missing_event())
      $error("vg_tsel_sva %m: a required map-change event count is zero (+TSEL_SVA_STATS)");
  end

endmodule
