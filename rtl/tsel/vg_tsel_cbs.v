// vg_tsel_cbs: credit-based shapers of the transmission selector.
//
// Function: NUM_CBS shapers, each mapped by register to one class. Credit in fixed point
// (24 integer bits, signed, and 16 fraction bits): SEND_SLOPE for every class word sent on the
// merge-to-framer stream and, at an mPacket's last word, 8 x (LINE_OVH + padding - unused
// octets of that word) bits; else frozen while the gate is closed, plus IDLE_SLOPE while the
// class waits or (up to zero) while negative, zero when nothing waits; clamped to
// [-LO_CREDIT, HI_CREDIT] by precomputed thresholds, and a credit outside them (registers
// rewritten) is set to the nearer bound at its next update. Reservation: line octets of the
// class's frames granted and not yet charged (+ max(len, 60) + LINE_OVH at the grant, - the
// gross octets of each charged word and mPacket end), zero when the class has nothing in
// flight. credit_ok[c]: no enabled shaper of c is negative. res_ok[c]: every enabled shaper of
// c has no reservation, or a known head length and credit >= its net charge (8 x reservation
// x (1 - idleSlope / portRate), one multiply of two registers).
// rest: no shaper state would change in this cycle. credit_nz[c]: an enabled shaper of c has a
// non-zero credit (registered).
// Latency: the sent word is registered once (t + 1) and charged there; its overhead is formed
// in t + 1 and charged in t + 2; credit_ok is the credit register's sign; res_ok is registered
// from the credit and reservation registers (one cycle behind them). Handshakes: none (the
// stream and the grant registers are observed).
module vg_tsel_cbs #(
  parameter integer NUM_CLASSES = 8,
  parameter integer NUM_CBS     = 4
) (
  // Clock and datapath reset
  input  wire                      clk,
  input  wire                      rst_n,
  // Shaper registers
  input  wire [       NUM_CBS-1:0] cbs_en,
  input  wire [     NUM_CBS*3-1:0] cbs_class,
  input  wire [    NUM_CBS*23-1:0] cbs_idle,
  input  wire [    NUM_CBS*23-1:0] cbs_send,
  input  wire [    NUM_CBS*23-1:0] cbs_hi,
  input  wire [    NUM_CBS*23-1:0] cbs_lo,
  input  wire [               7:0] line_ovh,
  // mPacket word stream, merge to framer (observed)
  input  wire                      mm_valid,
  input  wire                      mm_ready,
  input  wire [               3:0] mm_nbytes,
  input  wire                      mm_sop,
  input  wire                      mm_eop,
  input  wire [               7:0] mm_smd,
  input  wire                      mm_cont,
  input  wire                      mm_final,
  input  wire                      mm_pmac,
  input  wire                      mm_fc,
  input  wire [               2:0] mm_class,
  // Class state: queued or granted and not finished; gate state
  input  wire [   NUM_CLASSES-1:0] waiting_q,
  input  wire [   NUM_CLASSES-1:0] gate_state,
  // Grants (registers before the run mask), head lengths, frames in the context FIFOs
  input  wire                      grant_exp,
  input  wire [               2:0] grant_exp_class,
  input  wire                      grant_pre,
  input  wire [               2:0] grant_pre_class,
  input  wire [NUM_CLASSES*14-1:0] head_len,
  input  wire [              13:0] max_len,
  input  wire                      speed_25g,
  input  wire [   NUM_CLASSES-1:0] in_ctx,
  // Results
  output wire [   NUM_CLASSES-1:0] credit_ok,
  output wire [   NUM_CLASSES-1:0] res_ok,
  output wire [    NUM_CBS*32-1:0] credit_rd,
  output wire                      rest,
  // Class has an enabled shaper with a non-zero credit (registered from the credit; to the
  // wake term of the ungated part, which reads it as a level while this clock is stopped)
  output wire [   NUM_CLASSES-1:0] credit_nz
);
  `include "vg_tsel_impl.vh"
  `include "vg_mac.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer NS = NUM_CBS;
  localparam integer CRW = VG_TSEL_CR_W;
  // Overhead charge in octets, signed: -7 (LINE_OVH 0) to 255 + 52.
  localparam integer OVW = 10;
  // Octets to credit: 8 bits per octet and 16 fraction bits.
  localparam integer OCT_SHIFT = 3 + VG_TSEL_CR_FRAC;
  // Reservation in line octets: at most the context FIFO's records and one grant, each at
  // most 16383 + 255 octets; the update is formed with a sign bit.
  localparam integer RW = VG_TSEL_CBS_RES_W;
  // (1 - idleSlope / portRate) x 2^16, 0 to 2^16.
  localparam integer FRW = VG_TSEL_CR_FRAC + 1;
  localparam [FRW-1:0] FRAC_ONE = {1'b1, {VG_TSEL_CR_FRAC{1'b0}}};

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_cbs_num_classes u_param_error ();
    end
    if (NUM_CBS < 1 || NUM_CBS > 4) begin : g_check_cbs
      vg_param_error_tsel_cbs_num_cbs u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stream decode: class traffic words, split by MAC (the bound checker's word inputs)
  // ---------------------------------------------------------------------------------------
  // txmm_smd and txmm_fc are defined with sop: the mPacket's kind is kept until its end. A
  // verify or respond mPacket (SMD-V, SMD-R) and the framer's MAC control frame are not the
  // traffic of any class.
  reg           trf_q;
  wire          sop_trf = !mm_fc && (mm_smd != VG_SMD_V) && (mm_smd != VG_SMD_R);
  wire          trf = mm_sop ? sop_trf : trf_q;
  wire          sent = mm_valid && mm_ready && trf;
  wire          word_exp = sent && !mm_pmac;
  wire          word_pre = sent && mm_pmac;
  wire [   2:0] word_exp_class = mm_class;
  wire [   2:0] word_pre_class = mm_class;
  wire [NC-1:0] cls_on_stream = {{(NC - 1) {1'b0}}, 1'b1} << mm_class;
  // A word of the class valid on the stream: the frame is still being sent.
  wire [NC-1:0] waiting = waiting_q | (cls_on_stream & {NC{mm_valid && trf}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trf_q <= 1'b0;
    end else if (mm_valid && mm_ready && mm_sop) begin
      trf_q <= sop_trf;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registered sent word (t + 1) and the overhead of an mPacket end
  // ---------------------------------------------------------------------------------------
  reg       we_q;
  reg [2:0] wec_q;
  reg       wp_q;
  reg [2:0] wpc_q;
  reg [3:0] wnb_q;
  reg       wsop_q;
  reg       weop_q;
  reg       wcont_q;
  reg       wfin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_q  <= 1'b0;
      wec_q <= 3'd0;
      wp_q  <= 1'b0;
      wpc_q <= 3'd0;
    end else begin
      we_q  <= word_exp;
      wec_q <= word_exp_class;
      wp_q  <= word_pre;
      wpc_q <= word_pre_class;
    end
  end

  always @(posedge clk) begin
    if (sent) begin
      wnb_q   <= mm_nbytes;
      wsop_q  <= mm_sop;
      weop_q  <= mm_eop;
      wcont_q <= mm_cont;
      wfin_q  <= mm_final;
    end
  end

  // Octets of the current mPacket before the registered word, and whether it began a frame.
  reg  [   13:0] acc_q;
  reg            whole_q;
  wire           w_any = we_q || wp_q;
  wire [    2:0] w_cls = wp_q ? wpc_q : wec_q;
  wire [   13:0] acc_b = wsop_q ? 14'd0 : acc_q;
  wire           whole_b = wsop_q ? !wcont_q : whole_q;
  wire [   13:0] f_oct = acc_b + {10'd0, wnb_q};
  wire           padded = whole_b && wfin_q && (f_oct < VG_TSEL_GB_MIN_LEN);
  // A = LINE_OVH + (60 - F) - (8 - nb) = LINE_OVH + 52 - acc when padded (acc < 60 then),
  // else LINE_OVH + nb - 8.
  wire [OVW-1:0] a_pad = {2'd0, line_ovh} + 10'd52 - {4'd0, acc_b[5:0]};
  wire [OVW-1:0] a_nopad = {2'd0, line_ovh} + {6'd0, wnb_q} - 10'd8;
  wire [OVW-1:0] a_oct = padded ? a_pad : a_nopad;
  wire [CRW-1:0] chg_e_w = {{(CRW - OVW - OCT_SHIFT) {a_oct[OVW-1]}}, a_oct, {OCT_SHIFT{1'b0}}};
  wire           ovh_ev = w_any && weop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q   <= 14'd0;
      whole_q <= 1'b0;
    end else if (w_any) begin
      acc_q   <= weop_q ? 14'd0 : f_oct;
      whole_q <= whole_b;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Shapers
  // ---------------------------------------------------------------------------------------
  wire [NC-1:0] blocked [0:NS];
  wire [NC-1:0] rblocked[0:NS];
  wire [NC-1:0] nzcls   [0:NS];
  wire [NS-1:0] rest_s;

  assign blocked[0]  = {NC{1'b0}};
  assign rblocked[0] = {NC{1'b0}};
  assign nzcls[0]    = {NC{1'b0}};

  genvar gs;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_shaper
      wire        [    2:0] cls = cbs_class[gs*3+:3];
      wire                  en = cbs_en[gs];
      wire                  cls_ok = ({29'd0, cls} < NC);
      wire                  taken = (we_q && (wec_q == cls)) || (wp_q && (wpc_q == cls));
      wire        [ NC-1:0] cls_dec = {{(NC - 1) {1'b0}}, 1'b1} << cls;
      wire                  wait_c = cls_ok && |(waiting & cls_dec);
      wire                  gate_c = cls_ok && |(gate_state & cls_dec);
      // Fixed-point operands and precomputed thresholds.
      wire        [CRW-1:0] idle = {17'd0, cbs_idle[gs*23+:23]};
      wire        [CRW-1:0] send = {17'd0, cbs_send[gs*23+:23]};
      wire        [CRW-1:0] hi = {1'b0, cbs_hi[gs*23+:23], 16'd0};
      wire        [CRW-1:0] lo_neg = {CRW{1'b0}} - {1'b0, cbs_lo[gs*23+:23], 16'd0};
      reg         [CRW-1:0] up_lim_q;  // hi - idle: above it the rise clamps at hi
      reg         [CRW-1:0] dn_lim_q;  // -lo + send: below it the fall clamps at -lo
      reg         [CRW-1:0] zero_lim_q;  // -idle: above it a negative credit reaches zero
      reg         [CRW-1:0] lo_mi_q;  // -lo - idle
      reg         [CRW-1:0] hi_send_q;  // hi + send
      reg         [CRW-1:0] hi_q;
      reg         [CRW-1:0] lo_neg_q;
      reg         [CRW-1:0] credit_q;
      reg         [CRW-1:0] credit_d;
      wire signed [CRW-1:0] cr_s = credit_q;

      always @(posedge clk) begin
        up_lim_q   <= hi - idle;
        dn_lim_q   <= lo_neg + send;
        zero_lim_q <= {CRW{1'b0}} - idle;
        lo_mi_q    <= lo_neg - idle;
        hi_send_q  <= hi + send;
        hi_q       <= hi;
        lo_neg_q   <= lo_neg;
      end

      // Overhead charge of this shaper's class, pending in the cycle after the registered
      // end word: the amount alone (n) and with a word charge (we), each with its threshold.
      // The overhead octets are line time of the transmission, in which the standard's credit
      // moves at sendSlope: alone, the pending cycle accrues its idleSlope (amount less
      // IDLE_SLOPE), as a word cycle does through SEND_SLOPE; with a word, the word's
      // SEND_SLOPE holds the cycle's idleSlope. A positive amount clamps at -lo (threshold -lo +
      // amount), a negative one (a refund) at hi (threshold hi + amount); the sign of the net
      // amount alone and both thresholds are formed in parallel.
      wire ovh_mine = ovh_ev && (w_cls == cls);
      wire [CRW-1:0] chg_n_w = chg_e_w - idle;
      wire n_neg = $signed(chg_e_w) < $signed(idle);
      wire [CRW-1:0] chg_we_w = send + chg_e_w;
      wire [CRW-1:0] lim_e_w = n_neg ? (up_lim_q + chg_e_w) : (lo_mi_q + chg_e_w);
      wire [CRW-1:0] lim_we_w = chg_we_w[CRW-1] ? (hi_send_q + chg_e_w) : (dn_lim_q + chg_e_w);
      reg pend_q;
      reg [CRW-1:0] chg_n_q;
      reg [CRW-1:0] chg_we_q;
      reg [CRW-1:0] lim_e_q;
      reg [CRW-1:0] lim_we_q;
      wire [CRW-1:0] amt = taken ? chg_we_q : chg_n_q;
      wire [CRW-1:0] lim = taken ? lim_we_q : lim_e_q;
      wire signed [CRW-1:0] lim_s = lim;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= 1'b0;
        end else begin
          pend_q <= ovh_mine;
        end
      end

      always @(posedge clk) begin
        if (ovh_mine) begin
          chg_n_q  <= chg_n_w;
          chg_we_q <= chg_we_w;
          lim_e_q  <= lim_e_w;
          lim_we_q <= lim_we_w;
        end
      end

      // A credit outside [-lo, hi] (hiCredit or loCredit rewritten) is set to the nearer
      // bound in its next update with a charge or, below -lo, with the gate open; with the gate
      // closed and no charge it stays frozen. The compares run in parallel with the rules.
      wire charge = pend_q || taken;
      wire below = cr_s < $signed(lo_neg_q);
      wire above = cr_s > $signed(hi_q);

      always @* begin
        if (!en) begin
          credit_d = {CRW{1'b0}};
        end else if (below && (charge || gate_c)) begin
          credit_d = lo_neg_q;
        end else if (above && charge) begin
          credit_d = hi_q;
        end else if (pend_q && amt[CRW-1]) begin
          credit_d = (cr_s > lim_s) ? hi_q : (credit_q - amt);
        end else if (pend_q) begin
          credit_d = (cr_s < lim_s) ? lo_neg_q : (credit_q - amt);
        end else if (taken) begin
          credit_d = (cr_s < $signed(dn_lim_q)) ? lo_neg_q : (credit_q - send);
        end else if (!gate_c) begin
          credit_d = credit_q;
        end else if (wait_c) begin
          credit_d = (cr_s > $signed(up_lim_q)) ? hi_q : (credit_q + idle);
        end else if (credit_q[CRW-1]) begin
          credit_d = (cr_s > $signed(zero_lim_q)) ? {CRW{1'b0}} : (credit_q + idle);
        end else begin
          credit_d = {CRW{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q <= {CRW{1'b0}};
        end else begin
          credit_q <= credit_d;
        end
      end

      // -----------------------------------------------------------------------------------
      // Reservation: line octets of this class's frames granted and not yet charged
      // -----------------------------------------------------------------------------------
      // The grant of cycle t was decided in t - 1 on the head frame of t - 1, whose length
      // cost_q holds in t (the head of a class changes by a grant of it, and a class is not
      // granted in the cycle after its grant: in flight, section "Grant mask"). A head of
      // unknown length (an open cut-through frame, or a head being reloaded) is reserved at
      // the longest frame. Every charged word takes 8 octets off and an mPacket end its
      // overhead octets, so a frame of known length is taken off exactly when its last
      // charge lands; a preempted frame's further mPacket overheads are charged on the
      // credit but were not reserved (the floor at zero keeps them from going negative).
      // With nothing of the class in flight (no grant, no record in a context FIFO, no word
      // on the stream or in the charge stages) the reservation is zero: this removes the
      // excess of a length reserved at the maximum, of a frame ended by underrun and of
      // frames returned to their queues.
      wire [13:0] hl = cls_ok ? head_len[cls*14+:14] : VG_TSEL_LEN_UNKNOWN;
      wire known = (hl != VG_TSEL_LEN_UNKNOWN);
      wire [13:0] d_oct = known ? hl : (max_len - 14'd4);
      wire [13:0] d_pad = (d_oct < VG_TSEL_GB_MIN_LEN) ? VG_TSEL_GB_MIN_LEN : d_oct;
      wire [RW-1:0] cost_w = {{(RW - 14) {1'b0}}, d_pad} + {{(RW - 8) {1'b0}}, line_ovh};
      reg [RW-1:0] cost_q;
      reg known_q;
      reg [RW-1:0] res_q;
      reg [RW-1:0] res_d;
      reg rok_q;
      wire              g_mine = cls_ok && ((grant_exp && (grant_exp_class == cls)) ||
          (grant_pre && (grant_pre_class == cls)));
      wire on_stream = mm_valid && trf && (mm_class == cls);
      wire quiet = !(|(in_ctx & cls_dec)) && !g_mine && !on_stream && !charge;
      // Gross octets charged in this cycle: the registered word, and with its mPacket end
      // the overhead octets A (ovh_mine implies taken).
      wire [OVW-1:0] sub_o = ovh_mine ? (a_oct + 10'd8) : 10'd8;
      wire [RW+1:0] r_add = {2'd0, res_q} + (g_mine ? {2'd0, cost_q} : {(RW + 2) {1'b0}});
      wire [RW+1:0] r_nxt = r_add - (taken ? {{(RW + 2 - OVW) {1'b0}}, sub_o} : {(RW + 2) {1'b0}});
      // Net charge of the reservation: its line bits x (1 - idleSlope / portRate), the credit's
      // fall while the reserved octets are sent back to back (sendSlope over their line time).
      // frac_q = (1 - idle / rate) x 2^16 from IDLE_SLOPE by shifts and adds: idle / 64 at
      // 25G, idle x 10 / 256 at 10G (25.6 bits per core cycle); 0 when idleSlope is at or above
      // the port rate. The compare is against the credit in its own fixed point.
      wire [22:0] idl = cbs_idle[gs*23+:23];
      wire [26:0] idle10 = ({4'd0, idl} << 3) + ({4'd0, idl} << 1);
      wire [18:0] drop = speed_25g ? {2'd0, idl[22:6]} : idle10[26:8];
      wire unused_drop = &{1'b0, idle10[7:0], idl[5:0]};
      reg [FRW-1:0] frac_q;
      wire [RW+FRW-1:0] net_w = res_q * frac_q;
      wire signed [CRW:0] net_fx = {{(CRW - RW - FRW - 2) {1'b0}}, net_w, 3'd0};
      wire signed [CRW:0] cr_x = {cr_s[CRW-1], cr_s};
      wire rok_d = !en || (res_q == {RW{1'b0}}) || (known_q && (cr_x >= net_fx));

      always @(posedge clk) begin
        cost_q  <= cost_w;
        known_q <= known;
        frac_q  <= (drop >= {2'd0, FRAC_ONE}) ? {FRW{1'b0}} : (FRAC_ONE - drop[FRW-1:0]);
      end

      always @* begin
        if (!en || quiet || r_nxt[RW+1]) begin
          res_d = {RW{1'b0}};
        end else if (r_nxt[RW]) begin
          res_d = {RW{1'b1}};
        end else begin
          res_d = r_nxt[RW-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_q <= {RW{1'b0}};
          rok_q <= 1'b1;
        end else begin
          res_q <= res_d;
          rok_q <= rok_d;
        end
      end

      assign credit_rd[gs*32+:32] = credit_q[CRW-1:8];

      // Non-zero credit, one edge behind the credit: the clock stops only after the shapers
      // have been at rest (credit unchanged) for at least one edge, so it is exact then.
      reg nz_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nz_q <= 1'b0;
        end else begin
          nz_q <= (credit_q != {CRW{1'b0}});
        end
      end

      assign rest_s[gs] = !en || (!charge && (res_q == {RW{1'b0}}) && rok_q &&
          (!gate_c || (!wait_c && (credit_q == {CRW{1'b0}}))));

      genvar gc;
      for (gc = 0; gc < NC; gc = gc + 1) begin : g_blk
        assign blocked[gs+1][gc] = blocked[gs][gc] ||
            (en && ({29'd0, cls} == gc) && credit_q[CRW-1]);
        assign rblocked[gs+1][gc] = rblocked[gs][gc] || (en && ({29'd0, cls} == gc) && !rok_q);
        assign nzcls[gs+1][gc] = nzcls[gs][gc] || (en && ({29'd0, cls} == gc) && nz_q);
      end
    end
  endgenerate

  assign credit_ok = ~blocked[NS];
  assign res_ok    = ~rblocked[NS];
  assign credit_nz = nzcls[NS];
  assign rest      = &rest_s;

endmodule
