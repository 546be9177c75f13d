// vg_tsel: transmission selector. Grants one head frame at a time to each read context of txq.
//
// Function: every cycle, for all classes in parallel, a class is eligible when its queue is
// non-empty, it is not paused, its gate is open for its head frame (operational gate state of
// the 802.1Qbv gate control list and the guard band) and its credit-based shaper allows it. The
// eligible classes are split by the class-to-MAC map (TSEL_PMAC_MAP) and a parallel priority
// encoder per MAC picks the highest class (class NUM_CLASSES-1 first). Grant mask: the class
// held by a context whose grant or txq_X_busy is high is not eligible for either context, and
// a class with a frame granted to one context and not finished at the merge (txmm_X_done) is
// not eligible for the other, so frames of one class are never reordered by a map change.
// Latency: inputs to grant one edge (grant and class registered).
// Handshakes: tsel_X_grant is a one-cycle pulse, raised only for a non-empty queue, only while
// txq_X_busy is low, pwr_tx_en high and pwr_q_stop_tx low, never in the cycle after its own
// grant or after a return pulse txmm_X_ret; tsel_X_class holds the class until the next grant.
// Power: the gate control list (vg_tsel_gcl) runs on clk_core_aon, the rest on the gated
// clk_core; tsel_idle is registered there; the pulses to ungated or other-gate logic (grants,
// rb_ack) are ANDed with pwr_run_tsel.
// Parameters: NUM_CLASSES 2 to 8, GCL_ENTRIES 8 to 256 (power of two), NUM_CBS 1 to 4.
module vg_tsel #(
  parameter integer NUM_CLASSES = 8,
  parameter integer GCL_ENTRIES = 256,
  parameter integer NUM_CBS     = 4,
  parameter integer HAS_25G     = 1
) (
  // Clocks and resets: clk_core gated (selection, shapers, guard band, context FIFOs,
  // registers), clk_core_aon free-running (gate control list); rst_core_n resets the registers
  // and the bank roles of the list, dp_rst_core_n everything else
  input  wire                      clk_core,
  input  wire                      clk_core_aon,
  input  wire                      dp_rst_core_n,
  input  wire                      rst_core_n,
  // Power control from pwr: run level of clk_core, quiesce transmit stop
  input  wire                      pwr_run_tsel,
  input  wire                      pwr_q_stop_tx,
  // Queue state from txq
  input  wire [   NUM_CLASSES-1:0] txq_q_nonempty,
  input  wire [NUM_CLASSES*14-1:0] txq_q_head_len,
  input  wire                      txq_exp_busy,
  input  wire                      txq_pre_busy,
  // Flow control and global configuration
  input  wire [   NUM_CLASSES-1:0] rxm_pause,
  input  wire                      pwr_tx_en,
  input  wire                      pwr_speed_25g,
  input  wire [              13:0] pwr_max_len,
  // PTP time bus from tsu
  input  wire [              47:0] tsu_time_sec,
  input  wire [              29:0] tsu_time_ns,
  input  wire                      tsu_time_step,
  // Merge status and frame ends from txmm
  input  wire                      txmm_preempt_active,
  input  wire                      txmm_cfg_hold,
  input  wire                      txmm_exp_done,
  input  wire                      txmm_pre_done,
  // Return pulses from txmm: the context returns its frames that have not started
  input  wire                      txmm_exp_ret,
  input  wire                      txmm_pre_ret,
  // mPacket word stream, txmm to txfr (observed for the shapers)
  input  wire                      txmm_valid,
  input  wire                      txfr_ready,
  input  wire [               3:0] txmm_nbytes,
  input  wire                      txmm_sop,
  input  wire                      txmm_eop,
  input  wire [               7:0] txmm_smd,
  input  wire                      txmm_cont,
  input  wire                      txmm_final,
  input  wire                      txmm_pmac,
  input  wire                      txmm_fc,
  input  wire [               2:0] txmm_class,
  // Grants to txq (ANDed with pwr_run_tsel)
  output wire                      tsel_exp_grant,
  output reg  [               2:0] tsel_exp_class,
  output wire                      tsel_pre_grant,
  output reg  [               2:0] tsel_pre_class,
  // Class-to-MAC map to txq and txmm
  output wire [   NUM_CLASSES-1:0] tsel_pmac_map,
  // MAC merge control to txmm
  output wire                      tsel_hold_req,
  // Interrupt events to pwr: [0] schedule switched, [1] ConfigChangeError
  output wire [               1:0] tsel_irq_ev,
  // Power status to pwr: idle (registered on clk_core), wake (ungated part)
  output reg                       tsel_idle,
  output wire                      tsel_tx_wake,
  // Core register bus
  input  wire                      rb_req_tsel,
  input  wire                      rb_wr,
  input  wire [              11:0] rb_addr,
  input  wire [              31:0] rb_wdata,
  input  wire                      rb_lock,
  output wire                      tsel_rb_ack,
  output wire [              31:0] tsel_rb_rdata,
  output wire                      tsel_rb_err
);

  localparam integer NC = NUM_CLASSES;
  localparam integer AW = $clog2(GCL_ENTRIES);

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_num_classes u_param_error ();
    end
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (1 << AW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_tsel_gcl_entries u_param_error ();
    end
    if (NUM_CBS < 1 || NUM_CBS > 4 || NUM_CBS > NUM_CLASSES) begin : g_check_cbs
      vg_param_error_tsel_num_cbs u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------------------
  wire [        NC-1:0] pmac_map;
  wire                  gate_en;
  wire                  cfg_change;
  wire [        NC-1:0] admin_gates;
  wire [           8:0] admin_len;
  wire [          47:0] admin_base_sec;
  wire [          29:0] admin_base_ns;
  wire [          29:0] admin_cycle;
  wire [          29:0] admin_ext;
  wire [          15:0] hold_adv;
  wire [          15:0] rel_adv;
  wire [          15:0] gb_margin;
  wire [   NUM_CBS-1:0] cbs_en;
  wire [ NUM_CBS*3-1:0] cbs_class;
  wire [NUM_CBS*23-1:0] cbs_idle;
  wire [NUM_CBS*23-1:0] cbs_send;
  wire [NUM_CBS*23-1:0] cbs_hi;
  wire [NUM_CBS*23-1:0] cbs_lo;
  wire [           7:0] cbs_line_ovh;
  wire [NUM_CBS*32-1:0] cbs_credit;
  wire                  sw_req;
  wire                  sw_we;
  wire                  sw_phys;
  wire [        AW-1:0] sw_addr;
  wire [         127:0] sw_wdata;
  wire                  sw_done;
  wire [         127:0] sw_rdata;
  wire [        NC-1:0] elig;
  wire [        NC-1:0] gates_now;
  wire                  pending;
  wire                  cct_valid;
  wire                  running;
  wire                  oper_valid;
  wire [           7:0] cur_index;
  wire [           8:0] oper_len;
  wire [           8:0] oper_lenx;
  wire [          47:0] oper_base_sec;
  wire [          29:0] oper_base_ns;
  wire [          29:0] oper_cycle;
  wire [          29:0] oper_ext;
  wire [          47:0] cct_sec;
  wire [          29:0] cct_ns;
  wire [          31:0] cnt_err;
  wire [          31:0] cnt_late;
  wire                  clr_err;
  wire                  clr_late;
  wire                  rb_ack_w;
  wire                  oper_bank;
  wire                  regs_busy;

  vg_tsel_regs #(
    .NUM_CLASSES(NC),
    .GCL_ENTRIES(GCL_ENTRIES),
    .NUM_CBS    (NUM_CBS)
  ) u_regs (
    .clk             (clk_core),
    .rst_n           (rst_core_n),
    .rb_req          (rb_req_tsel),
    .rb_wr           (rb_wr),
    .rb_addr         (rb_addr),
    .rb_wdata        (rb_wdata),
    .rb_lock         (rb_lock),
    .rb_ack          (rb_ack_w),
    .rb_rdata        (tsel_rb_rdata),
    .rb_err          (tsel_rb_err),
    .pmac_map_q      (pmac_map),
    .gate_en_q       (gate_en),
    .cfg_change      (cfg_change),
    .admin_gates_q   (admin_gates),
    .admin_len_q     (admin_len),
    .admin_base_sec_q(admin_base_sec),
    .admin_base_ns_q (admin_base_ns),
    .admin_cycle_q   (admin_cycle),
    .admin_ext_q     (admin_ext),
    .hold_adv_q      (hold_adv),
    .rel_adv_q       (rel_adv),
    .gb_margin_q     (gb_margin),
    .cbs_en_q        (cbs_en),
    .cbs_class_q     (cbs_class),
    .cbs_idle_q      (cbs_idle),
    .cbs_send_q      (cbs_send),
    .cbs_hi_q        (cbs_hi),
    .cbs_lo_q        (cbs_lo),
    .cbs_line_ovh_q  (cbs_line_ovh),
    .oper_bank       (oper_bank),
    .sw_req          (sw_req),
    .sw_we           (sw_we),
    .sw_phys         (sw_phys),
    .sw_addr         (sw_addr),
    .sw_wdata        (sw_wdata),
    .sw_done         (sw_done),
    .sw_rdata        (sw_rdata),
    .busy            (regs_busy),
    .st_eligible     (elig),
    .st_nonempty     (txq_q_nonempty),
    .st_gates        (gates_now),
    .st_pending      (pending),
    .st_cct_valid    (cct_valid),
    .st_running      (running),
    .st_oper_valid   (oper_valid),
    .st_hold         (tsel_hold_req),
    .st_index        (cur_index),
    .st_oper_len     (oper_len),
    .st_oper_lenx    (oper_lenx),
    .st_oper_base_sec(oper_base_sec),
    .st_oper_base_ns (oper_base_ns),
    .st_oper_cycle   (oper_cycle),
    .st_oper_ext     (oper_ext),
    .st_cct_sec      (cct_sec),
    .st_cct_ns       (cct_ns),
    .st_credit       (cbs_credit),
    .cnt_err         (cnt_err),
    .cnt_late        (cnt_late),
    .clr_err         (clr_err),
    .clr_late        (clr_late)
  );

  // The answer pulse goes to the ungated bridge: one cycle only on a cycle with an edge.
  assign tsel_rb_ack   = rb_ack_w && pwr_run_tsel;
  assign tsel_pmac_map = pmac_map;

  // ---------------------------------------------------------------------------------------
  // Gate control list (ungated, clk_core_aon): banks, list config, cycle timer, list execute
  // ---------------------------------------------------------------------------------------
  wire [     30:0] e_use;
  wire [     30:0] tb_use;
  wire             tb_ok;
  wire             cur_v;
  wire [   NC-1:0] cur_gates;
  wire [     29:0] cur_end;
  wire             cur_last;
  wire             cur_tag;
  wire [      3:0] la_v;
  wire [ 4*NC-1:0] la_gates;
  wire [ 4*30-1:0] la_end;
  wire [      3:0] la_last;
  wire [      3:0] la_tag;
  wire [      7:0] la_op;
  wire [   NC-1:0] open_all;
  wire [NC*30-1:0] last_close;
  wire [NC*30-1:0] first_close;
  wire             no_hold;
  wire [     29:0] last_hold;
  wire [     29:0] first_hold;
  wire             run_gap;
  wire [   NC-1:0] cbs_credit_nz;  // from the shapers, below

  vg_tsel_gcl #(
    .NUM_CLASSES(NC),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_gcl (
    .clk           (clk_core_aon),
    .rst_n         (dp_rst_core_n),
    .reg_rst_n     (rst_core_n),
    .run           (pwr_run_tsel),
    .pwr_q_stop_tx (pwr_q_stop_tx),
    .txq_q_nonempty(txq_q_nonempty),
    .rxm_pause     (rxm_pause),
    .pwr_tx_en     (pwr_tx_en),
    .tsu_time_sec  (tsu_time_sec),
    .tsu_time_ns   (tsu_time_ns),
    .tsu_time_step (tsu_time_step),
    .gate_en       (gate_en),
    .cfg_change    (cfg_change),
    .admin_gates   (admin_gates),
    .admin_len     (admin_len),
    .admin_base_sec(admin_base_sec),
    .admin_base_ns (admin_base_ns),
    .admin_cycle   (admin_cycle),
    .admin_ext     (admin_ext),
    .hold_adv      (hold_adv),
    .rel_adv       (rel_adv),
    .clr_err       (clr_err),
    .clr_late      (clr_late),
    .sw_req        (sw_req),
    .sw_we         (sw_we),
    .sw_phys       (sw_phys),
    .sw_addr       (sw_addr),
    .sw_wdata      (sw_wdata),
    .sw_done       (sw_done),
    .sw_rdata      (sw_rdata),
    .pending       (pending),
    .cct_valid     (cct_valid),
    .running       (running),
    .oper_valid    (oper_valid),
    .oper_bank     (oper_bank),
    .cur_index     (cur_index),
    .oper_len      (oper_len),
    .oper_lenx     (oper_lenx),
    .oper_base_sec (oper_base_sec),
    .oper_base_ns  (oper_base_ns),
    .oper_cycle    (oper_cycle),
    .oper_ext      (oper_ext),
    .cct_sec       (cct_sec),
    .cct_ns        (cct_ns),
    .cnt_err_q     (cnt_err),
    .cnt_late_q    (cnt_late),
    .gates_now     (gates_now),
    .hold_req      (tsel_hold_req),
    .irq_ev        (tsel_irq_ev),
    .e_use         (e_use),
    .tb_use        (tb_use),
    .tb_ok         (tb_ok),
    .cur_v         (cur_v),
    .cur_gates     (cur_gates),
    .cur_end       (cur_end),
    .cur_last      (cur_last),
    .cur_tag       (cur_tag),
    .la_v          (la_v),
    .la_gates      (la_gates),
    .la_end        (la_end),
    .la_last       (la_last),
    .la_tag        (la_tag),
    .la_op         (la_op),
    .open_all      (open_all),
    .last_close    (last_close),
    .first_close   (first_close),
    .no_hold       (no_hold),
    .last_hold     (last_hold),
    .first_hold    (first_hold),
    .cbs_credit_nz (cbs_credit_nz),
    .tsel_tx_wake  (tsel_tx_wake),
    .run_gap_q     (run_gap)
  );

  // Grant registers (one-cycle pulses), written in "Grants" below.
  reg              exp_grant_q;
  reg              pre_grant_q;

  // ---------------------------------------------------------------------------------------
  // Context tracking: frames granted to each context and not finished at the merge
  // ---------------------------------------------------------------------------------------
  wire [   NC-1:0] pres_exp;
  wire [   NC-1:0] pres_pre;
  wire [     17:0] backlog_exp;
  wire [     17:0] backlog_pre;
  wire             any_exp;
  wire             any_pre;
  wire             full_exp;
  wire             full_pre;
  wire [NC*18-1:0] line_oct;
  wire [     17:0] oct_exp = line_oct[tsel_exp_class*18+:18];
  wire [     17:0] oct_pre = line_oct[tsel_pre_class*18+:18];

  vg_tsel_ctxq #(
    .NUM_CLASSES(NC)
  ) u_ctxq_exp (
    .clk       (clk_core),
    .rst_n     (dp_rst_core_n),
    .push      (exp_grant_q),
    .push_class(tsel_exp_class),
    .push_oct  (oct_exp),
    .pop       (txmm_exp_done),
    .pres      (pres_exp),
    .backlog   (backlog_exp),
    .any       (any_exp),
    .full      (full_exp)
  );

  vg_tsel_ctxq #(
    .NUM_CLASSES(NC)
  ) u_ctxq_pre (
    .clk       (clk_core),
    .rst_n     (dp_rst_core_n),
    .push      (pre_grant_q),
    .push_class(tsel_pre_class),
    .push_oct  (oct_pre),
    .pop       (txmm_pre_done),
    .pres      (pres_pre),
    .backlog   (backlog_pre),
    .any       (any_pre),
    .full      (full_pre)
  );

  // ---------------------------------------------------------------------------------------
  // Guard band and shapers
  // ---------------------------------------------------------------------------------------
  wire [NC-1:0] gb_ok;
  // Effective hold: the list's hold request or the software hold (TXMM_CTRL.HOLD), the request
  // that the merge follows.
  wire          hold_eff = tsel_hold_req || txmm_cfg_hold;

  vg_tsel_gb #(
    .NUM_CLASSES(NC),
    .HAS_25G    (HAS_25G)
  ) u_gb (
    .clk           (clk_core),
    .rst_n         (dp_rst_core_n),
    .running       (running),
    .e_use         (e_use),
    .tb_use        (tb_use),
    .tb_ok         (tb_ok),
    .cur_v         (cur_v),
    .cur_gates     (cur_gates),
    .cur_end       (cur_end),
    .cur_last      (cur_last),
    .cur_tag       (cur_tag),
    .la_v          (la_v),
    .la_gates      (la_gates),
    .la_end        (la_end),
    .la_last       (la_last),
    .la_tag        (la_tag),
    .la_op         (la_op),
    .pending       (pending),
    .open_all      (open_all),
    .last_close    (last_close),
    .first_close   (first_close),
    .no_hold       (no_hold),
    .last_hold     (last_hold),
    .first_hold    (first_hold),
    .hold_req      (hold_eff),
    .hold_adv      (hold_adv),
    .rel_adv       (rel_adv),
    .head_len      (txq_q_head_len),
    .pmac_map      (pmac_map),
    .preempt_active(txmm_preempt_active),
    .backlog_exp   (backlog_exp),
    .backlog_pre   (backlog_pre),
    .pre_busy_ctx  (any_pre),
    .speed_25g     (pwr_speed_25g),
    .max_len       (pwr_max_len),
    .margin        (gb_margin),
    .grant_any     (exp_grant_q || pre_grant_q),
    .gap           (run_gap),
    .gb_ok         (gb_ok),
    .line_oct      (line_oct)
  );

  // The shapers allow a class when no enabled shaper of it is negative (cbs_sign_ok) and each
  // covers the reserved charge of the class's frames granted and not yet charged (cbs_res_ok).
  wire [NC-1:0] cbs_sign_ok;
  wire [NC-1:0] cbs_res_ok;
  wire [NC-1:0] tsel_credit_ok = cbs_sign_ok & cbs_res_ok;
  wire          cbs_rest;

  vg_tsel_cbs #(
    .NUM_CLASSES(NC),
    .NUM_CBS    (NUM_CBS)
  ) u_cbs (
    .clk            (clk_core),
    .rst_n          (dp_rst_core_n),
    .cbs_en         (cbs_en),
    .cbs_class      (cbs_class),
    .cbs_idle       (cbs_idle),
    .cbs_send       (cbs_send),
    .cbs_hi         (cbs_hi),
    .cbs_lo         (cbs_lo),
    .line_ovh       (cbs_line_ovh),
    .mm_valid       (txmm_valid),
    .mm_ready       (txfr_ready),
    .mm_nbytes      (txmm_nbytes),
    .mm_sop         (txmm_sop),
    .mm_eop         (txmm_eop),
    .mm_smd         (txmm_smd),
    .mm_cont        (txmm_cont),
    .mm_final       (txmm_final),
    .mm_pmac        (txmm_pmac),
    .mm_fc          (txmm_fc),
    .mm_class       (txmm_class),
    .waiting_q      (txq_q_nonempty | pres_exp | pres_pre),
    .gate_state     (gates_now & ~{NC{pwr_q_stop_tx}}),
    .grant_exp      (exp_grant_q),
    .grant_exp_class(tsel_exp_class),
    .grant_pre      (pre_grant_q),
    .grant_pre_class(tsel_pre_class),
    .head_len       (txq_q_head_len),
    .max_len        (pwr_max_len),
    .speed_25g      (pwr_speed_25g),
    .in_ctx         (pres_exp | pres_pre),
    .credit_ok      (cbs_sign_ok),
    .res_ok         (cbs_res_ok),
    .credit_rd      (cbs_credit),
    .rest           (cbs_rest),
    .credit_nz      (cbs_credit_nz)
  );

  // ---------------------------------------------------------------------------------------
  // Eligibility, all classes in parallel
  // ---------------------------------------------------------------------------------------
  // The gate is open for the head frame: operational gate state and guard band.
  wire [NC-1:0] tsel_gate_open = gates_now & gb_ok;
  assign elig = txq_q_nonempty & ~rxm_pause & tsel_gate_open & tsel_credit_ok;

  // ---------------------------------------------------------------------------------------
  // Grant mask
  // ---------------------------------------------------------------------------------------
  // txq_q_nonempty falls one edge after the grant cycle of a queue's last frame, so in the grant
  // cycle the granted class still looks non-empty; a map change in that cycle would let the
  // other context grant it again. A frame stays in flight in context X from its grant cycle
  // (tsel_X_grant) while txq_X_busy is high (from the next cycle until the last buffer read),
  // and tsel_X_class holds its class all that time (no grant while busy). Masking that class
  // from both contexts covers the status lag. After its last buffer read the frame may still
  // wait in X's prefetch FIFO or merge lane: the context FIFO keeps its class present (pres_X)
  // until txmm_X_done, and the class is held from the other context meanwhile (xhold), so a
  // later frame of the class cannot overtake it by the other MAC.
  wire          inflight_exp_on = exp_grant_q || txq_exp_busy;
  wire          inflight_pre_on = pre_grant_q || txq_pre_busy;
  wire [NC-1:0] inflight_exp;  // at most one bit: class in flight in express
  wire [NC-1:0] inflight_pre;  // at most one bit: class in flight in preemptable
  wire [NC-1:0] inflight;
  wire [NC-1:0] xhold_exp = pres_pre;  // held from express: frames left in preemptable
  wire [NC-1:0] xhold_pre = pres_exp;  // held from preemptable: frames left in express

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_inflight
      localparam [2:0] CI = gc;
      assign inflight_exp[gc] = inflight_exp_on && (tsel_exp_class == CI);
      assign inflight_pre[gc] = inflight_pre_on && (tsel_pre_class == CI);
    end
  endgenerate

  assign inflight = inflight_exp | inflight_pre;

  wire    [NC-1:0] elig_exp = elig & ~tsel_pmac_map & ~inflight & ~xhold_exp;
  wire    [NC-1:0] elig_pre = elig & tsel_pmac_map & ~inflight & ~xhold_pre;

  // ---------------------------------------------------------------------------------------
  // Priority encoders: one-hot of the highest set bit, then its index (OR of one-hot bits)
  // ---------------------------------------------------------------------------------------
  reg     [NC-1:0] higher_exp;  // bit c: some class above c is eligible
  reg     [NC-1:0] higher_pre;
  reg     [NC-1:0] onehot_exp;
  reg     [NC-1:0] onehot_pre;
  reg     [   2:0] idx_exp;
  reg     [   2:0] idx_pre;
  integer          c_hi;  // loop index of the higher-class OR
  integer          c_ix;  // loop index of the one-hot to index OR

  always @* begin
    higher_exp = {NC{1'b0}};
    higher_pre = {NC{1'b0}};
    for (c_hi = 0; c_hi < NC - 1; c_hi = c_hi + 1) begin
      higher_exp[c_hi] = |(elig_exp >> (c_hi + 1));
      higher_pre[c_hi] = |(elig_pre >> (c_hi + 1));
    end
    onehot_exp = elig_exp & ~higher_exp;
    onehot_pre = elig_pre & ~higher_pre;
  end

  always @* begin
    idx_exp = 3'd0;
    idx_pre = 3'd0;
    for (c_ix = 0; c_ix < NC; c_ix = c_ix + 1) begin
      idx_exp = idx_exp | ({3{onehot_exp[c_ix]}} & c_ix[2:0]);
      idx_pre = idx_pre | ({3{onehot_pre[c_ix]}} & c_ix[2:0]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------------------
  // pwr_q_stop_tx (quiesce drain): no new grant; a granted frame goes on. A return pulse
  // (txmm_X_ret, registered in txmm) raises txq_X_busy at the edge that ends its cycle, the edge
  // a grant decided in that cycle would rise on: no grant is decided for the context then.
  wire grant_exp_d = pwr_tx_en && !pwr_q_stop_tx && !txq_exp_busy && !txmm_exp_ret &&
      !exp_grant_q && !full_exp && (elig_exp != {NC{1'b0}});
  wire grant_pre_d = pwr_tx_en && !pwr_q_stop_tx && !txq_pre_busy && !txmm_pre_ret &&
      !pre_grant_q && !full_pre && (elig_pre != {NC{1'b0}});

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      exp_grant_q <= 1'b0;
      pre_grant_q <= 1'b0;
    end else begin
      exp_grant_q <= grant_exp_d;
      pre_grant_q <= grant_pre_d;
    end
  end

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      tsel_exp_class <= 3'd0;
    end else if (grant_exp_d) begin
      tsel_exp_class <= idx_exp;
    end
  end

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      tsel_pre_class <= 3'd0;
    end else if (grant_pre_d) begin
      tsel_pre_class <= idx_pre;
    end
  end

  // The grant pulses go to txq, whose clock may run while this one is stopped: a pulse is
  // shown only in a cycle with an edge, which ends it.
  assign tsel_exp_grant = exp_grant_q && pwr_run_tsel;
  assign tsel_pre_grant = pre_grant_q && pwr_run_tsel;

  // ---------------------------------------------------------------------------------------
  // Idle (doc/uarch/tsel.rst, "Power"): no grant decided or outstanding, no frame granted and
  // not finished in either context, every shaper at rest, no word on the mPacket stream (its
  // charges come in the two cycles after it is sent), no register or list access. The
  // window posts a list access one cycle before it raises sw_req (regs_busy): without that
  // term the flag would rise for one cycle in between, and with no hold the gate could close
  // while sw_done is due, so that the list module would repeat the access.
  // ---------------------------------------------------------------------------------------
  wire idle_d = !grant_exp_d && !grant_pre_d && !exp_grant_q && !pre_grant_q && !txq_exp_busy &&
      !txq_pre_busy && !any_exp && !any_pre && cbs_rest && !txmm_valid && !rb_req_tsel &&
      !regs_busy && !sw_req;

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      tsel_idle <= 1'b0;
    end else begin
      tsel_idle <= idle_d;
    end
  end

endmodule
