// vg_txmm: TX MAC merge (IEEE 802.3 Clause 99 transmit side): txq's express and preemptable read
// contexts, the framer's MAC control frames and the verify/respond generator into one mPacket
// word stream to the framer. Function: two-entry lane buffers (ready = !full). At an mPacket
// boundary, in order: a MAC control frame, the end of a frame suspended at a link failure (one
// SMD-C word with err; txmm_pre_abort then has the context discard the rest, unless its eof
// word is in the lane), a verify or respond mPacket (none suspended; no express frame ready,
// or waited VG_TXMM_VR_WAIT cycles), an express frame, the resume of a suspended preemptable
// frame, a new preemptable frame. A word moves only if it is its frame's last, a cut, or its
// successor is there; else the mPacket ends with err (underrun, txmm_X_drop). While preemption
// is active a preemptable word ends its fragment (cut) when an express or MAC control frame is
// ready or a hold is in effect and the Clause 99 size rules allow; the frame resumes with
// SMD-C. A paused class's frame start is never loaded: the lane is discarded and txmm_X_ret has
// the context return its frames not started. A link failure restarts the verify state machine.
// Latency: two cycles from txq_X_valid to txmm_valid; one word per cycle per mPacket; a cut is
// decided in the cycle the express frame becomes ready.
// Handshakes: lane streams valid/ready in, txmm valid/ready out (valid and word stable until
// taken; txmm_pre_ready also low from a link-failure end decision to its txmm_pre_abort); done,
// drop, abort, start, ret, irq and statistics outputs are one-cycle registered pulses.
// Power: readies, txmm_valid, irq events and the register ack are ANDed with pwr_run_txmm;
// txmm_idle (registered) is 1 when no word, request, timer, event or access is pending.
module vg_txmm #(
  parameter integer NUM_CLASSES = 8
) (
  // Clock and resets
  input  wire                   clk_core,
  input  wire                   dp_rst_core_n,
  input  wire                   rst_core_n,
  // Power: the clock has an edge at the end of this cycle; idle flag (registered)
  input  wire                   pwr_run_txmm,
  output wire                   txmm_idle,
  // Express read context from txq
  input  wire                   txq_exp_valid,
  output wire                   txmm_exp_ready,
  input  wire [           63:0] txq_exp_data,
  input  wire [            3:0] txq_exp_nbytes,
  input  wire                   txq_exp_sof,
  input  wire                   txq_exp_eof,
  input  wire                   txq_exp_err,
  input  wire [            2:0] txq_exp_class,
  input  wire [            1:0] txq_exp_tscmd,
  input  wire [            7:0] txq_exp_tsid,
  input  wire [           13:0] txq_exp_len,
  output reg                    txmm_exp_drop,
  output reg                    txmm_exp_start,
  output reg                    txmm_exp_ret,
  // Preemptable read context from txq
  input  wire                   txq_pre_valid,
  output wire                   txmm_pre_ready,
  input  wire [           63:0] txq_pre_data,
  input  wire [            3:0] txq_pre_nbytes,
  input  wire                   txq_pre_sof,
  input  wire                   txq_pre_eof,
  input  wire                   txq_pre_err,
  input  wire [            2:0] txq_pre_class,
  input  wire [            1:0] txq_pre_tscmd,
  input  wire [            7:0] txq_pre_tsid,
  input  wire [           13:0] txq_pre_len,
  output reg                    txmm_pre_drop,
  // Link-failure end of the suspended frame: the context discards its rest (one cycle)
  output reg                    txmm_pre_abort,
  output reg                    txmm_pre_start,
  output reg                    txmm_pre_ret,
  // MAC control frame source from txfr
  input  wire                   txfr_fc_valid,
  output wire                   txmm_fc_ready,
  input  wire [           63:0] txfr_fc_data,
  input  wire [            3:0] txfr_fc_nbytes,
  input  wire                   txfr_fc_sof,
  input  wire                   txfr_fc_eof,
  // MAC merge control
  input  wire [NUM_CLASSES-1:0] tsel_pmac_map,
  input  wire                   tsel_hold_req,
  input  wire                   rxm_verify_rx,
  input  wire                   rxm_respond_rx,
  input  wire [NUM_CLASSES-1:0] rxm_pause,
  // Link status (pwr level) and its change held until the merge's edge (one cycle here)
  input  wire                   pwr_link_ok,
  input  wire                   pwr_mm_link_chg,
  output reg                    txmm_preempt_active,
  output reg                    txmm_hold_active,
  // TXMM_CTRL.MERGE_EN and TXMM_CTRL.HOLD (register levels, held while the gate is closed):
  // power wake terms
  output wire                   txmm_merge_en,
  output wire                   txmm_cfg_hold,
  output reg                    txmm_exp_done,
  output reg                    txmm_pre_done,
  output wire [            1:0] txmm_irq_ev,
  // Statistics event record
  output reg                    txmm_st_valid,
  output wire [           13:0] txmm_st_len,
  output reg  [            2:0] txmm_st_class,
  output reg  [           15:0] txmm_st_flags,
  output wire [            7:0] txmm_st_vec,
  // mPacket stream to txfr
  output wire                   txmm_valid,
  input  wire                   txfr_ready,
  output reg  [           63:0] txmm_data,
  output reg  [            3:0] txmm_nbytes,
  output reg                    txmm_sop,
  output reg                    txmm_eop,
  output reg  [            7:0] txmm_smd,
  output reg                    txmm_cont,
  output reg  [            7:0] txmm_fcnt,
  output reg                    txmm_pmac,
  output reg                    txmm_final,
  output reg                    txmm_err,
  output reg                    txmm_fc,
  output reg  [            1:0] txmm_tscmd,
  output reg  [            7:0] txmm_tsid,
  output reg  [            2:0] txmm_class,
  // Core register bus
  input  wire                   rb_req_txmm,
  input  wire                   rb_wr,
  input  wire [           11:0] rb_addr,
  input  wire [           31:0] rb_wdata,
  input  wire                   rb_lock,
  output wire                   txmm_rb_ack,
  output wire [           31:0] txmm_rb_rdata,
  output wire                   txmm_rb_err
);
  `include "vg_mac.vh"
  `include "vg_regmap.vh"
  `include "vg_tx_impl.vh"
  `include "vg_sideband.vh"

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_num_classes u_param_error ();
    end
  endgenerate

  localparam [1:0] L_EXP = VG_TXMM_LANE_EXP;
  localparam [1:0] L_PRE = VG_TXMM_LANE_PRE;
  localparam [1:0] L_FC = VG_TXMM_LANE_FC;
  localparam [1:0] L_VR = VG_TXMM_LANE_VR;
  // Lane word: {data, nbytes, sof, eof, err, class, tscmd, tsid, len}.
  localparam integer LW = 64 + 4 + 1 + 1 + 1 + 3 + 2 + 8 + 14;
  localparam [13:0] LEN_UNKNOWN = 14'h3fff;

  // ---------------------------------------------------------------------------------------
  // Register window and verify state machine
  // ---------------------------------------------------------------------------------------
  wire        cfg_merge_en;
  wire        cfg_verify_dis;
  wire        cfg_hold;
  wire [ 1:0] cfg_afs;
  wire [ 7:0] cfg_vtime;
  wire [ 2:0] cfg_vlimit;
  wire [19:0] cfg_ms_cycles;
  wire [14:0] status;
  wire        vr_req;
  wire        vr_resp;
  wire        vr_start;
  wire [ 2:0] vst;
  wire [ 2:0] vcnt;
  wire        ev_vok;
  wire        ev_vfail;
  wire        ev_frag;
  wire        ev_hold;
  wire        ev_vtx;
  wire        ev_rtx;
  wire        vr_quiet;
  wire        rb_ack_w;
  wire        ev_abort;
  // Link failure: the link is down, it is in its first cycle up (the merge's copy of the level
  // is still low), or it changed since the merge's previous edge. pwr's link-event register
  // rises one edge after the level, so without the copy the first cycle up would restart
  // verification and the event in the next cycle would restart it again.
  reg         link_ok_d_q;
  wire        link_fail = !pwr_link_ok || !link_ok_d_q || pwr_mm_link_chg;

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      link_ok_d_q <= 1'b0;
    end else begin
      link_ok_d_q <= pwr_link_ok;
    end
  end

  vg_txmm_regs u_regs (
    .clk           (clk_core),
    .rst_n         (rst_core_n),
    .rb_req        (rb_req_txmm),
    .rb_wr         (rb_wr),
    .rb_addr       (rb_addr),
    .rb_wdata      (rb_wdata),
    .rb_ack        (rb_ack_w),
    .rb_rdata      (txmm_rb_rdata),
    .rb_err        (txmm_rb_err),
    .cfg_merge_en  (cfg_merge_en),
    .cfg_verify_dis(cfg_verify_dis),
    .cfg_hold      (cfg_hold),
    .cfg_afs       (cfg_afs),
    .cfg_vtime     (cfg_vtime),
    .cfg_vlimit    (cfg_vlimit),
    .cfg_ms_cycles (cfg_ms_cycles),
    .status        (status)
  );

  vg_txmm_verify u_verify (
    .clk           (clk_core),
    .rst_n         (dp_rst_core_n),
    .cfg_merge_en  (cfg_merge_en),
    .cfg_verify_dis(cfg_verify_dis),
    .cfg_vtime     (cfg_vtime),
    .cfg_vlimit    (cfg_vlimit),
    .cfg_ms_cycles (cfg_ms_cycles),
    .link_fail     (link_fail),
    .rxm_verify_rx (rxm_verify_rx),
    .rxm_respond_rx(rxm_respond_rx),
    .vr_req        (vr_req),
    .vr_resp       (vr_resp),
    .vr_start      (vr_start),
    .vr_start_resp (vr_resp),
    .vst           (vst),
    .vcnt          (vcnt),
    .ev_ok         (ev_vok),
    .ev_fail       (ev_vfail),
    .quiet         (vr_quiet)
  );

  assign txmm_irq_ev = {ev_vfail, ev_vok} & {2{pwr_run_txmm}};

  // ---------------------------------------------------------------------------------------
  // Lane buffers: express, preemptable, MAC control (index = lane code)
  // ---------------------------------------------------------------------------------------
  wire [   2:0] in_valid = {txfr_fc_valid, txq_pre_valid, txq_exp_valid};
  wire [LW-1:0] in_word                                                  [0:2];
  wire [LW-1:0] head                                                     [0:2];
  wire [   2:0] full;
  wire [   2:0] empty;
  wire [   2:0] pop;
  // The preemptable lane takes no word while a link-failure end is pending ("Link failure").
  wire          pre_hold;
  wire [   2:0] push = in_valid & ~full & {1'b1, !pre_hold, 1'b1};

  assign in_word[L_EXP] = {txq_exp_data, txq_exp_nbytes, txq_exp_sof, txq_exp_eof, txq_exp_err,
                           txq_exp_class, txq_exp_tscmd, txq_exp_tsid, txq_exp_len};
  assign in_word[L_PRE] = {txq_pre_data, txq_pre_nbytes, txq_pre_sof, txq_pre_eof, txq_pre_err,
                           txq_pre_class, txq_pre_tscmd, txq_pre_tsid, txq_pre_len};
  assign in_word[L_FC] = {txfr_fc_data, txfr_fc_nbytes, txfr_fc_sof, txfr_fc_eof, 1'b0, 3'd0,
                          VG_TSCMD_NONE, 8'd0, 14'd0};
  // A closed merge shows not-ready: no word is pushed on an edge the merge does not see.
  assign txmm_exp_ready = !full[L_EXP] && pwr_run_txmm;
  assign txmm_pre_ready = !full[L_PRE] && !pre_hold && pwr_run_txmm;
  assign txmm_fc_ready = !full[L_FC] && pwr_run_txmm;

  wire [63:0] h_data   [0:2];
  wire [ 3:0] h_nbytes [0:2];
  wire [ 2:0] h_sof;
  wire [ 2:0] h_eof;
  wire [ 2:0] h_err;
  wire [ 2:0] h_class  [0:2];
  wire [ 1:0] h_tscmd  [0:2];
  wire [ 7:0] h_tsid   [0:2];
  wire [13:0] h_len    [0:2];
  wire [ 2:0] has_succ;
  wire [ 2:0] movable;
  wire [ 2:0] start_ok;

  genvar x;
  generate
    for (x = 0; x < 3; x = x + 1) begin : g_lane
      wire [1:0] unused_level;

      vg_sync_fifo #(
        .W    (LW),
        .DEPTH(2)
      ) u_buf (
        .clk    (clk_core),
        .rst_n  (dp_rst_core_n),
        .wr_en  (push[x]),
        .wr_data(in_word[x]),
        .full   (full[x]),
        .rd_en  (pop[x]),
        .rd_data(head[x]),
        .empty  (empty[x]),
        .level  (unused_level)
      );
      assign {h_data[x], h_nbytes[x], h_sof[x], h_eof[x], h_err[x], h_class[x], h_tscmd[x],
              h_tsid[x], h_len[x]} = head[x];
      // Successor: a second word stored, or the head alone and a push in this cycle.
      assign has_succ[x] = full[x] || (!empty[x] && push[x]);
      assign movable[x]  = !empty[x] && (h_eof[x] || has_succ[x]);
      assign start_ok[x] = movable[x] && h_sof[x];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Merge state
  // ---------------------------------------------------------------------------------------
  reg         out_v_q;  // the output register holds a word (txmm_valid before the run mask)
  reg         in_mpkt_q;  // an mPacket is in progress (its last word not yet loaded)
  reg  [ 1:0] lane_q;  // lane of that mPacket
  reg  [ 1:0] fcnt_q;  // frame count of the next SMD-S
  reg         susp_q;  // a preemptable frame is suspended (cut, not resumed)
  reg  [ 1:0] pfc_q;  // frame count of the preemptable frame in progress or suspended
  reg  [ 1:0] fragc_q;  // frag_count of its next continuation
  reg         cuttable_q;  // it started with SMD-S and a known length
  reg         cut_ok_q;  // the next preemptable word may end the fragment (size rules)
  reg  [ 5:0] fragw_q;  // words of the current fragment loaded (saturating)
  reg  [13:0] rem_q;  // octets of the frame not yet loaded
  reg  [ 2:0] vr_idx_q;  // word index of the verify/respond mPacket
  reg         abort_q;  // the suspended frame is to be ended (link failure)
  reg  [ 1:0] pre_neof_q;  // eof words in the preemptable lane (0 to 2)

  wire        out_free = !out_v_q || txfr_ready;
  wire        bnd = out_free && !in_mpkt_q;
  wire        in_pre = in_mpkt_q && (lane_q == L_PRE);

  // Ready terms (the Clause 99 cut trigger) and the hold.
  wire        exp_rdy_w;
  wire        fc_rdy = txfr_fc_valid || (!empty[L_FC] && h_sof[L_FC]);
  assign txmm_merge_en = cfg_merge_en;
  // The hold request is tsel_hold_req || TXMM_CTRL.HOLD: pwr compares it with txmm_hold_active.
  assign txmm_cfg_hold = cfg_hold;
  wire       hold_eff = txmm_preempt_active && (tsel_hold_req || cfg_hold);

  // Pause at the frame start: the class of a lane head (or of the express word presented) is
  // looked up in the pause vector; a class at or above NUM_CLASSES is never paused.
  reg  [7:0] pause8;

  always @* begin : p_pause8
    integer c;
    pause8 = 8'd0;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      pause8[c] = rxm_pause[c];
    end
  end

  wire exp_pz = pause8[h_class[L_EXP]];
  wire pre_pz = pause8[h_class[L_PRE]];
  wire in_pz = pause8[txq_exp_class];
  // Lane discard after a return: the head is popped every cycle until the lane is empty and
  // nothing is pushed (the context stops presenting in the cycle of txmm_X_ret).
  reg [1:0] rdisc_q;  // [0] express lane, [1] preemptable lane
  wire       ret_exp = !empty[L_EXP] && h_sof[L_EXP] && exp_pz && !rdisc_q[0] &&
                       !(in_mpkt_q && lane_q == L_EXP);
  wire ret_pre = !empty[L_PRE] && h_sof[L_PRE] && pre_pz && !rdisc_q[1] && !in_pre && !susp_q;

  // An express frame of a paused class is not ready: it neither cuts nor holds back a resume.
  assign exp_rdy_w = (txq_exp_valid && !in_pz) ||
      (!empty[L_EXP] && h_sof[L_EXP] && !exp_pz && !rdisc_q[0]);
  wire exp_rdy = exp_rdy_w;

  // From the cycle after the link-failure end is decided (abort_q) to the cycle of
  // txmm_pre_abort the preemptable lane takes no word: no word of the ended frame enters after
  // the decision, and the context never transfers the frame's eof word in the pulse's cycle.
  // An empty lane still takes one word (a context that ran dry at the cut would otherwise leave
  // the end waiting for ever); it is counted in pre_neof_q if it is the eof word.
  assign pre_hold = (abort_q && !empty[L_PRE]) || txmm_pre_abort;

  // Boundary selection, in priority order.
  wire can_fc = start_ok[L_FC];
  wire can_abt = susp_q && abort_q && !empty[L_PRE];
  // Verify and respond wait for a boundary with no express frame ready, at most VG_TXMM_VR_WAIT
  // cycles (then they go ahead of it).
  reg [11:0] vrw_q;
  wire vr_force = vrw_q == VG_TXMM_VR_WAIT;
  wire can_vr = vr_req && !susp_q && (!exp_rdy || vr_force);
  wire can_exp = start_ok[L_EXP] && !exp_pz && !rdisc_q[0];
  // No resume in a cycle of link failure: the frame is ended instead (abort_q is set in that
  // cycle). A resume there would leave abort_q set with the frame in progress and its lane
  // closed (pre_hold).
  wire can_res = susp_q && !link_fail && movable[L_PRE] && !exp_rdy && !fc_rdy && !hold_eff;
  wire       can_pre = !susp_q && start_ok[L_PRE] && !exp_rdy && !fc_rdy && !hold_eff &&
                       !pre_pz && !rdisc_q[1];

  wire start_fc = bnd && can_fc;
  wire start_abt = bnd && !can_fc && can_abt;
  wire start_vr = bnd && !can_fc && !can_abt && can_vr;
  wire start_exp = bnd && !can_fc && !can_abt && !can_vr && can_exp;
  wire start_res = bnd && !can_fc && !can_abt && !can_vr && !can_exp && can_res;
  wire start_pre = bnd && !can_fc && !can_abt && !can_vr && !can_exp && !can_res && can_pre;
  wire start_cont = start_res || start_abt;
  wire sop_d = start_fc || start_abt || start_vr || start_exp || start_res || start_pre;

  // Inside an mPacket the lane head exists by the successor rule; the generator always has one.
  wire cont_avail = (lane_q == L_VR) || !empty[lane_q];
  wire cont_word = out_free && in_mpkt_q && cont_avail;
  wire load = sop_d || cont_word;

  reg [1:0] sel;
  always @* begin
    sel = lane_q;
    if (start_fc) begin
      sel = L_FC;
    end else if (start_vr) begin
      sel = L_VR;
    end else if (start_exp) begin
      sel = L_EXP;
    end else if (start_abt || start_res || start_pre) begin
      sel = L_PRE;
    end
  end

  wire sel_vr = sel == L_VR;
  wire sel_pre = sel == L_PRE;
  wire sel_exp = sel == L_EXP;
  wire [1:0] fsel = sel_vr ? L_EXP : sel;  // lane buffer index (VR reads no buffer)

  // Cut: a continuing preemptable word ends its fragment.
  wire cut_now = cont_word && in_pre && cuttable_q && cut_ok_q && txmm_preempt_active &&
                 (exp_rdy || fc_rdy || hold_eff) && !h_eof[L_PRE];
  wire vr_last = vr_idx_q == VG_TXMM_VR_LAST_W;
  wire underrun = load && !sel_vr && !h_eof[fsel] && !has_succ[fsel] && !cut_now && !start_abt;
  wire word_last = sel_vr ? vr_last : (h_eof[fsel] || underrun || cut_now || start_abt);
  wire frame_end = load && !sel_vr && (h_eof[fsel] || underrun);

  // Heads that are not frame starts outside their mPacket (rest of a frame ended by underrun or
  // by a link failure) are discarded; the suspended preemptable frame's words are kept.
  wire [2:0] stale;
  assign stale[L_EXP] = !empty[L_EXP] && !h_sof[L_EXP] && !(in_mpkt_q && lane_q == L_EXP);
  assign stale[L_PRE] = !empty[L_PRE] && !h_sof[L_PRE] && !in_pre && !susp_q;
  assign stale[L_FC]  = !empty[L_FC] && !h_sof[L_FC] && !(in_mpkt_q && lane_q == L_FC);

  assign pop[L_EXP] = (load && sel == L_EXP) || stale[L_EXP] || ret_exp ||
                      (rdisc_q[0] && !empty[L_EXP]);
  assign pop[L_PRE] = (load && sel == L_PRE) || stale[L_PRE] || ret_pre ||
                      (rdisc_q[1] && !empty[L_PRE]);
  assign pop[L_FC]  = (load && sel == L_FC) || stale[L_FC];
  assign vr_start   = start_vr;

  // ---------------------------------------------------------------------------------------
  // SMD and frag_count of a new mPacket
  // ---------------------------------------------------------------------------------------
  reg [7:0] smd_d;
  reg [7:0] smd_s;
  reg [7:0] smd_c;
  reg [7:0] fcnt_oct;

  always @* begin
    case (fcnt_q)
      2'd0:    smd_s = VG_SMD_S0;
      2'd1:    smd_s = VG_SMD_S1;
      2'd2:    smd_s = VG_SMD_S2;
      default: smd_s = VG_SMD_S3;
    endcase
    case (pfc_q)
      2'd0:    smd_c = VG_SMD_C0;
      2'd1:    smd_c = VG_SMD_C1;
      2'd2:    smd_c = VG_SMD_C2;
      default: smd_c = VG_SMD_C3;
    endcase
    case (fragc_q)
      2'd0:    fcnt_oct = VG_FRAG_CNT0;
      2'd1:    fcnt_oct = VG_FRAG_CNT1;
      2'd2:    fcnt_oct = VG_FRAG_CNT2;
      default: fcnt_oct = VG_FRAG_CNT3;
    endcase
  end

  always @* begin
    smd_d = VG_SMD_E;
    if (start_vr) begin
      smd_d = vr_resp ? VG_SMD_R : VG_SMD_V;
    end else if (start_cont) begin
      smd_d = smd_c;
    end else if (start_pre && cfg_merge_en) begin
      smd_d = smd_s;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Preemptable frame state: frame count, fragment count, size rules
  // ---------------------------------------------------------------------------------------
  wire pre_load = load && sel_pre;
  wire [13:0] rem_cur = start_pre ? h_len[L_PRE] : rem_q;
  wire [ 5:0] fragw_next = (start_pre || start_cont) ? 6'd1 :
      ((fragw_q == VG_TXMM_FRAGW_MAX) ? fragw_q : fragw_q + 6'd1);
  // The next word ends a fragment of 8 x (1 + addFragSize) words: fragw_next >= 8 x afs + 7.
  wire [5:0] minw_m1 = {1'b0, cfg_afs, 3'b111};
  wire cut_ok_next = (fragw_next >= minw_m1) && (rem_cur >= VG_TXMM_REM_AHEAD);

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      fcnt_q     <= 2'd0;
      susp_q     <= 1'b0;
      abort_q    <= 1'b0;
      pfc_q      <= 2'd0;
      fragc_q    <= 2'd0;
      cuttable_q <= 1'b0;
      cut_ok_q   <= 1'b0;
      fragw_q    <= 6'd0;
    end else begin
      if (start_pre && cfg_merge_en) begin
        fcnt_q <= fcnt_q + 2'd1;
      end
      if (start_pre) begin
        pfc_q      <= fcnt_q;
        fragc_q    <= 2'd0;
        cuttable_q <= cfg_merge_en && (h_len[L_PRE] != LEN_UNKNOWN);
      end else if (start_cont) begin
        fragc_q <= fragc_q + 2'd1;
      end
      if (cut_now) begin
        susp_q <= 1'b1;
      end else if (start_cont) begin
        susp_q <= 1'b0;
      end
      // Link failure with a frame suspended (or being cut in this cycle): end it.
      if (start_abt) begin
        abort_q <= 1'b0;
      end else if ((susp_q || cut_now) && link_fail) begin
        abort_q <= 1'b1;
      end
      if (pre_load) begin
        cut_ok_q <= cut_ok_next;
        fragw_q  <= fragw_next;
      end
    end
  end

  always @(posedge clk_core) begin
    if (pre_load) begin
      rem_q <= rem_cur - 14'd8;
    end
  end

  // Eof words in the preemptable lane. At a link-failure end the head is the ended frame's word,
  // so an eof word in the lane is that frame's: its eof word has been taken from the context and
  // txmm_pre_abort is not sent. A frame of one word may put a second eof word behind it.
  wire [1:0] pre_neof_next = pre_neof_q + {1'b0, push[L_PRE] && txq_pre_eof} -
      {1'b0, pop[L_PRE] && h_eof[L_PRE]};

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      pre_neof_q <= 2'd0;
    end else begin
      pre_neof_q <= pre_neof_next;
    end
  end

  // Cycles a verify or respond request has waited (saturating), restarted by its start.
  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      vrw_q <= 12'd0;
    end else if (!vr_req || start_vr) begin
      vrw_q <= 12'd0;
    end else if (!vr_force) begin
      vrw_q <= vrw_q + 12'd1;
    end
  end

  // Verify/respond generator word index (the kind only matters for the SMD of the first word).
  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      vr_idx_q <= 3'd0;
    end else if (load && sel_vr) begin
      vr_idx_q <= vr_last ? 3'd0 : vr_idx_q + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------------------
  wire [63:0] data_d = sel_vr ? 64'd0 : h_data[fsel];
  wire [ 3:0] nbytes_d = sel_vr ? (vr_last ? VG_TXMM_VR_LAST_NB : 4'd8) : h_nbytes[fsel];
  wire        fld_zero = sel_vr || (sel == L_FC);
  wire        err_d = !sel_vr && ((h_eof[fsel] && h_err[fsel]) || underrun || start_abt);

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      out_v_q <= 1'b0;
    end else if (out_free) begin
      out_v_q <= load;
    end
  end

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      in_mpkt_q <= 1'b0;
      lane_q    <= L_EXP;
    end else if (load) begin
      in_mpkt_q <= !word_last;
      lane_q    <= sel;
    end
  end

  // Word flags (control, reset) and the word and its fields (datapath).
  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      txmm_sop   <= 1'b0;
      txmm_eop   <= 1'b0;
      txmm_err   <= 1'b0;
      txmm_pmac  <= 1'b0;
      txmm_final <= 1'b1;
      txmm_cont  <= 1'b0;
      txmm_fc    <= 1'b0;
    end else if (load) begin
      txmm_sop   <= sop_d;
      txmm_eop   <= word_last;
      txmm_err   <= err_d;
      txmm_pmac  <= sel_pre;
      txmm_final <= !cut_now && !sel_vr;
      txmm_cont  <= start_cont;
      txmm_fc    <= sel == L_FC;
    end
  end

  always @(posedge clk_core) begin
    if (load) begin
      txmm_data   <= data_d;
      txmm_nbytes <= nbytes_d;
      txmm_tscmd  <= fld_zero ? VG_TSCMD_NONE : h_tscmd[fsel];
      txmm_tsid   <= fld_zero ? 8'd0 : h_tsid[fsel];
      txmm_class  <= fld_zero ? 3'd0 : h_class[fsel];
    end
    if (load && sop_d) begin
      txmm_smd  <= smd_d;
      txmm_fcnt <= fcnt_oct;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drop, abort, done, preemption and hold status
  // ---------------------------------------------------------------------------------------
  wire pre_busy = in_pre || (out_v_q && txmm_pmac);
  wire exp_busy = (in_mpkt_q && lane_q != L_PRE) || (out_v_q && !txmm_pmac);
  wire hold_act_d = hold_eff && !pre_busy;
  wire preempt_d = cfg_merge_en && (vst == VG_TXMM_VST_SUCCEEDED || vst == VG_TXMM_VST_DISABLED);

  // A discard ends when the lane is empty and no word is pushed in that cycle.
  wire [1:0] rdisc_end = {empty[L_PRE] && !in_valid[L_PRE], empty[L_EXP] && !in_valid[L_EXP]};

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      rdisc_q        <= 2'b00;
      txmm_exp_start <= 1'b0;
      txmm_pre_start <= 1'b0;
      txmm_exp_ret   <= 1'b0;
      txmm_pre_ret   <= 1'b0;
    end else begin
      rdisc_q        <= {ret_pre, ret_exp} | (rdisc_q & ~rdisc_end);
      txmm_exp_start <= start_exp;
      txmm_pre_start <= start_pre;
      txmm_exp_ret   <= ret_exp;
      txmm_pre_ret   <= ret_pre;
    end
  end

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      txmm_exp_drop       <= 1'b0;
      txmm_pre_drop       <= 1'b0;
      txmm_pre_abort      <= 1'b0;
      txmm_exp_done       <= 1'b0;
      txmm_pre_done       <= 1'b0;
      txmm_preempt_active <= 1'b0;
      txmm_hold_active    <= 1'b0;
    end else begin
      txmm_exp_drop       <= underrun && sel_exp;
      txmm_pre_drop       <= underrun && sel_pre;
      txmm_pre_abort      <= start_abt && (pre_neof_q == 2'd0);
      txmm_exp_done       <= frame_end && sel_exp;
      // A link-failure end finishes the frame with its aborting word.
      txmm_pre_done       <= (frame_end && sel_pre) || start_abt;
      txmm_preempt_active <= preempt_d;
      txmm_hold_active    <= hold_act_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Statistics event record and counter events
  // ---------------------------------------------------------------------------------------
  assign ev_frag  = load && start_cont;
  assign ev_abort = start_abt;
  assign ev_hold = hold_act_d && !txmm_hold_active;
  assign ev_vtx  = start_vr && !vr_resp;
  assign ev_rtx  = start_vr && vr_resp;

  reg [15:0] st_flags_d;
  always @* begin
    st_flags_d                     = 16'd0;
    st_flags_d[VG_STM_FRAG_TX]     = ev_frag;
    st_flags_d[VG_STM_HOLD]        = ev_hold;
    st_flags_d[VG_STM_VERIFY_TX]   = ev_vtx;
    st_flags_d[VG_STM_RESPOND_TX]  = ev_rtx;
    st_flags_d[VG_STM_VERIFY_OK]   = ev_vok;
    st_flags_d[VG_STM_VERIFY_FAIL] = ev_vfail;
    st_flags_d[VG_STM_LINK_ABORT]  = ev_abort;
  end

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      txmm_st_valid <= 1'b0;
      txmm_st_flags <= 16'd0;
    end else begin
      txmm_st_valid <= |st_flags_d;
      txmm_st_flags <= st_flags_d;
    end
  end

  always @(posedge clk_core) begin
    if (|st_flags_d) begin
      txmm_st_class <= (ev_frag || ev_abort) ? h_class[L_PRE] : 3'd0;
    end
  end

  assign txmm_valid  = out_v_q && pwr_run_txmm;
  assign txmm_rb_ack = rb_ack_w && pwr_run_txmm;

  // ---------------------------------------------------------------------------------------
  // Idle flag (power page, "Clock gating"): lanes and output register empty, no mPacket in
  // progress or suspended, verify state machine quiet, no input presented, hold and
  // preemption status settled, no pulse or register access pending. The status levels are
  // then fixed points, so the state kept while the clock stops is the state it restarts with.
  // ---------------------------------------------------------------------------------------
  reg  idle_q;
  wire idle_next;

  assign idle_next = (&empty) && !out_v_q && !in_mpkt_q && !susp_q && vr_quiet &&
      !txq_exp_valid && !txq_pre_valid && !txfr_fc_valid &&
      !rxm_verify_rx && !rxm_respond_rx && !pwr_mm_link_chg && (link_ok_d_q == pwr_link_ok) &&
      !abort_q &&
      (hold_act_d == txmm_hold_active) && (preempt_d == txmm_preempt_active) &&
      !txmm_exp_drop && !txmm_pre_drop && !txmm_pre_abort &&
      !txmm_exp_done && !txmm_pre_done && !txmm_st_valid &&
      !txmm_exp_start && !txmm_pre_start && !txmm_exp_ret && !txmm_pre_ret && (rdisc_q == 2'b00) &&
      (vrw_q == 12'd0) &&
      !rb_req_txmm && !rb_ack_w;

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign txmm_idle   = idle_q;

  assign txmm_st_len = 14'd0;
  assign txmm_st_vec = 8'd0;

  // Status: [0] express mPacket, [1] preemptable mPacket in progress, [3:2] next SMD-S count,
  // [6:4] verify state, [7] preemption active, [8] hold active, [9] suspended, [11:10] next
  // frag_count, [14:12] verify attempts.
  assign status = {vcnt, fragc_q, susp_q, txmm_hold_active, txmm_preempt_active, vst, fcnt_q,
                   pre_busy, exp_busy};

  // Inputs without a use: the map (the read context names the MAC), the express frame length
  // (express frames are never cut), the control lane's unused fields, lock (no lockable
  // register in this window).
  wire unused_w = &{1'b0, tsel_pmac_map, txq_exp_len, h_len[L_EXP], h_len[L_FC], rb_lock,
                    h_err[L_FC], h_class[L_FC], h_tscmd[L_FC], h_tsid[L_FC]};

endmodule
