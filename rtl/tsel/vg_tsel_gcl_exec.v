// vg_tsel_gcl_exec: list execute of the gate control list.
//
// Function: prefetches the entries of the current and of the next cycle (and of the cycle after
// it when the switch ends the next one), one read of an entry pair (2k, 2k + 1) per cycle, from
// the bank that is operational for that cycle into an eight-place queue of segments (gate
// states, operation, start and end offset, last, index, cycle tag); holds the entry in effect
// (cur) and moves to the next segment when the elapsed time in the cycle reaches cur's end
// offset (never past a last segment), passing over up to two segments that are over as well
// (three segments a cycle), and to the first segment of the next cycle at a cycle boundary
// (at_b, passing over those already over against e_new). Segments that a truncated cycle cuts
// are dropped, for the current cycle and, from nlen, for the next one. Drives the gate states
// (ADMIN_GATES while the schedule is not running) and the hold request (Set-And-Hold-MAC /
// Set-And-Release-MAC, issued HOLD_ADV / REL_ADV ns early). ev_late: the segment in effect was
// not queued when due.
// Latency: a read issued in cycle n is in the queue from cycle n + 3; cur changes one edge
// after e_use reaches its end; gates and hold are registers.
// Handshakes: gen_req is a level; a read counts as issued in the cycle gen_gnt is high.
module vg_tsel_gcl_exec #(
  parameter integer NUM_CLASSES = 8,
  parameter integer GCL_ENTRIES = 256
) (
  // Clock and datapath reset
  input  wire                           clk,
  input  wire                           rst_n,
  // Cycle state (vg_tsel_gcl_cyc)
  input  wire                           gate_en,
  input  wire                           running,
  input  wire                           at_b,
  input  wire [                   30:0] e_use,
  input  wire [                   30:0] e_new,
  input  wire [                   30:0] tb_use,
  input  wire                           tb_ok,
  input  wire                           nxt_cfg,
  input  wire                           flush_next,
  input  wire                           flush_all,
  input  wire [                   30:0] nlen,
  input  wire                           nlen_ok,
  // Lists (vg_tsel_gcl_cfg) and configuration
  input  wire                           oper_bank,
  input  wire [                    8:0] oper_lenx,
  input  wire [                    8:0] pend_lenx,
  input  wire [        NUM_CLASSES-1:0] admin_gates,
  input  wire [                   15:0] hold_adv,
  input  wire [                   15:0] rel_adv,
  // Prefetch port (vg_tsel_gcl_mem)
  output wire                           gen_req,
  output wire                           gen_phys,
  output wire [$clog2(GCL_ENTRIES)-2:0] gen_waddr,
  input  wire                           gen_gnt,
  input  wire [                  255:0] rdata0,
  input  wire [                  255:0] rdata1,
  // Gate states, hold, status
  output wire [        NUM_CLASSES-1:0] gates_now,
  output reg                            hold_req,
  output wire [                    7:0] cur_index,
  output reg                            ev_late,
  // Look-ahead for the guard band: cur and the queue (index 0 first), with the operations
  output reg                            cur_v,
  output reg  [        NUM_CLASSES-1:0] cur_gates,
  output reg  [                   29:0] cur_end,
  output reg                            cur_last,
  output reg                            cur_tag,
  output wire [                    3:0] la_v,
  output wire [      4*NUM_CLASSES-1:0] la_gates,
  output wire [               4*30-1:0] la_end,
  output wire [                    3:0] la_last,
  output wire [                    3:0] la_tag,
  output wire [                    7:0] la_op
);
  `include "vg_tsel_impl.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer AW = $clog2(GCL_ENTRIES);
  localparam integer D = VG_TSEL_EQ_DEPTH;
  localparam integer LA = 4;  // queue places of the guard band's look-ahead

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_gcl_exec_num_classes u_param_error ();
    end
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (1 << AW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_tsel_gcl_exec_gcl_entries u_param_error ();
    end
    if (D != 8) begin : g_check_depth
      vg_param_error_tsel_gcl_exec_depth u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------------------------
  reg [D-1:0] q_v;
  reg [NC-1:0] q_gates[0:D-1];
  reg [1:0] q_op[0:D-1];
  reg [29:0] q_end[0:D-1];
  reg [D-1:0] q_last;
  reg [D-1:0] q_tag;
  reg [7:0] q_idx[0:D-1];
  reg [29:0] q_start[0:D-1];  // start offset in the cycle (end offset minus interval)
  reg [D-1:0] q_a2;  // segment of the cycle after the next (its tag is the current one's)
  reg [1:0] ep_q[0:1];  // epoch per cycle tag
  reg [3:0] q_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Prefetch: position and issue
  // ---------------------------------------------------------------------------------------
  reg g_tag_q;  // cycle tag of the entries being fetched
  reg [8:0] g_idx_q;  // next entry index
  reg g_done_q;  // every entry of g_tag_q's cycle issued
  // The prefetch fetches the cycle after the next (the new list's first cycle, tag g_tag_q ==
  // cur_tag) once the next cycle, which the switch ends, has all its entries queued.
  reg g_a2_q;
  // Effective position: when every entry of the current cycle is issued (g_done_q), the
  // prefetch moves to the next cycle and may issue its first entry in the same cycle (no
  // bubble between the cycles' entries).
  wire g_flip = g_done_q && (g_tag_q == cur_tag) && running && !g_a2_q;
  wire p_tag = g_flip ? !g_tag_q : g_tag_q;
  wire [8:0] p_idx = g_flip ? 9'd0 : g_idx_q;
  wire p_on_cur = (p_tag == cur_tag) && running && !g_a2_q;
  wire p_new = g_a2_q || nxt_cfg;  // the cycle fetched is the new list's
  wire g_phys = p_on_cur ? oper_bank : (p_new ? !oper_bank : oper_bank);
  wire [8:0] g_len = p_on_cur ? oper_lenx : (p_new ? pend_lenx : oper_lenx);
  reg f1_v;
  reg f2_v;
  // Room for this read's two entries beside the queued ones and two per read in flight.
  localparam [31:0] D32 = D;
  localparam [4:0] D5 = D32[4:0];
  wire space = ({1'b0, q_cnt_q} + {2'd0, f1_v, 1'b0} + {2'd0, f2_v, 1'b0} + 5'd2) <= D5;
  // The prefetch stops at a flush cycle, whose position update takes effect at its edge, and
  // at a boundary while it is still on the ending cycle (the boundary moves it). At a boundary
  // while it fetches the new cycle it goes on.
  wire           g_ok = gate_en && (g_len != 9'd0) && !(g_done_q && !g_flip) && space &&
      !flush_next && !flush_all && !(at_b && (g_tag_q == cur_tag) && !g_a2_q);
  wire g_issue = g_ok && gen_gnt;
  // The read holds entries p_idx (even) and p_idx + 1; the second is in the list unless p_idx
  // is its last entry, and the read holds the last entry when p_idx + 2 reaches the length.
  wire g_two = ({1'b0, p_idx} + 10'd1) < {1'b0, g_len};
  wire g_is_last = ({1'b0, p_idx} + 10'd2) >= {1'b0, g_len};
  wire [8:0] g_idx_nx = g_is_last ? 9'd0 : p_idx + 9'd2;
  // Entry index of the read's first entry (the bound checker's view of an issue).
  wire [AW-1:0] gen_addr = p_idx[AW-1:0];

  assign gen_req   = g_ok;
  assign gen_phys  = g_phys;
  assign gen_waddr = p_idx[AW-1:1];

  // Read records: stage 1 (RAM), stage 2 (output register: the word is on rdata).
  reg       f1_tag;
  reg [1:0] f1_ep;
  reg       f1_last;
  reg       f1_two;
  reg       f1_phys;
  reg [7:0] f1_idx;
  reg       f1_a2;
  reg       f2_tag;
  reg [1:0] f2_ep;
  reg       f2_last;
  reg       f2_two;
  reg       f2_phys;
  reg [7:0] f2_idx;
  reg       f2_a2;

  // f1_a2 / f2_a2: the read is of the cycle after the next; at a boundary that cycle becomes
  // the next one, and the flag clears.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_v  <= 1'b0;
      f2_v  <= 1'b0;
      f1_a2 <= 1'b0;
      f2_a2 <= 1'b0;
    end else begin
      f1_v  <= g_issue;
      f2_v  <= f1_v;
      f1_a2 <= g_issue && g_a2_q && !at_b;
      f2_a2 <= f1_a2 && !at_b;
    end
  end

  always @(posedge clk) begin
    if (g_issue) begin
      f1_tag  <= p_tag;
      f1_ep   <= ep_q[p_tag];
      f1_last <= g_is_last;
      f1_two  <= g_two;
      f1_phys <= g_phys;
      f1_idx  <= p_idx[7:0];
    end
    if (f1_v) begin
      f2_tag  <= f1_tag;
      f2_ep   <= f1_ep;
      f2_last <= f1_last;
      f2_two  <= f1_two;
      f2_phys <= f1_phys;
      f2_idx  <= f1_idx;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Executor: next cur and the number of queue entries it pops
  // ---------------------------------------------------------------------------------------
  wire          new_tag = !cur_tag;
  reg     [3:0] b_pop;  // entries popped at a boundary
  reg           b_hit;  // a segment of the new cycle is queued
  reg     [2:0] b_pos;
  integer       k_b;

  always @* begin
    b_hit = 1'b0;
    b_pos = 3'd0;
    for (k_b = D - 1; k_b >= 0; k_b = k_b - 1) begin
      if (q_v[k_b] && (q_tag[k_b] == new_tag)) begin
        b_hit = 1'b1;
        b_pos = k_b[2:0];
      end
    end
    b_pop = b_hit ? ({1'b0, b_pos} + 4'd1) : q_cnt_q;
  end



  // A segment is over when it is not last and the elapsed time has reached its end. cur moves
  // to q0 when it is over, and on past q0 and q1 when they are over too (entries shorter than
  // the step of e_use, 2 or 3 ns a cycle, are passed over): up to three segments leave the
  // queue in one cycle, which covers every entry of at least 1 ns.
  wire h0 = q_v[0] && (q_tag[0] == cur_tag);
  wire h1 = q_v[1] && (q_tag[1] == cur_tag);
  wire h2 = q_v[2] && (q_tag[2] == cur_tag);
  wire end_reached = cur_v && !cur_last && (e_use >= {1'b0, cur_end});
  wire q0_over = !q_last[0] && (e_use >= {1'b0, q_end[0]});
  wire q1_over = !q_last[1] && (e_use >= {1'b0, q_end[1]});
  wire q2_over = !q_last[2] && (e_use >= {1'b0, q_end[2]});
  wire advance = running && !at_b && (end_reached || !cur_v);
  wire take_next = advance && h0;
  wire take_two = take_next && q0_over && h1;
  wire take_three = take_two && q1_over && h2;
  // Late: cur is over and the segment in effect is not queued (q0 missing, or q0 over and q1
  // missing, or q1 over too and q2 missing or over).
  wire miss_next = running && !at_b && end_reached &&
      (!h0 || (q0_over && (!h1 || (q1_over && (!h2 || q2_over)))));
  wire late_cond = (at_b && !b_hit) || miss_next;
  // At a boundary the new cycle's first segments are passed over in the same way, against the
  // elapsed time in the new cycle (below 3 ns there, so at most two are over), when the first
  // of them is at place 0 or 1 (place 0 then holds the ending cycle's last segment, which the
  // boundary skipped because it was shorter than a step of the time).
  wire [3:1] nt;  // places 1 to 3 hold segments of the new cycle
  wire [2:0] nov;  // places 0 to 2 are over in the new cycle
  genvar gn;
  generate
    for (gn = 0; gn < 3; gn = gn + 1) begin : g_nov
      assign nt[gn+1] = q_v[gn+1] && (q_tag[gn+1] == new_tag);
      assign nov[gn]  = !q_last[gn] && (e_new >= {1'b0, q_end[gn]});
    end
  endgenerate
  wire b_near = b_hit && (b_pos[2:1] == 2'd0);
  wire b_skip1 = b_near && (b_pos[0] ? (nov[1] && nt[2]) : (nov[0] && nt[1]));
  wire b_skip2 = b_skip1 && (b_pos[0] ? (nov[2] && nt[3]) : (nov[1] && nt[2]));
  // Segments passed over before the loaded one in this cycle (0, 1 or 2).
  wire skip1 = at_b ? b_skip1 : take_two;
  wire skip2 = at_b ? b_skip2 : take_three;
  wire [2:0] ld_base = at_b ? b_pos : 3'd0;
  wire [2:0] ld_pos = ld_base + {2'd0, skip1} + {2'd0, skip2};
  wire [3:0] pop_n = (at_b && !b_hit) ? b_pop :
      (((at_b && b_hit) || take_next) ? ({1'b0, ld_pos} + 4'd1) : 4'd0);
  wire ld_cur = (at_b && b_hit) || take_next;
  reg miss_q;  // the current run of late cycles was counted

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_v    <= 1'b0;
      cur_tag  <= 1'b0;
      cur_last <= 1'b0;
      miss_q   <= 1'b0;
      ev_late  <= 1'b0;
    end else begin
      ev_late <= late_cond && !miss_q;
      if (flush_all) begin
        cur_v  <= 1'b0;
        miss_q <= 1'b0;
      end else begin
        if (at_b) begin
          cur_tag <= new_tag;
        end
        if (ld_cur) begin
          cur_v    <= 1'b1;
          cur_last <= q_last[ld_pos];
        end else if (at_b) begin
          cur_v <= 1'b0;
        end
        if (late_cond) begin
          miss_q <= 1'b1;
        end else if (ld_cur) begin
          miss_q <= 1'b0;
        end
      end
    end
  end

  reg [1:0] cur_op;
  reg [7:0] cur_idx_q;

  always @(posedge clk) begin
    if (ld_cur) begin
      cur_gates <= q_gates[ld_pos];
      cur_op    <= q_op[ld_pos];
      cur_end   <= q_end[ld_pos];
    end
  end

  // The index is read by software (GCL_STATUS): reset, loaded with the segment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_idx_q <= 8'd0;
    end else if (ld_cur) begin
      cur_idx_q <= q_idx[ld_pos];
    end
  end

  assign cur_index = cur_idx_q;

  // Gate states in effect: the last loaded segment's while running.
  reg [NC-1:0] gates_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_run_q <= {NC{1'b1}};
    end else if (ld_cur) begin
      gates_run_q <= q_gates[ld_pos];
    end else if (!running) begin
      gates_run_q <= admin_gates;
    end
  end

  assign gates_now = running ? gates_run_q : admin_gates;

  // ---------------------------------------------------------------------------------------
  // Queue update: pop, keep the current cycle on a flush of the next one, push the arrival
  // ---------------------------------------------------------------------------------------
  wire [255:0] f2_word = f2_phys ? rdata1 : rdata0;
  wire [127:0] f2_e0 = f2_word[0+:128];  // entry f2_idx
  wire [127:0] f2_e1 = f2_word[128+:128];  // entry f2_idx + 1 (with f2_two)
  wire f2_last0 = f2_last && !f2_two;
  wire f2_last1 = f2_last && f2_two;
  wire [7:0] f2_idx1 = {f2_idx[7:1], 1'b1};
  // The tag whose entries are dropped this cycle: the next cycle's on a flush, the old one at a
  // boundary (its in-flight reads are left over from a truncated or late cycle).
  wire drop_next = flush_next;
  // Length of the current cycle (registered; one edge behind a change of the next start). A
  // segment of the current cycle that starts at or after it is cut by a truncated cycle (a
  // config change inside it) and never executes: it is dropped on arrival or from the queue,
  // and the prefetch moves on to the next cycle, so the next cycle's first segment is queued
  // in time.
  reg [31:0] clen_q;
  reg sw_q;  // a boundary was taken in the previous cycle (clen_q is stale)
  wire [29:0] f2_start0 = f2_e0[VG_TSEL_ENT_START_LSB+:30];
  wire [29:0] f2_start1 = f2_e1[VG_TSEL_ENT_START_LSB+:30];
  wire [29:0] f2_end0 = f2_e0[VG_TSEL_ENT_END_LSB+:30];
  wire [29:0] f2_end1 = f2_e1[VG_TSEL_ENT_END_LSB+:30];
  wire trunc_ok = running && tb_ok && !at_b && !sw_q;
  wire f2_cur = (f2_tag == cur_tag) && !f2_a2;  // a read of the current cycle
  wire cut_chk = trunc_ok && f2_cur;
  wire f2_cut0 = cut_chk && ({2'b00, f2_start0} >= clen_q);
  wire f2_cut1 = cut_chk && ({2'b00, f2_start1} >= clen_q);
  // The same for the next cycle when the switch ends it (nlen, from the cycle timer): its
  // segments at or after nlen are dropped, and the one that reaches nlen is marked last (it
  // holds until the switch, and the guard band's look-ahead ends at it).
  wire ncut_chk = nlen_ok && (f2_tag != cur_tag);
  wire f2_ncut0 = ncut_chk && ({1'b0, f2_start0} >= nlen);
  wire f2_ncut1 = ncut_chk && ({1'b0, f2_start1} >= nlen);
  wire f2_nend0 = ncut_chk && !f2_last0 && ({1'b0, f2_end0} >= nlen);
  wire f2_nend1 = ncut_chk && !f2_last1 && ({1'b0, f2_end1} >= nlen);
  wire arr_fresh = f2_v && (f2_ep == ep_q[f2_tag]) && !flush_all &&
      !(drop_next && ((f2_tag != cur_tag) || f2_a2)) && !(at_b && f2_cur);
  wire push0 = arr_fresh && !f2_cut0 && !f2_ncut0;
  wire push1 = arr_fresh && f2_two && !f2_cut1 && !f2_ncut1;
  // A kept segment of a truncated cycle that ends at or after the cycle's length is the last
  // one to execute: the prefetch moves on to the next cycle at the arrival of its read instead
  // of at the arrival of the first cut segment, up to three cycles earlier.
  wire f2_ends0 = cut_chk && !f2_last0 && ({2'b00, f2_end0} >= clen_q);
  wire f2_ends1 = cut_chk && !f2_last1 && ({2'b00, f2_end1} >= clen_q);
  wire cut_move = arr_fresh && (f2_cut0 || f2_ends0 || (f2_two && (f2_cut1 || f2_ends1)));
  // Move to the cycle after the next while the prefetch is on the next one and the switch ends
  // it: at the arrival of its last segment to execute (its later reads in flight are dropped by
  // the epoch), or when all its entries are issued and none is in flight. No read of the
  // current cycle is in flight then, so the current tag's epoch serves the new reads.
  wire g_on_nxt = (g_tag_q != cur_tag) && !g_a2_q && running && !at_b && !flush_next;
  wire ncut_move = g_on_nxt && arr_fresh &&
      (f2_ncut0 || f2_nend0 || (f2_two && (f2_ncut1 || f2_nend1)));
  wire ndone_move = g_on_nxt && g_done_q && nlen_ok && !f1_v && !f2_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clen_q <= 32'hffff_ffff;
      sw_q   <= 1'b0;
    end else begin
      clen_q <= tb_ok ? ({1'b0, e_use} + {1'b0, tb_use}) : 32'hffff_ffff;
      sw_q   <= at_b;
    end
  end
  reg     [ D-1:0] n_v;
  reg     [NC-1:0] n_gates                                     [0:D-1];
  reg     [   1:0] n_op                                        [0:D-1];
  reg     [  29:0] n_end                                       [0:D-1];
  reg     [ D-1:0] n_last;
  reg     [ D-1:0] n_tag;
  reg     [   7:0] n_idx                                       [0:D-1];
  reg     [  29:0] n_start                                     [0:D-1];
  reg     [ D-1:0] n_a2;
  reg     [   3:0] n_cnt;
  reg     [   3:0] n_pos1;  // place of the read's second entry
  integer          k_s;
  // Next-cycle cut of the queued places, from the registers (in parallel with the executor's
  // decode), shifted with them: a cut place is not kept (q_keep), one that reaches the cut is
  // marked last (q_lastn). n_a2r: the shifted a2 flags before a boundary clears them.
  reg     [ D-1:0] q_keep;
  reg     [ D-1:0] q_lastn;
  reg     [ D-1:0] n_a2r;

  always @* begin
    for (k_s = 0; k_s < D; k_s = k_s + 1) begin
      q_keep[k_s] = q_v[k_s] &&
          !(nlen_ok && (q_tag[k_s] != cur_tag) && ({1'b0, q_start[k_s]} >= nlen));
      q_lastn[k_s] = q_last[k_s] ||
          (nlen_ok && (q_tag[k_s] != cur_tag) && ({1'b0, q_end[k_s]} >= nlen));
    end
  end

  always @* begin
    // Shift out the popped entries.
    for (k_s = 0; k_s < D; k_s = k_s + 1) begin
      if (k_s + {28'd0, pop_n} < D) begin
        n_v[k_s]     = q_keep[k_s+{28'd0, pop_n}];
        n_gates[k_s] = q_gates[k_s+{28'd0, pop_n}];
        n_op[k_s]    = q_op[k_s+{28'd0, pop_n}];
        n_end[k_s]   = q_end[k_s+{28'd0, pop_n}];
        n_tag[k_s]   = q_tag[k_s+{28'd0, pop_n}];
        n_idx[k_s]   = q_idx[k_s+{28'd0, pop_n}];
        n_start[k_s] = q_start[k_s+{28'd0, pop_n}];
        n_a2r[k_s]   = q_a2[k_s+{28'd0, pop_n}];
        n_last[k_s]  = q_lastn[k_s+{28'd0, pop_n}];
      end else begin
        n_v[k_s]     = 1'b0;
        n_gates[k_s] = {NC{1'b0}};
        n_op[k_s]    = 2'd0;
        n_end[k_s]   = 30'd0;
        n_last[k_s]  = 1'b0;
        n_tag[k_s]   = 1'b0;
        n_idx[k_s]   = 8'd0;
        n_start[k_s] = 30'd0;
        n_a2r[k_s]   = 1'b0;
      end
      n_a2[k_s] = n_a2r[k_s] && !at_b;
    end
    // A flush of the next cycle keeps only the current cycle's entries (a prefix).
    for (k_s = 0; k_s < D; k_s = k_s + 1) begin
      if (flush_all || (drop_next && ((n_tag[k_s] != cur_tag) || n_a2r[k_s])) ||
          (trunc_ok && (n_tag[k_s] == cur_tag) && !n_a2r[k_s] &&
          ({2'b00, n_start[k_s]} >= clen_q))) begin
        n_v[k_s] = 1'b0;
      end
    end
    n_cnt = 4'd0;
    for (k_s = 0; k_s < D; k_s = k_s + 1) begin
      n_cnt = n_cnt + {3'd0, n_v[k_s]};
    end
    // Push the arrival's entries behind the kept ones, in entry order (the issue rule leaves
    // room for both).
    n_pos1 = n_cnt + {3'd0, push0};
    for (k_s = 0; k_s < D; k_s = k_s + 1) begin
      if (push0 && ({28'd0, n_cnt} == k_s)) begin
        n_v[k_s]     = 1'b1;
        n_gates[k_s] = f2_e0[VG_TSEL_ENT_GATES_LSB+:NC];
        n_op[k_s]    = f2_e0[VG_TSEL_ENT_OP_LSB+:2];
        n_end[k_s]   = f2_end0;
        n_last[k_s]  = f2_last0 || f2_nend0;
        n_tag[k_s]   = f2_tag;
        n_idx[k_s]   = f2_idx;
        n_start[k_s] = f2_start0;
        n_a2[k_s]    = f2_a2 && !at_b;
      end
      if (push1 && ({28'd0, n_pos1} == k_s)) begin
        n_v[k_s]     = 1'b1;
        n_gates[k_s] = f2_e1[VG_TSEL_ENT_GATES_LSB+:NC];
        n_op[k_s]    = f2_e1[VG_TSEL_ENT_OP_LSB+:2];
        n_end[k_s]   = f2_end1;
        n_last[k_s]  = f2_last1 || f2_nend1;
        n_tag[k_s]   = f2_tag;
        n_idx[k_s]   = f2_idx1;
        n_start[k_s] = f2_start1;
        n_a2[k_s]    = f2_a2 && !at_b;
      end
    end
    n_cnt = n_pos1 + {3'd0, push1};
  end

  integer k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_v     <= {D{1'b0}};
      q_a2    <= {D{1'b0}};
      q_cnt_q <= 4'd0;
    end else begin
      q_v     <= n_v;
      q_a2    <= n_a2 & n_v;
      q_cnt_q <= n_cnt;
    end
  end

  always @(posedge clk) begin
    for (k_q = 0; k_q < D; k_q = k_q + 1) begin
      q_gates[k_q] <= n_gates[k_q];
      q_op[k_q]    <= n_op[k_q];
      q_end[k_q]   <= n_end[k_q];
      q_last[k_q]  <= n_last[k_q];
      q_tag[k_q]   <= n_tag[k_q];
      q_idx[k_q]   <= n_idx[k_q];
      q_start[k_q] <= n_start[k_q];
    end
  end

  // Epochs. The next cycle's tag: a flush of the next cycle, the move past a next cycle that
  // the switch ends. The current tag: a boundary (the old cycle; not while the prefetch fetches
  // the cycle after the next, whose reads carry that tag), a cut of the current cycle, a flush
  // of the next cycle while the prefetch is beyond it. Both: a full flush.
  wire bump_nxt = flush_all || drop_next || ncut_move;
  wire bump_cur = flush_all || (at_b && !g_a2_q) || cut_move || (drop_next && g_a2_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_q[0] <= 2'd0;
      ep_q[1] <= 2'd0;
    end else begin
      if (cur_tag ? bump_nxt : bump_cur) begin
        ep_q[0] <= ep_q[0] + 2'd1;
      end
      if (cur_tag ? bump_cur : bump_nxt) begin
        ep_q[1] <= ep_q[1] + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Prefetch position
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_tag_q  <= 1'b1;
      g_idx_q  <= 9'd0;
      g_done_q <= 1'b0;
      g_a2_q   <= 1'b0;
    end else if (flush_all) begin
      // Not running: the first start flips the tag to the one fetched here.
      g_tag_q  <= !cur_tag;
      g_idx_q  <= 9'd0;
      g_done_q <= 1'b0;
      g_a2_q   <= 1'b0;
    end else if (at_b) begin
      g_a2_q <= 1'b0;
      if (g_a2_q) begin
        // The cycle after the next becomes the next one: go on fetching it.
        if (g_issue) begin
          g_idx_q  <= g_idx_nx;
          g_done_q <= g_is_last;
        end
      end else if (g_tag_q == cur_tag) begin
        // The prefetch had not reached the new cycle (late): fetch it from its start.
        g_tag_q  <= new_tag;
        g_idx_q  <= 9'd0;
        g_done_q <= 1'b0;
      end else if (g_done_q) begin
        g_tag_q  <= cur_tag;
        g_idx_q  <= 9'd0;
        g_done_q <= 1'b0;
      end else if (g_issue) begin
        g_idx_q  <= g_idx_nx;
        g_done_q <= g_is_last;
      end
    end else if (drop_next && ((g_tag_q != cur_tag) || g_a2_q)) begin
      g_tag_q  <= !cur_tag;
      g_idx_q  <= 9'd0;
      g_done_q <= 1'b0;
      g_a2_q   <= 1'b0;
    end else if (ncut_move || ndone_move) begin
      // The rest of the next cycle, which the switch ends, is not fetched; the cycle after it
      // is the new list's first (no read issues in this cycle for it: its epoch moves or its
      // position is done).
      g_tag_q  <= cur_tag;
      g_idx_q  <= 9'd0;
      g_done_q <= 1'b0;
      g_a2_q   <= 1'b1;
    end else if (cut_move && (g_tag_q == cur_tag) && !g_a2_q) begin
      // The rest of the current (truncated) cycle is not fetched. An issue of this cycle was
      // the next cycle's first entry when the prefetch moved there (g_flip); any other read
      // of the current cycle is dropped by its epoch.
      g_tag_q  <= !cur_tag;
      g_idx_q  <= (g_flip && g_issue) ? g_idx_nx : 9'd0;
      g_done_q <= g_flip && g_issue && g_is_last;
    end else if (g_flip) begin
      g_tag_q  <= !g_tag_q;
      g_idx_q  <= g_issue ? g_idx_nx : 9'd0;
      g_done_q <= g_issue && g_is_last;
    end else if (g_issue) begin
      g_idx_q  <= g_idx_nx;
      g_done_q <= g_is_last;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hold request
  // ---------------------------------------------------------------------------------------
  // The segment at the head of the queue starts at cur's end, or at the next cycle start when
  // cur is the last segment or the head belongs to the next cycle.
  wire head_at_b = cur_last || !h0 || !cur_v;
  wire [31:0] e_hold = {1'b0, e_use} + {16'd0, hold_adv};
  wire [31:0] e_rel = {1'b0, e_use} + {16'd0, rel_adv};
  wire        near_hold = head_at_b ? (tb_ok && (tb_use <= {15'd0, hold_adv})) :
      (e_hold >= {2'b00, cur_end});
  wire near_rel = head_at_b ? (tb_ok && (tb_use <= {15'd0, rel_adv})) : (e_rel >= {2'b00, cur_end});
  // A head segment of the current cycle that starts at or after the next cycle start is cut
  // by the boundary (a truncated cycle) and never executes: no early change for it.
  wire [31:0] cyc_len = {1'b0, e_use} + {1'b0, tb_use};
  wire head_runs = head_at_b || !tb_ok || (cyc_len > {2'b00, cur_end});
  wire early_hold = q_v[0] && head_runs && (q_op[0] == VG_TSEL_OP_HOLD) && near_hold;
  wire early_rel = q_v[0] && head_runs && (q_op[0] == VG_TSEL_OP_RELEASE) && near_rel;
  // A passed-over segment still acts: the hold follows the last hold or release among the
  // segments taken in the cycle (the loaded one, then q1, then q0).
  function is_hr;
    input [1:0] op;
    begin
      is_hr = (op == VG_TSEL_OP_HOLD) || (op == VG_TSEL_OP_RELEASE);
    end
  endfunction
  wire [1:0] ld_op_pos = q_op[ld_pos];
  wire [1:0] ld_op_m1 = q_op[ld_pos-3'd1];
  wire [1:0] ld_op_m2 = q_op[ld_pos-3'd2];
  wire [1:0] ld_op_skip = (skip2 && !is_hr(ld_op_m1)) ? ld_op_m2 : ld_op_m1;
  wire [1:0] ld_op = (skip1 && !is_hr(ld_op_pos)) ? ld_op_skip : ld_op_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_req <= 1'b0;
    end else if (!running || flush_all) begin
      hold_req <= 1'b0;
    end else if (ld_cur && (ld_op == VG_TSEL_OP_HOLD)) begin
      hold_req <= 1'b1;
    end else if (ld_cur && (ld_op == VG_TSEL_OP_RELEASE)) begin
      hold_req <= 1'b0;
    end else if (early_hold) begin
      hold_req <= 1'b1;
    end else if (early_rel) begin
      hold_req <= 1'b0;
    end
  end

  // Look-ahead outputs.
  genvar gl;
  generate
    for (gl = 0; gl < LA; gl = gl + 1) begin : g_la
      assign la_v[gl]             = q_v[gl];
      assign la_gates[gl*NC+:NC]  = q_gates[gl];
      assign la_end[gl*30+:30]    = q_end[gl];
      assign la_last[gl]          = q_last[gl];
      // A segment of the cycle after the next is shown as one of the next cycle (the look-ahead
      // ends before it, at the next cycle's last segment).
      assign la_tag[gl]           = q_tag[gl] ^ q_a2[gl];
      assign la_op[gl*2+:2]       = q_op[gl];
    end
  endgenerate

  wire unused_w = &{1'b0, cur_op, f2_e0, f2_e1, gen_addr};

endmodule
