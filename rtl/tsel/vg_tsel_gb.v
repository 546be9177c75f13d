// vg_tsel_gb: guard band of the transmission selector, all classes in parallel.
//
// Function: a class may start its head frame only if the frame fits before its gate closes.
// Time to close (G1, G2): per class, the end of the run of open segments from the entry in
// effect through the four queued ones, or later (list close summary, no change pending) to
// the next cycle's first close, at most VG_TSEL_LEAD_NS. Frame time (N1 to N3): line octets
// of the head frame plus the backlog ahead of it, in ns at the active speed, plus GB_MARGIN.
// Time to hold (H): lower bound of the hold request's rise (zero while it is high); a hold
// known to rise (a queued Set-And-Hold-MAC segment), the end of a cut after it, its release.
// Compare (G2): gb_ok[c] = frame time <= time to close; a preemptable class while preemption
// is active also <= time to hold, or else a cut at the known hold ends by a close seen in the
// look-ahead, its release comes after that close and a minimum fragment behind the backlog
// fits before the time to hold. Results are ignored VG_TSEL_GB_SETTLE cycles after a grant,
// in the cycle of a map or preempt_active change and VG_TSEL_GB_SETTLE after, in the first
// gated cycle after a gap and VG_TSEL_GB_GAP_SETTLE after; all pass while not running.
// hold_req with preemption active fails preemptable classes at once. line_oct: octets (N1).
// Latency: G1 and G2 two edges (time to hold: G1, H, G2); N1 to N3 three edges. Handshakes: none.
module vg_tsel_gb #(
  parameter integer NUM_CLASSES = 8,
  parameter integer HAS_25G     = 1
) (
  // Clock and datapath reset
  input  wire                      clk,
  input  wire                      rst_n,
  // Schedule state (vg_tsel_gcl_cyc, vg_tsel_gcl_exec)
  input  wire                      running,
  input  wire [              30:0] e_use,
  input  wire [              30:0] tb_use,
  input  wire                      tb_ok,
  input  wire                      cur_v,
  input  wire [   NUM_CLASSES-1:0] cur_gates,
  input  wire [              29:0] cur_end,
  input  wire                      cur_last,
  input  wire                      cur_tag,
  input  wire [               3:0] la_v,
  input  wire [ 4*NUM_CLASSES-1:0] la_gates,
  input  wire [          4*30-1:0] la_end,
  input  wire [               3:0] la_last,
  input  wire [               3:0] la_tag,
  input  wire [               7:0] la_op,
  // ConfigPending and the operational list's gate close summary (vg_tsel_gcl_cfg)
  input  wire                      pending,
  input  wire [   NUM_CLASSES-1:0] open_all,
  input  wire [NUM_CLASSES*30-1:0] last_close,
  input  wire [NUM_CLASSES*30-1:0] first_close,
  input  wire                      no_hold,
  input  wire [              29:0] last_hold,
  input  wire [              29:0] first_hold,
  // Effective hold (tsel_hold_req || txmm_cfg_hold), hold and release advance (register window)
  input  wire                      hold_req,
  input  wire [              15:0] hold_adv,
  input  wire [              15:0] rel_adv,
  // Frames and merge state
  input  wire [NUM_CLASSES*14-1:0] head_len,
  input  wire [   NUM_CLASSES-1:0] pmac_map,
  input  wire                      preempt_active,
  input  wire [              17:0] backlog_exp,
  input  wire [              17:0] backlog_pre,
  input  wire                      pre_busy_ctx,
  input  wire                      speed_25g,
  input  wire [              13:0] max_len,
  input  wire [              15:0] margin,
  // Settle triggers: a grant register of either context; the first gated cycle after one
  // without a gated edge (vg_tsel_gcl run_gap_q)
  input  wire                      grant_any,
  input  wire                      gap,
  // Results
  output wire [   NUM_CLASSES-1:0] gb_ok,
  output wire [NUM_CLASSES*18-1:0] line_oct
);
  `include "vg_tsel_impl.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer NSEG = 5;  // cur and four queued segments
  localparam [30:0] DT_MAX = {VG_TSEL_DT_W{1'b1}};
  localparam [19:0] NS_MAX = {VG_TSEL_GB_NS_W{1'b1}};
  localparam [31:0] EXT_MAX = {2'b00, VG_TSEL_LEAD_NS};

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_gb_num_classes u_param_error ();
    end
  endgenerate

  // 31-bit time to 20 bits, saturating.
  function [19:0] sat20;
    input [31:0] v;
    begin
      sat20 = (v > {12'd0, NS_MAX}) ? NS_MAX : v[19:0];
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // G1: time from now to the end of each segment, and the segments the look-ahead may use
  // ---------------------------------------------------------------------------------------
  wire [    30:0] tb = tb_ok ? tb_use : DT_MAX;
  wire [NSEG-1:0] s_v;
  wire [NSEG-1:0] s_last;
  wire [NSEG-1:0] s_cur_cycle;
  wire [    29:0] s_end                                             [0:NSEG-1];
  wire [  NC-1:0] s_gates                                           [0:NSEG-1];
  reg  [    19:0] ttc_q                                             [0:NSEG-1];
  reg  [NSEG-1:0] use_q;  // segment continues the look-ahead
  reg  [  NC-1:0] gates_q                                           [0:NSEG-1];
  reg  [NSEG-1:0] shold_q;  // segment is a Set-And-Hold-MAC entry
  reg  [NSEG-1:0] srel_q;  // segment is a Set-And-Release-MAC entry
  reg  [NSEG-1:0] scc_q;  // segment is of the current cycle
  reg  [    19:0] tb_q;  // time to the next start, saturated
  reg             npend_q;  // no change pending at the sample
  wire [NSEG-1:0] s_hold;
  wire [NSEG-1:0] s_rel;

  assign s_v[0]         = cur_v;
  assign s_last[0]      = cur_last;
  assign s_cur_cycle[0] = 1'b1;
  assign s_end[0]       = cur_end;
  assign s_gates[0]     = cur_gates;
  // The hold or release of the entry in effect is already in hold_req.
  assign s_hold[0]      = 1'b0;
  assign s_rel[0]       = 1'b0;

  genvar gs;
  genvar gc_s;
  generate
    for (gs = 1; gs < NSEG; gs = gs + 1) begin : g_seg
      assign s_v[gs]         = la_v[gs-1];
      assign s_last[gs]      = la_last[gs-1];
      assign s_cur_cycle[gs] = (la_tag[gs-1] == cur_tag);
      assign s_end[gs]       = la_end[(gs-1)*30+:30];
      assign s_gates[gs]     = la_gates[(gs-1)*NC+:NC];
      assign s_hold[gs]      = (la_op[(gs-1)*2+:2] == VG_TSEL_OP_HOLD);
      assign s_rel[gs]       = (la_op[(gs-1)*2+:2] == VG_TSEL_OP_RELEASE);
    end
    for (gs = 0; gs < NSEG; gs = gs + 1) begin : g_ttc
      // Current-cycle segments end at their end offset or at the next start; next-cycle
      // segments at the next start plus their end offset.
      wire [31:0] to_end = ({2'b00, s_end[gs]} > {1'b0, e_use}) ?
          ({2'b00, s_end[gs]} - {1'b0, e_use}) : 32'd0;
      wire [31:0] to_cap = (to_end < {1'b0, tb}) ? to_end : {1'b0, tb};
      wire [31:0] nxt_end = {1'b0, tb} + {2'b00, s_end[gs]};
      wire [31:0] ttc_w = s_cur_cycle[gs] ? (s_last[gs] ? {1'b0, tb} : to_cap) : nxt_end;

      always @(posedge clk) begin
        ttc_q[gs]   <= sat20(ttc_w);
        gates_q[gs] <= s_gates[gs];
        scc_q[gs]   <= s_cur_cycle[gs];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          use_q[gs]   <= 1'b0;
          shold_q[gs] <= 1'b0;
          srel_q[gs]  <= 1'b0;
        end else begin
          shold_q[gs] <= s_v[gs] && s_hold[gs];
          srel_q[gs]  <= s_v[gs] && s_rel[gs];
          // A last segment of the next cycle ends the look-ahead (its end is not known).
          use_q[gs] <= s_v[gs] && (s_cur_cycle[gs] || !s_last[gs]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // G1: extension past the look-ahead
  // ---------------------------------------------------------------------------------------
  // A segment of the current cycle ending after the end of the list's last closed entry of c
  // (or any one, c never closed) has c open from its end to the cycle end (sopen_q). The
  // extension to the next cycle's first close, ext_q, holds only for the same list: zero while
  // a change is pending or the next start is not known. A change taken after this sample
  // switches at least VG_TSEL_LEAD_NS after it (its request time is no earlier), so ext_q is
  // bounded by that lead; a frame longer than it is not granted on the extension.
  reg [NC-1:0] sopen_q[0:NSEG-1];
  reg [  19:0] ext_q  [  0:NC-1];

  generate
    for (gs = 0; gs < NSEG; gs = gs + 1) begin : g_sopen
      for (gc_s = 0; gc_s < NC; gc_s = gc_s + 1) begin : g_cls
        wire after_last = s_end[gs] > last_close[gc_s*30+:30];

        always @(posedge clk) begin
          sopen_q[gs][gc_s] <= s_cur_cycle[gs] && (open_all[gc_s] || after_last);
        end
      end
    end
    for (gc_s = 0; gc_s < NC; gc_s = gc_s + 1) begin : g_ext
      wire [31:0] to_first = {1'b0, tb} + {2'b00, first_close[gc_s*30+:30]};
      wire [19:0] to_ext = (open_all[gc_s] || (to_first > EXT_MAX)) ? EXT_MAX[19:0] :
          to_first[19:0];

      always @(posedge clk) begin
        ext_q[gc_s] <= (pending || !tb_ok) ? 20'd0 : to_ext;
      end
    end
  endgenerate

  // The same for the hold request: a segment of the current cycle ending after the start of
  // the list's last Set-And-Hold-MAC entry (or any one, no such entry) has no hold entry after
  // it in this cycle (hopen_q); the next rises HOLD_ADV before the next cycle's first one
  // (hext_q, stage H subtracts the advance), bounded and gated as ext_q.
  reg  [NSEG-1:0] hopen_q;
  reg  [    19:0] hext_q;
  reg  [    19:0] hext_h_q;
  wire [    31:0] to_fhold = {1'b0, tb} + {2'b00, first_hold};
  wire [    19:0] to_hext = (no_hold || (to_fhold > EXT_MAX)) ? EXT_MAX[19:0] : to_fhold[19:0];

  generate
    for (gs = 0; gs < NSEG; gs = gs + 1) begin : g_hopen
      always @(posedge clk) begin
        hopen_q[gs] <= s_cur_cycle[gs] && (no_hold || (s_end[gs] > last_hold));
      end
    end
  endgenerate

  always @(posedge clk) begin
    hext_q  <= (pending || !tb_ok) ? 20'd0 : to_hext;
    npend_q <= !pending;
    tb_q    <= sat20({1'b0, tb});
  end

  // ---------------------------------------------------------------------------------------
  // H: time to the hold request
  // ---------------------------------------------------------------------------------------
  // A queued Set-And-Hold-MAC segment starts at the end of the segment before it; the hold
  // request rises HOLD_ADV ns earlier. The first such segment within the look-ahead (every
  // segment before it used) gives the time; without one, a hold beyond the look-ahead is
  // assumed at its end (the start of the first segment not seen), as for a gate open through
  // it. While the request is high the time is zero.
  reg     [19:0] hs;  // start of the first hold segment, or the look-ahead end
  reg     [19:0] hold_to_q;
  reg            hs_done;
  integer        k_h;
  wire    [20:0] hs_sub = {1'b0, hs} - {5'd0, hold_adv};

  always @* begin
    hs      = 20'd0;
    hs_done = !use_q[0];
    for (k_h = 1; k_h < NSEG; k_h = k_h + 1) begin
      if (!hs_done) begin
        hs = ttc_q[k_h-1];
        if (shold_q[k_h] || !use_q[k_h]) begin
          hs_done = 1'b1;
        end
      end
    end
    if (!hs_done) begin
      hs = ttc_q[NSEG-1];
    end
  end

  // The hold extension holds when the used segments from the current one, none of them a
  // queued Set-And-Hold-MAC entry (its hold may still be to rise), reach one with no hold entry
  // after it; it is zeroed here by the hold as the look-ahead time is.
  reg            hext_ok;
  reg            hreach;
  integer        k_x;
  wire    [20:0] hext_sub = {1'b0, hext_q} - {5'd0, hold_adv};

  always @* begin
    hext_ok = 1'b0;
    hreach  = 1'b1;
    for (k_x = 0; k_x < NSEG; k_x = k_x + 1) begin
      hreach  = hreach && use_q[k_x] && !shold_q[k_x];
      hext_ok = hext_ok || (hreach && hopen_q[k_x]);
    end
  end

  always @(posedge clk) begin
    hold_to_q <= (hold_req || hs_sub[20]) ? 20'd0 : hs_sub[19:0];
    hext_h_q  <= (hold_req || !hext_ok || hext_sub[20]) ? 20'd0 : hext_sub[19:0];
  end

  // ---------------------------------------------------------------------------------------
  // H: hold known to rise before a close, for the frame time of a preemptable class
  // ---------------------------------------------------------------------------------------
  // The first Set-And-Hold-MAC segment within the look-ahead (every segment before it used)
  // is a hold known to rise. List execute raises the request when that segment is at the head
  // of its queue (the segment before it in effect) and the time has reached its start less
  // HOLD_ADV, so the rise comes by the later of that time (zero if passed) and the start of the
  // segment before it. Not when a truncated cycle cuts the segment (a current-cycle segment
  // after one that reaches the next start: its hold never rises), nor while a change is
  // pending (a switch could cut it). The merge cuts a preemptable frame on the line at the
  // first legal word after the rise, so its mPacket ends within a minimum fragment and its
  // overhead (MINFRAG_OCT in ns at the active speed, plus GB_MARGIN for the pipeline to the
  // line) after it: hk_end_q and pv_end_q, one for each of the two times. The request stays up
  // until the release of the first Set-And-Release-MAC segment after the hold segment (its
  // start less REL_ADV), or at least until the look-ahead end less REL_ADV when none is seen:
  // rel_q. The compare (G2) counts the frame as cut only for a close between the two.
  localparam [31:0] MF_NS_25G = (VG_TSEL_GB_MINFRAG_OCT * 82) / 256 + 1;
  localparam [31:0] MF_NS_10G = (VG_TSEL_GB_MINFRAG_OCT * 205) / 256 + 1;

  // Register-derived, quasi-static: the minimum fragment's ns with the margin, and that less
  // the hold advance (one edge behind a register write or a speed change).
  reg  [17:0] mf_q;
  reg  [18:0] mf_adv_q;  // signed
  wire        fast = (HAS_25G != 0) && speed_25g;
  wire [17:0] mf_w = (fast ? MF_NS_25G[17:0] : MF_NS_10G[17:0]) + {2'd0, margin};

  always @(posedge clk) begin
    mf_q     <= mf_w;
    mf_adv_q <= {1'b0, mf_w} - {3'd0, hold_adv};
  end

  // Every candidate is formed per segment in parallel (the cut ends and the release of a hold
  // or release segment at each place), and the select chain below picks them: no add after
  // the chain.
  wire [20:0] hk_end_c[0:NSEG-1];  // cut end from the hold segment's start less the advance
  wire [20:0] pv_end_c[0:NSEG-1];  // cut end from the start of the segment before it
  wire [19:0] rel_c   [0:NSEG-1];  // end of the segment less the release advance, 0 if negative

  generate
    for (gs = 0; gs < NSEG; gs = gs + 1) begin : g_hk
      // Candidates for a hold segment at place gs + 1 (start ttc_q[gs]) and gs + 2.
      wire        past = ttc_q[gs] < {4'd0, hold_adv};  // the rise is due now
      wire [21:0] sum = {2'd0, ttc_q[gs]} + {{3{mf_adv_q[18]}}, mf_adv_q};
      wire [20:0] rsub = {1'b0, ttc_q[gs]} - {5'd0, rel_adv};
      wire        unused_sum = &{1'b0, sum[21]};

      assign hk_end_c[gs] = past ? {3'd0, mf_q} : sum[20:0];
      assign pv_end_c[gs] = {1'b0, ttc_q[gs]} + {3'd0, mf_q};
      assign rel_c[gs]    = rsub[20] ? 20'd0 : rsub[19:0];
    end
  endgenerate

  reg     [20:0] hk_end_s;
  reg     [20:0] pv_end_s;
  reg     [19:0] rel_s;
  reg            hk_f;
  reg            hk_cut;
  reg            hr_f;
  reg            la_stop;
  integer        k_k;

  always @* begin
    hk_end_s = 21'd0;
    pv_end_s = {3'd0, mf_q};
    rel_s    = rel_c[0];
    hk_f     = 1'b0;
    hk_cut   = 1'b0;
    hr_f     = 1'b0;
    la_stop  = !use_q[0];
    for (k_k = 1; k_k < NSEG; k_k = k_k + 1) begin
      if (!la_stop && !use_q[k_k]) begin
        la_stop = 1'b1;
      end else if (!la_stop) begin
        if (!hr_f) begin
          rel_s = rel_c[k_k];
        end
        if (!hk_f && shold_q[k_k]) begin
          hk_f     = 1'b1;
          hk_end_s = hk_end_c[k_k-1];
          pv_end_s = (k_k >= 2) ? pv_end_c[k_k-2] : {3'd0, mf_q};
          hk_cut   = scc_q[k_k] && (ttc_q[k_k-1] >= tb_q);
        end else if (hk_f && !hr_f && srel_q[k_k]) begin
          hr_f  = 1'b1;
          rel_s = rel_c[k_k-1];
        end
      end
    end
  end

  reg [20:0] hk_end_q;
  reg [20:0] pv_end_q;
  reg [19:0] rel_q;
  reg        hk_ok_q;

  always @(posedge clk) begin
    hk_end_q <= hk_end_s;
    pv_end_q <= pv_end_s;
    rel_q    <= rel_s;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hk_ok_q <= 1'b0;
    end else begin
      hk_ok_q <= hk_f && !hk_cut && npend_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // N1 to N3: frame time per class
  // ---------------------------------------------------------------------------------------
  wire [17:0] pre_wait = pre_busy_ctx ? {4'd0, VG_TSEL_GB_PRE_WAIT_OCT} : 18'd0;
  reg  [17:0] back_exp_q;  // octets ahead of an express frame
  reg  [17:0] back_pre_q;  // octets ahead of a preemptable frame
  reg  [17:0] full_q                                                            [0:NC-1];
  reg  [17:0] oct_q                                                             [0:NC-1];
  reg  [19:0] need_q                                                            [0:NC-1];

  // Octets to ns, rounded up: x * 82 / 256 (25G) or x * 205 / 256 (10G), plus one, plus the
  // margin, saturated.
  function [19:0] oct_ns;
    input [17:0] oct;
    input f25;
    input [15:0] mrg;
    reg [25:0] x;
    reg [25:0] mul;
    reg [ 7:0] unused_lo;
    reg [20:0] ns;
    begin
      x = {8'd0, oct};
      if (f25) begin
        mul = (x << 6) + (x << 4) + (x << 1);
      end else begin
        mul = (x << 7) + (x << 6) + (x << 3) + (x << 2) + x;
      end
      unused_lo = mul[7:0];
      ns = {3'd0, mul[25:8]} + 21'd1 + {5'd0, mrg};
      oct_ns = (ns > {1'b0, NS_MAX}) ? NS_MAX : ns[19:0];
    end
  endfunction

  always @(posedge clk) begin
    back_exp_q <= backlog_exp + (preempt_active ? pre_wait : backlog_pre);
    back_pre_q <= backlog_pre + backlog_exp;
  end

  // A minimum fragment of a preemptable class behind its backlog, for the time to hold (the
  // frame must have sent it before the hold rises); the same for every preemptable class.
  reg [17:0] frag_oct_q;
  reg [19:0] frag_need_q;

  always @(posedge clk) begin
    frag_oct_q  <= {4'd0, VG_TSEL_GB_MINFRAG_OCT} + back_pre_q;
    frag_need_q <= oct_ns(frag_oct_q, fast, margin);
  end

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_cls
      wire [13:0] len = head_len[gc*14+:14];
      wire unknown = &len;
      wire [13:0] len_pad = (len < VG_TSEL_GB_MIN_LEN) ? VG_TSEL_GB_MIN_LEN : len;
      wire [17:0] full_w = unknown ? ({4'd0, max_len} + {4'd0, VG_TSEL_GB_OVH_FCS_OCT}) :
          ({4'd0, len_pad} + {4'd0, VG_TSEL_GB_OVH_OCT});
      wire [17:0] back = pmac_map[gc] ? back_pre_q : back_exp_q;

      always @(posedge clk) begin
        full_q[gc] <= full_w;
        oct_q[gc]  <= full_q[gc] + back;
        need_q[gc] <= oct_ns(oct_q[gc], fast, margin);
      end

      assign line_oct[gc*18+:18] = full_q[gc];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // G2: time to close per class and compare
  // ---------------------------------------------------------------------------------------
  reg [NC-1:0] ok_q;
  reg [   2:0] settle_q;
  reg          running_q;

  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_cmp
      reg     [19:0] close;
      reg            ext_ok;
      reg            reach;
      reg            seen;
      integer        k_r;

      // The extension holds when the run of open segments reaches a segment open to the end;
      // seen: the run ends at a used segment with the gate closed (close is that close).
      always @* begin
        ext_ok = 1'b0;
        reach  = 1'b1;
        seen   = 1'b0;
        for (k_r = 0; k_r < NSEG; k_r = k_r + 1) begin
          seen   = seen || (reach && use_q[k_r] && !gates_q[k_r][gc]);
          reach  = reach && use_q[k_r] && gates_q[k_r][gc];
          ext_ok = ext_ok || (reach && sopen_q[k_r][gc]);
        end
      end

      // Run of open segments from the current one; the close is the last one's end.
      always @* begin
        close = 20'd0;
        if (use_q[0] && gates_q[0][gc]) begin
          close = ttc_q[0];
          if (use_q[1] && gates_q[1][gc]) begin
            close = ttc_q[1];
            if (use_q[2] && gates_q[2][gc]) begin
              close = ttc_q[2];
              if (use_q[3] && gates_q[3][gc]) begin
                close = ttc_q[3];
                if (use_q[4] && gates_q[4][gc]) begin
                  close = ttc_q[4];
                end
              end
            end
          end
        end
      end

      // Whole frame before the close. A preemptable class while preemption is active: the
      // whole frame also before the earliest possible hold (no hold cuts it), or a cut by a
      // hold known to rise: the cut ends by the close seen, the release comes after that
      // close, and a minimum fragment behind the backlog is sent before the earliest hold.
      wire pre_c = pmac_map[gc] && preempt_active;
      wire whole_ok = (need_q[gc] <= close) || (ext_ok && (need_q[gc] <= ext_q[gc]));
      wire whole_nh = (need_q[gc] <= hold_to_q) || (need_q[gc] <= hext_h_q);
      wire cut_ok = hk_ok_q && seen && (hk_end_q <= {1'b0, close}) &&
          (pv_end_q <= {1'b0, close}) && (close < rel_q);
      wire frag_ok = (frag_need_q <= hold_to_q) || (frag_need_q <= hext_h_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ok_q[gc] <= 1'b0;
        end else begin
          ok_q[gc] <= pre_c ? ((whole_ok && whole_nh) || (cut_ok && frag_ok)) : whole_ok;
        end
      end
    end
  endgenerate

  reg  [NC-1:0] map_q;
  reg           pa_q;
  // A map or preemption change is seen here in the first cycle with the new value, and a gap in
  // the first gated cycle after it; ok_q of that cycle was formed before (every stage register
  // of this module is on the gated clock and holds the values of the last edge before a stop),
  // so the change masks the results at once (fresh_chg) as well as through settle_q.
  wire          mp_chg = (map_q != pmac_map) || (pa_q != preempt_active);
  wire          fresh_chg = gap || mp_chg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q  <= 3'd0;
      map_q     <= {NC{1'b0}};
      pa_q      <= 1'b0;
      running_q <= 1'b0;
    end else begin
      map_q     <= pmac_map;
      pa_q      <= preempt_active;
      running_q <= running;
      if (grant_any || mp_chg || !running_q) begin
        settle_q <= VG_TSEL_GB_SETTLE;
      end else if (gap && (settle_q <= VG_TSEL_GB_GAP_SETTLE)) begin
        settle_q <= VG_TSEL_GB_GAP_SETTLE;
      end else if (settle_q != 3'd0) begin
        settle_q <= settle_q - 3'd1;
      end
    end
  end

  // A hold (of the list or of software) stops preemptable starts in the cycle it is seen; the
  // registered path through the time to hold follows two edges later.
  wire [NC-1:0] held = pmac_map & {NC{preempt_active && hold_req}};

  assign gb_ok = (!running ? {NC{1'b1}} : (ok_q & {NC{(settle_q == 3'd0) && !fresh_chg}})) & ~held;

endmodule
