// Formal harness of the grant decision of the transmission selector (SymbiYosys,
// vg_tsel_grant.sby), written from the transmission selector page ("Grant mask and context
// tracking", "Checked structures": grants) and the interface page (txq and tsel).
// The decision is made in vg_tsel itself (eligibility, map split, in-flight mask, priority
// encoders, grant registers) from the context FIFOs (vg_tsel_ctxq, kept) and from the outputs
// of the register window, the gate control list, the guard band and the shapers: the .sby file
// cuts those four instances (cutpoint), so the map, the gate states, the guard-band results
// and the credit signs are free in every cycle, as every port of vg_tsel is but txmm_X_ret.
// Assumed (what the environment guarantees): reset in the first cycle (it may come back at any
// cycle); pwr_run_tsel high, since every solver step is an edge of clk_core and the power
// unit's run level is exactly that ("clk_core has an edge at the end of this cycle").
// txmm_X_done is free: the page says a done with no frame outstanding is ignored, and the
// reference below does the same. txmm_X_ret (return pulse: no grant decided for the context in
// its cycle) is tied low, so the reference below leaves that term out and the return mask is
// not proved here; the concurrent twins in dv/sva/vg_tsel_sva.sv check it in simulation.
// The harness keeps its own record of the frames granted to each context and not finished (a
// queue of classes per context, pushed by the grant port, popped by the done input), and from
// it and the inputs of the decision cycle forms the page's decision: a grant of context X in
// cycle n exactly when, in cycle n - 1, pwr_tx_en was high, pwr_q_stop_tx low, txq_X_busy low,
// X's grant low, X's record not full (eight frames) and the eligible set of X not empty, and
// then of the highest class of that set. elig = nonempty & ~pause & gate state & guard band &
// credit; the set of X keeps the classes of X's MAC, not in flight in either context (the
// class of a context whose grant or busy is high) and with no frame left in the other context.
// Every assertion is an immediate assertion of one expression in a clocked block, on values
// registered here; each names its concurrent twin in dv/sva/vg_tsel_sva.sv or
// dv/sva/vg_tsel_grant_sva.sv (bound to vg_tsel by dv/sva/tsel_bind.sv).
// Lint waivers: harness registers start from declared initial values, which the formal tools
// take as the initial state (PROCASSINIT); rst_n is the design's asynchronous reset and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_tsel_grant_fv #(
  parameter int NUM_CLASSES = 8,
  parameter int LEMMAS      = 1,
  // 1: leave out the assertions on internal signals (encoder outputs, eligible sets, xhold),
  // so that a planted fault must break a property of the ports (run_formal_mutants.py)
  parameter int PORT_ONLY   = 0
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      q_stop,
  input logic [   NUM_CLASSES-1:0] nonempty,
  input logic [NUM_CLASSES*14-1:0] head_len,
  input logic                      exp_busy,
  input logic                      pre_busy,
  input logic [   NUM_CLASSES-1:0] pause,
  input logic                      tx_en,
  input logic                      speed_25g,
  input logic [              13:0] max_len,
  input logic                      preempt_active,
  input logic                      cfg_hold,
  input logic                      exp_done,
  input logic                      pre_done,
  input logic                      mm_valid,
  input logic                      mm_ready,
  input logic [               3:0] mm_nbytes,
  input logic                      mm_sop,
  input logic                      mm_eop,
  input logic [               7:0] mm_smd,
  input logic                      mm_cont,
  input logic                      mm_final,
  input logic                      mm_pmac,
  input logic                      mm_fc,
  input logic [               2:0] mm_class,
  input logic                      rb_req,
  input logic                      rb_wr,
  input logic [              11:0] rb_addr,
  input logic [              31:0] rb_wdata,
  input logic                      rb_lock
);

  localparam int NC = NUM_CLASSES;
  localparam int DEPTH = 8;  // the page's context FIFO depth (VG_TSEL_CTXQ_DEPTH)

  logic          exp_grant;
  logic [   2:0] exp_class;
  logic          pre_grant;
  logic [   2:0] pre_class;
  logic [NC-1:0] pmac_map;
  logic          hold_req;
  logic [   1:0] irq_ev;
  logic          idle;
  logic          tx_wake;
  logic          rb_ack;
  logic [  31:0] rb_rdata;
  logic          rb_err;

  vg_tsel #(
    .NUM_CLASSES(NC),
    .GCL_ENTRIES(8),
    .NUM_CBS    (1),
    .HAS_25G    (1)
  ) u_dut (
    .clk_core           (clk),
    .clk_core_aon       (clk),
    .dp_rst_core_n      (rst_n),
    .rst_core_n         (rst_n),
    .pwr_run_tsel       (1'b1),
    .pwr_q_stop_tx      (q_stop),
    .txq_q_nonempty     (nonempty),
    .txq_q_head_len     (head_len),
    .txq_exp_busy       (exp_busy),
    .txq_pre_busy       (pre_busy),
    .rxm_pause          (pause),
    .pwr_tx_en          (tx_en),
    .pwr_speed_25g      (speed_25g),
    .pwr_max_len        (max_len),
    .tsu_time_sec       (48'd0),
    .tsu_time_ns        (30'd0),
    .tsu_time_step      (1'b0),
    .txmm_preempt_active(preempt_active),
    .txmm_cfg_hold      (cfg_hold),
    .txmm_exp_done      (exp_done),
    .txmm_pre_done      (pre_done),
    .txmm_exp_ret       (1'b0),
    .txmm_pre_ret       (1'b0),
    .txmm_valid         (mm_valid),
    .txfr_ready         (mm_ready),
    .txmm_nbytes        (mm_nbytes),
    .txmm_sop           (mm_sop),
    .txmm_eop           (mm_eop),
    .txmm_smd           (mm_smd),
    .txmm_cont          (mm_cont),
    .txmm_final         (mm_final),
    .txmm_pmac          (mm_pmac),
    .txmm_fc            (mm_fc),
    .txmm_class         (mm_class),
    .tsel_exp_grant     (exp_grant),
    .tsel_exp_class     (exp_class),
    .tsel_pre_grant     (pre_grant),
    .tsel_pre_class     (pre_class),
    .tsel_pmac_map      (pmac_map),
    .tsel_hold_req      (hold_req),
    .tsel_irq_ev        (irq_ev),
    .tsel_idle          (idle),
    .tsel_tx_wake       (tx_wake),
    .rb_req_tsel        (rb_req),
    .rb_wr              (rb_wr),
    .rb_addr            (rb_addr),
    .rb_wdata           (rb_wdata),
    .rb_lock            (rb_lock),
    .tsel_rb_ack        (rb_ack),
    .tsel_rb_rdata      (rb_rdata),
    .tsel_rb_err        (rb_err)
  );

  // Outputs of the cut instances, free in every cycle: the operational gate states (gate
  // control list), the guard-band results and the shapers' terms (tsel_credit_ok, the AND of
  // the credit sign, proved of vg_tsel_cbs by vg_tsel_cbs.sby, and the reservation term).
  wire [NC-1:0] gates_now = u_dut.gates_now;
  wire [NC-1:0] gb_ok = u_dut.gb_ok;
  wire [NC-1:0] credit_ok = u_dut.tsel_credit_ok;
  // Internal signals named on the page (checked against the reference).
  wire [NC-1:0] dut_elig_exp = u_dut.elig_exp;
  wire [NC-1:0] dut_elig_pre = u_dut.elig_pre;
  wire [NC-1:0] dut_onehot_exp = u_dut.onehot_exp;
  wire [NC-1:0] dut_onehot_pre = u_dut.onehot_pre;
  wire [NC-1:0] dut_xhold_exp = u_dut.xhold_exp;
  wire [NC-1:0] dut_xhold_pre = u_dut.xhold_pre;

  // ---- reference record of the frames granted to each context and not finished ----
  // Classes in grant order, the oldest in bits [2:0]; a done pops the oldest, ignored when
  // none is recorded; a grant appends (the decision never grants with eight recorded).
  localparam int QW = 3 * DEPTH;
  logic [QW-1:0] rq_exp;
  logic [QW-1:0] rq_pre;
  logic [   3:0] rn_exp;
  logic [   3:0] rn_pre;
  logic [NC-1:0] pres_exp;
  logic [NC-1:0] pres_pre;

  function automatic logic [NC-1:0] pres_of(input logic [QW-1:0] q, input logic [3:0] n);
    logic [NC-1:0] r;
    r = '0;
    for (int i = 0; i < DEPTH; i++) if (i < int'(n)) r = r | (NC'(1) << q[3*i+:3]);
    return r;
  endfunction

  // Count after a cycle with done d (pop, when one is recorded) and grant g (append).
  function automatic logic [3:0] cnt_next(input logic [3:0] n, input logic g, input logic d);
    logic [3:0] m;
    m = (d && n != 4'd0) ? n - 4'd1 : n;
    return (g && m < 4'(DEPTH)) ? m + 4'd1 : m;
  endfunction

  // Record after a cycle with done d and grant g of class k.
  function automatic logic [QW-1:0] rec_next(input logic [QW-1:0] q, input logic [3:0] n,
                                             input logic g, input logic [2:0] k, input logic d);
    logic [QW-1:0] t;
    logic [   3:0] m;
    t = q;
    m = n;
    if (d && n != 4'd0) begin
      t = t >> 3;
      m = n - 4'd1;
    end
    for (int i = 0; i < DEPTH; i++) if (g && int'(m) == i) t[3*i+:3] = k;
    return t;
  endfunction

  assign pres_exp = pres_of(rq_exp, rn_exp);
  assign pres_pre = pres_of(rq_pre, rn_pre);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_exp <= 4'd0;
      rn_pre <= 4'd0;
      rq_exp <= '0;
      rq_pre <= '0;
    end else begin
      rn_exp <= cnt_next(rn_exp, exp_grant, exp_done);
      rn_pre <= cnt_next(rn_pre, pre_grant, pre_done);
      rq_exp <= rec_next(rq_exp, rn_exp, exp_grant, exp_class, exp_done);
      rq_pre <= rec_next(rq_pre, rn_pre, pre_grant, pre_class, pre_done);
    end
  end

  // ---- the page's decision, from the inputs of this cycle ----
  logic [NC-1:0] fly;
  logic [NC-1:0] elig;
  logic [NC-1:0] elig_exp;
  logic [NC-1:0] elig_pre;
  logic [NC-1:0] top_exp;
  logic [NC-1:0] top_pre;
  logic [   2:0] top_exp_i;
  logic [   2:0] top_pre_i;
  logic          take_exp;
  logic          take_pre;

  // Highest set bit of a class set as a one-hot vector, and its index.
  function automatic logic [NC-1:0] top_of(input logic [NC-1:0] v);
    logic [NC-1:0] r;
    r = '0;
    for (int c = 0; c < NC; c++) if (v[c]) r = NC'(1) << c;
    return r;
  endfunction

  function automatic logic [2:0] index_of(input logic [NC-1:0] v);
    logic [2:0] r;
    r = 3'd0;
    for (int c = 0; c < NC; c++) if (v[c]) r = 3'(c);
    return r;
  endfunction

  // Class of a context in flight (its grant or busy high) as a one-hot vector.
  wire [NC-1:0] fly_exp = (exp_grant || exp_busy) ? (NC'(1) << exp_class) : '0;
  wire [NC-1:0] fly_pre = (pre_grant || pre_busy) ? (NC'(1) << pre_class) : '0;
  assign fly = fly_exp | fly_pre;
  assign elig = nonempty & ~pause & gates_now & gb_ok & credit_ok;
  assign elig_exp = elig & ~pmac_map & ~fly & ~pres_pre;
  assign elig_pre = elig & pmac_map & ~fly & ~pres_exp;
  assign top_exp = top_of(elig_exp);
  assign top_pre = top_of(elig_pre);
  assign top_exp_i = index_of(elig_exp);
  assign top_pre_i = index_of(elig_pre);
  assign take_exp = tx_en && !q_stop && !exp_busy && !exp_grant && rn_exp != 4'(DEPTH) &&
      elig_exp != '0;
  assign take_pre = tx_en && !q_stop && !pre_busy && !pre_grant && rn_pre != 4'(DEPTH) &&
      elig_pre != '0;

  // ---- values of the decision cycle ----
  logic          init_q = 1'b1;
  logic          rst_seen_q = 1'b0;
  logic          take_exp_q;
  logic          take_pre_q;
  logic [   2:0] top_exp_q;
  logic [   2:0] top_pre_q;
  logic [NC-1:0] allow_exp_q;  // classes the page allows for express (before in-flight masks)
  logic [NC-1:0] allow_pre_q;
  logic [NC-1:0] fly_q;
  logic [NC-1:0] pres_exp_q;
  logic [NC-1:0] pres_pre_q;
  logic          block_exp_q;  // a condition without which no express grant may follow
  logic          block_pre_q;

  always @(posedge clk) begin
    init_q      <= 1'b0;
    rst_seen_q  <= rst_n;
    take_exp_q  <= take_exp;
    take_pre_q  <= take_pre;
    top_exp_q   <= top_exp_i;
    top_pre_q   <= top_pre_i;
    allow_exp_q <= elig & ~pmac_map;
    allow_pre_q <= elig & pmac_map;
    fly_q       <= fly;
    pres_exp_q  <= pres_exp;
    pres_pre_q  <= pres_pre;
    block_exp_q <= !tx_en || q_stop || exp_busy || exp_grant;
    block_pre_q <= !tx_en || q_stop || pre_busy || pre_grant;
  end

  always @* begin
    if (init_q) assume (!rst_n);
  end

  wire live = rst_n && rst_seen_q;

  always @(posedge clk) begin
    if (PORT_ONLY == 0 && !init_q && rst_n) begin
      // a_exp_onehot, a_pre_onehot (vg_tsel_grant_sva): each encoder's output is the one-hot
      // vector of the highest class of its eligible set, zero when the set is empty
      a_exp_onehot : assert (dut_onehot_exp == top_exp);
      a_pre_onehot : assert (dut_onehot_pre == top_pre);
      // a_elig_exp, a_elig_pre (vg_tsel_sva): the eligible sets are the page's
      a_elig_exp : assert (dut_elig_exp == elig_exp);
      a_elig_pre : assert (dut_elig_pre == elig_pre);
      // a_xhold (vg_tsel_sva): the classes held from a context are those with a frame granted
      // to the other one and not finished
      a_xhold : assert (dut_xhold_exp == pres_pre && dut_xhold_pre == pres_exp);
    end
    if (!init_q && rst_n) begin
      // a_grants_onehot (vg_tsel_grant_sva): the grants of one cycle are of two classes
      a_grants_onehot : assert (!(exp_grant && pre_grant && exp_class == pre_class));
    end
    if (!init_q && live) begin
      // a_exp_decision, a_pre_decision (vg_tsel_sva): a grant exactly when the decision cycle
      // allowed one
      a_exp_decision : assert (exp_grant == take_exp_q);
      a_pre_decision : assert (pre_grant == take_pre_q);
      // a_exp_priority, a_pre_priority (vg_tsel_sva): of the highest class of the set
      a_exp_priority : assert (!exp_grant || exp_class == top_exp_q);
      a_pre_priority : assert (!pre_grant || pre_class == top_pre_q);
      // a_exp_allowed, a_pre_allowed (vg_tsel_sva): never a class that was empty, paused,
      // gate closed (gate state or guard band), credit-blocked or of the other MAC, and never
      // while the transmission was disabled, stopped, the context busy or just granted
      a_exp_allowed : assert (!exp_grant || (allow_exp_q[exp_class] && !block_exp_q));
      a_pre_allowed : assert (!pre_grant || (allow_pre_q[pre_class] && !block_pre_q));
      // a_exp_mask, a_pre_mask (vg_tsel_sva): never a class in flight in either context
      a_exp_mask : assert (!exp_grant || !fly_q[exp_class]);
      a_pre_mask : assert (!pre_grant || !fly_q[pre_class]);
      // a_order_exp, a_order_pre (vg_tsel_sva): never a class with a frame left in the
      // other context
      a_order_exp : assert (!exp_grant || !pres_pre_q[exp_class]);
      a_order_pre : assert (!pre_grant || !pres_exp_q[pre_class]);
    end
  end

  // ---- lemmas on the context FIFOs (LEMMAS = 1), proved in the same induction ----
  // Each FIFO holds the reference record: as many valid records as recorded, valid exactly at
  // the places from the read pointer on, written up to the write pointer, with the recorded
  // classes in order. They make the properties above inductive; they have no concurrent twin
  // (statements about the FIFO's internal state; dv/sva/vg_tsel_ctxq_sva.sv checks its ports).
  function automatic logic [DEPTH-1:0] valid_of(input logic [2:0] rd, input logic [3:0] n);
    logic [DEPTH-1:0] r;
    logic [      2:0] d;
    r = '0;
    for (int k = 0; k < DEPTH; k++) begin
      d = 3'(k) - rd;
      if ({1'b0, d} < n) r[k] = 1'b1;
    end
    return r;
  endfunction

  wire  [DEPTH-1:0] v_exp = u_dut.u_ctxq_exp.v_q;
  wire  [      2:0] wr_exp = u_dut.u_ctxq_exp.wr_q;
  wire  [      2:0] rd_exp = u_dut.u_ctxq_exp.rd_q;
  wire  [DEPTH-1:0] v_pre = u_dut.u_ctxq_pre.v_q;
  wire  [      2:0] wr_pre = u_dut.u_ctxq_pre.wr_q;
  wire  [      2:0] rd_pre = u_dut.u_ctxq_pre.rd_q;
  logic [   QW-1:0] cls_exp;
  logic [   QW-1:0] cls_pre;
  always @* begin
    for (int k = 0; k < DEPTH; k++) begin
      cls_exp[3*k+:3] = u_dut.u_ctxq_exp.cls_q[k];
      cls_pre[3*k+:3] = u_dut.u_ctxq_pre.cls_q[k];
    end
  end

  // Record place i of the FIFO: its class at (rd + i) mod DEPTH, so the FIFO's classes rotated
  // down by rd places equal the record in its first n places.
  function automatic logic rec_match(input logic [QW-1:0] cls, input logic [2:0] rd,
                                     input logic [QW-1:0] q, input logic [3:0] n);
    logic [2*QW-1:0] two;
    logic [  QW-1:0] rot;
    logic [  QW-1:0] used;
    two  = {cls, cls} >> (3 * rd);
    rot  = two[QW-1:0];
    used = (n >= 4'(DEPTH)) ? '1 : ((QW'(1) << (3 * n)) - QW'(1));
    return ((rot ^ q) & used) == '0;
  endfunction

  always @(posedge clk) begin
    if (LEMMAS != 0 && !init_q && rst_n) begin
      // l_ctxq_count, l_ctxq_valid, l_ctxq_class: both FIFOs hold the reference record
      l_ctxq_exp_ptr : assert (rn_exp <= 4'(DEPTH) && rd_exp + rn_exp[2:0] == wr_exp);
      l_ctxq_pre_ptr : assert (rn_pre <= 4'(DEPTH) && rd_pre + rn_pre[2:0] == wr_pre);
      l_ctxq_exp_valid : assert (v_exp == valid_of(rd_exp, rn_exp));
      l_ctxq_pre_valid : assert (v_pre == valid_of(rd_pre, rn_pre));
      l_ctxq_exp_class : assert (rec_match(cls_exp, rd_exp, rq_exp, rn_exp));
      l_ctxq_pre_class : assert (rec_match(cls_pre, rd_pre, rq_pre, rn_pre));
    end
  end

endmodule
