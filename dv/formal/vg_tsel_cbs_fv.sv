// Formal harness of the credit-based shapers vg_tsel_cbs (SymbiYosys, vg_tsel_cbs.sby),
// written from the transmission selector page ("Credit-based shapers": charged events, charging
// rule, credit rules; "Checked structures": credit counters) and the interface page (merge to
// framer: a word is sent when txmm_valid and txfr_ready are both high).
// Every input is free in every cycle: the mPacket word stream, the waiting and gate-state
// vectors. The shaper registers (enable, class, idleSlope, sendSlope, hiCredit, loCredit, the
// line overhead) are free but constant over a run (assumed): the page's range is that of the
// registers in force, and a register change is not covered here; each shaper's class is below
// NUM_CLASSES (the register page's CBS_CTRL). Assumed: reset in the first cycle (it may come
// back at any cycle).
// The harness forms from the stream, per shaper of class c, what the page charges in a cycle:
// a class-c traffic word sent in the cycle before (traffic: the mPacket's sop word had neither
// txmm_fc nor SMD-V (0x07) nor SMD-R (0x19); IEEE 802.3 Clause 99 SMD values) and the overhead
// charge pending two cycles after the sent eop word of a class-c mPacket. With the credit
// register of each shaper (read by hierarchical name; 24 integer and 16 fraction bits) it
// proves, for an enabled shaper, in every cycle after reset:
// a_range: the credit stays within [-loCredit, hiCredit] (as x 2^16 fixed point);
// a_disabled: a disabled shaper's credit is 0;
// a_freeze: with no word or overhead charged and the gate of c closed, the credit is unchanged;
// a_zero: with no charge, the gate open and c not waiting (queued, granted and not finished,
//   or a class-c word valid on the stream), a credit that was not negative becomes 0;
// a_wait_rise: with no charge, the gate open and c waiting, the credit becomes
//   min(credit + idleSlope, hiCredit);
// a_recover: with no charge, the gate open, c not waiting and a negative credit, it becomes
//   min(credit + idleSlope, 0);
// in a_wait_rise and a_recover a credit below -loCredit becomes -loCredit exactly (the clamp of
//   a rewritten loCredit, page "Bounds rewritten"), as in the concurrent twins; with the
//   registers constant here a_range keeps the credit at or above -loCredit, so that case is
//   unreachable in these proofs and is exercised only in simulation;
// a_word: with a word charged and no overhead pending, it becomes
//   max(credit - sendSlope, -loCredit);
// a_credit_ok: credit_ok[c] is 0 exactly while an enabled shaper of c has a negative credit.
// The overhead amount itself (8 x (LINE_OVH + pad - (8 - nb)) octets) is not checked here
// beyond the range. Each is an immediate assertion of one expression in a clocked block, on
// values registered here; the concurrent twins are in dv/sva/vg_tsel_cbs_sva.sv.
// Lint waivers: harness registers start from declared initial values, which the formal tools
// take as the initial state (PROCASSINIT); rst_n is the design's asynchronous reset and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_tsel_cbs_fv #(
  parameter int NUM_CLASSES = 8,
  parameter int NUM_CBS     = 4,
  // 0: leave out the lemmas (l_*), so that a planted fault must break a property of the rules
  // (run_formal_mutants.py; the proof needs them)
  parameter int LEMMAS      = 1
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic [       NUM_CBS-1:0] cbs_en,
  input logic [     NUM_CBS*3-1:0] cbs_class,
  input logic [    NUM_CBS*23-1:0] cbs_idle,
  input logic [    NUM_CBS*23-1:0] cbs_send,
  input logic [    NUM_CBS*23-1:0] cbs_hi,
  input logic [    NUM_CBS*23-1:0] cbs_lo,
  input logic [               7:0] line_ovh,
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
  input logic [   NUM_CLASSES-1:0] waiting_q,
  input logic [   NUM_CLASSES-1:0] gate_state,
  // reservation inputs (grants, head lengths, classes in the context FIFOs): free
  input logic                      grant_exp,
  input logic [               2:0] grant_exp_class,
  input logic                      grant_pre,
  input logic [               2:0] grant_pre_class,
  input logic [NUM_CLASSES*14-1:0] head_len,
  input logic [              13:0] max_len,
  input logic [   NUM_CLASSES-1:0] in_ctx
);

  localparam int NC = NUM_CLASSES;
  localparam int NS = NUM_CBS;
  localparam int CRW = 40;
  localparam logic [7:0] SMD_V = 8'h07;
  localparam logic [7:0] SMD_R = 8'h19;

  logic [   NC-1:0] credit_ok;
  logic [   NC-1:0] res_ok;
  logic [NS*32-1:0] credit_rd;
  logic             rest;

  vg_tsel_cbs #(
    .NUM_CLASSES(NC),
    .NUM_CBS    (NS)
  ) u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .cbs_en         (cbs_en),
    .cbs_class      (cbs_class),
    .cbs_idle       (cbs_idle),
    .cbs_send       (cbs_send),
    .cbs_hi         (cbs_hi),
    .cbs_lo         (cbs_lo),
    .line_ovh       (line_ovh),
    .mm_valid       (mm_valid),
    .mm_ready       (mm_ready),
    .mm_nbytes      (mm_nbytes),
    .mm_sop         (mm_sop),
    .mm_eop         (mm_eop),
    .mm_smd         (mm_smd),
    .mm_cont        (mm_cont),
    .mm_final       (mm_final),
    .mm_pmac        (mm_pmac),
    .mm_fc          (mm_fc),
    .mm_class       (mm_class),
    .waiting_q      (waiting_q),
    .gate_state     (gate_state),
    .grant_exp      (grant_exp),
    .grant_exp_class(grant_exp_class),
    .grant_pre      (grant_pre),
    .grant_pre_class(grant_pre_class),
    .head_len       (head_len),
    .max_len        (max_len),
    .in_ctx         (in_ctx),
    .credit_ok      (credit_ok),
    .res_ok         (res_ok),
    .credit_rd      (credit_rd),
    .rest           (rest)
  );

  // ---- registers constant over the run ----
  wire [NS*(1+3+4*23)+8-1:0] regs = {
    cbs_en, cbs_class, cbs_idle, cbs_send, cbs_hi, cbs_lo, line_ovh
  };
  logic [$bits(regs)-1:0] regs_q;
  logic init_q = 1'b1;
  logic rst_seen_q = 1'b0;

  always @(posedge clk) begin
    init_q     <= 1'b0;
    rst_seen_q <= rst_n;
    regs_q     <= regs;
  end

  always @* begin
    if (init_q) assume (!rst_n);
    if (!init_q) assume (regs == regs_q);
    // the register window keeps a shaper's class below NUM_CLASSES (register page, CBS_CTRL)
    for (int s = 0; s < NS; s++) assume (int'(cbs_class[3*s+:3]) < NC);
  end

  // ---- the stream: class traffic words, kind kept from the sop word ----
  logic trf_h;
  wire  hs = mm_valid && mm_ready;
  wire  sop_trf = !mm_fc && mm_smd != SMD_V && mm_smd != SMD_R;
  wire  trf_now = mm_sop ? sop_trf : trf_h;
  wire  sent = hs && trf_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trf_h <= 1'b0;
    else if (hs && mm_sop) trf_h <= sop_trf;
  end

  wire live = rst_n && rst_seen_q;

  // l_trf: the harness's kind register is the shaper's (lemma of the induction; no twin)
  always @(posedge clk) begin
    if (LEMMAS != 0 && !init_q && rst_n) begin
      l_trf : assert (trf_h == u_dut.trf_q);
    end
  end

  // ---- per shaper ----
  logic [NC-1:0] neg_cls;
  logic [NS-1:0] neg_s;
  always @* begin
    neg_cls = '0;
    for (int s = 0; s < NS; s++) if (neg_s[s]) neg_cls = neg_cls | (NC'(1) << cbs_class[3*s+:3]);
  end

  always @(posedge clk) begin
    if (!init_q && rst_n) begin
      a_credit_ok : assert (credit_ok == ~neg_cls);
    end
  end

  for (genvar s = 0; s < NS; s++) begin : g_s
    wire [2:0] cls = cbs_class[3*s+:3];
    wire en = cbs_en[s];
    wire signed [CRW:0] cr = $signed(
        {u_dut.g_shaper[s].credit_q[CRW-1], u_dut.g_shaper[s].credit_q}
    );
    wire signed [CRW:0] idle = $signed({18'd0, cbs_idle[23*s+:23]});
    wire signed [CRW:0] send = $signed({18'd0, cbs_send[23*s+:23]});
    wire signed [CRW:0] hi = $signed({2'd0, cbs_hi[23*s+:23], 16'd0});
    wire signed [CRW:0] lo = -$signed({2'd0, cbs_lo[23*s+:23], 16'd0});
    wire word_now = sent && mm_class == cls;
    wire eop_now = sent && mm_eop && mm_class == cls;
    wire wait_c = waiting_q[cls] || (mm_valid && trf_now && mm_class == cls);
    wire gate_c = gate_state[cls];

    assign neg_s[s] = en && cr < 0;

    // charges of a cycle: the word sent in the cycle before, the overhead of an eop word sent
    // two cycles before
    logic word_q;
    logic eop_q;
    logic eop_qq;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= 1'b0;
        eop_q  <= 1'b0;
        eop_qq <= 1'b0;
      end else begin
        word_q <= word_now;
        eop_q  <= eop_now;
        eop_qq <= eop_q;
      end
    end
    wire                 charged = word_q || eop_qq;

    // the page's rule of this cycle, and the expected credit of the next one
    wire signed  [CRW:0] up = cr + idle;
    wire signed  [CRW:0] dn = cr - send;
    logic                c_frozen;
    logic                c_zero;
    logic                c_rise;
    logic                c_recover;
    logic                c_word;
    logic signed [CRW:0] cr_q;
    logic signed [CRW:0] exp_rise;
    logic signed [CRW:0] exp_recover;
    logic signed [CRW:0] exp_word;
    always @(posedge clk) begin
      c_frozen    <= en && !charged && !gate_c;
      c_zero      <= en && !charged && gate_c && !wait_c && cr >= 0;
      c_rise      <= en && !charged && gate_c && wait_c;
      c_recover   <= en && !charged && gate_c && !wait_c && cr < 0;
      c_word      <= en && word_q && !eop_qq;
      cr_q        <= cr;
      exp_rise    <= (cr < lo) ? lo : (up > hi) ? hi : up;
      exp_recover <= (cr < lo) ? lo : (up > 0) ? '0 : up;
      exp_word    <= (dn < lo) ? lo : dn;
    end

    always @(posedge clk) begin
      if (!init_q && rst_n) begin
        a_range : assert (!en || (cr <= hi && cr >= lo));
        a_disabled : assert (en || cr == 0);
        // l_word, l_pend: the harness's charge events are the shaper's (lemmas; no twin)
        if (LEMMAS != 0) begin
          l_word : assert (word_q == u_dut.g_shaper[s].taken);
          l_pend : assert (eop_qq == u_dut.g_shaper[s].pend_q);
        end
      end
      if (!init_q && live) begin
        a_freeze : assert (!c_frozen || cr == cr_q);
        a_zero : assert (!c_zero || cr == 0);
        a_wait_rise : assert (!c_rise || cr == exp_rise);
        a_recover : assert (!c_recover || cr == exp_recover);
        a_word : assert (!c_word || cr == exp_word);
      end
    end
  end

endmodule
