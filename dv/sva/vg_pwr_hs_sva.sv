// Bound checker of the transfers between the gated units of vg_tsn_mac and between a gated
// unit and an ungated neighbour (power page, "Clock gating": pwr_run_<u> is 1 in a cycle
// exactly when the unit's clock has an edge at its end; a unit ANDs with it every ready it
// drives to an ungated or other-domain source and every valid it drives to an ungated sink,
// and, in the rules of that page, every ready and valid it drives to another gated unit whose
// gate can be open while its own is closed; the wake table's follow terms). Bound in
// vg_tsn_mac (dv/sva/pwr_bind.sv) on clk_core; every signal is a unit-to-unit interface signal
// of the interfaces page. Properties (dv/sva/pwr_bind.sv lists the gate of each end):
// - a_*: a word transfer (valid && ready) or a one-cycle pulse without ready happens only in a
//   cycle where the pwr_run of both ends is 1 (the pwr_run of a never-gated end is 1);
// - a_xgmii_tx_idle: on a ptx_col_en cycle with TXFR stopped the framer shows no timestamp
//   mark and exactly the word the RS fault state (ra_rs_tx) asks for between frames: two
//   remote-fault ordered sets while it is send remote fault, else the idle word (TX framer
//   page, "Fault reaction": the fault stage on the ungated clock replaces the closed framer's
//   idle words). After a change of the state, the first two ptx_col_en cycles at or after it
//   may show either word (the stage's registers follow the state one word late);
// - a_mm_*: merge-event input (power page, "Clock gating"): a verify or respond event of the
//   RX MAC while MERGE_EN is in pwr's register (pwr_mm_verify_rx / pwr_mm_respond_rx, bound as
//   ports) in the next cycle, the register holds until a cycle with
//   TXMM running (the merge takes it there), rises only after such an event, and is taken
//   within MM_TAKE_MAX cycles of the event (it is a TXMM wake term: enable one cycle after
//   the term, first edge one cycle later, plus one of margin);
// - a_ra_frame_word: a word of a frame on the RX line section (from its /S/ to the next word
//   with a control character, the /T/ or /E/) arrives on ra_col_en only while RXMAC runs
//   (words have no ready);
// - f_*: follow terms: a gate's enable (en of the power page, pwr_gate_en) is 1 in the cycle
//   after every cycle in which the enable of the gate that is its follow term is 1 (the term
//   opens it on the next cycle and keeps it open one cycle past the source's last edge). The
//   terms are enables, not pwr_run: with dft_cg_test_en every pwr_run is 1 whatever the
//   enables, and all gates may stop together when it falls. RXMAC is no follow term of TXMM
//   (received frames open TXMM only through the merge-event input). The cross-domain terms
//   (f_txq_host_core, f_rxcls_host_core on clk_core; f_rxcls_core_host on clk_host): the
//   TXQ_HOST enable, RXCLS_HOST busy (idle flag low) and RXCLS_CORE busy, read by this checker
//   at the destination's edges, open the destination enable 3 edges later (two-flop
//   synchronizer, term, enable register); the two crossing terms TXQ_HOST and RXCLS_CORE busy
//   keep it open at least 3 more edges (the page's hold is 4);
// - a_tsu_st_* / f_tsu_stats: the time-stamp unit's statistics record (never gated, no ready)
//   enters the statistics unit's tsu input register (stats_tsu_ev_pending) when STATS is
//   stopped, goes straight in when STATS runs and the register is empty, stays until a STATS
//   cycle takes it, is set only by a record, and opens the STATS enable in the next cycle (a
//   wake term; statistics page, "tsu input register").
// The host streams and the register bus are checked by vg_pwr_xfer_sva, not here. With
// +PWR_HS_SVA_STATS the checker prints, per interface, the transfers and the cycles in which
// at least one end was stopped (the cycles in which a property could fail).
module vg_pwr_hs_sva (
    // core clock, register reset (pwr) and datapath reset (units)
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    // run levels of the core-domain gates (pwr_run_<u>)
    input logic        run_txq_core,
    input logic        run_tsel,
    input logic        run_txmm,
    input logic        run_txfr,
    input logic        run_rxmac,
    input logic        run_rxcls_core,
    input logic        run_stats,
    // gate enables (en, bit = gate number of the register map), for the follow terms
    input logic [ 8:0] gate_en,
    // txq and tsel: grants
    input logic        tsel_exp_grant,
    input logic        tsel_pre_grant,
    // read-context word streams, txq to txmm (observed by tsel)
    input logic        txq_exp_valid,
    input logic        txmm_exp_ready,
    input logic        txmm_exp_drop,
    input logic        txq_pre_valid,
    input logic        txmm_pre_ready,
    input logic        txmm_pre_drop,
    // merge control: done pulses to tsel, verify/respond events to txmm
    input logic        txmm_exp_done,
    input logic        txmm_pre_done,
    input logic        rxm_verify_rx,
    input logic        rxm_respond_rx,
    // merge-event input register, pwr to txmm (ungated)
    input logic        pwr_mm_verify_rx,
    input logic        pwr_mm_respond_rx,
    // RS fault state, rxra to the framer's fault stage (ungated)
    input logic [ 1:0] ra_rs_tx,
    input logic        txmm_merge_en,
    // mPacket stream, txmm to txfr
    input logic        txmm_valid,
    input logic        txfr_ready,
    // MAC control frame source, txfr to txmm
    input logic        txfr_fc_valid,
    input logic        txmm_fc_ready,
    // internal XGMII, txfr to pcs_tx (never gated)
    input logic        ptx_col_en,
    input logic [63:0] txfr_xgd,
    input logic [ 7:0] txfr_xgc,
    input logic        txfr_ts_mark,
    // TX timestamp pulses, txfr to tsu (never gated)
    input logic        txfr_ts_req,
    input logic        txfr_ts_end,
    // RX line section, rxra (never gated) to rxmac
    input logic        ra_col_en,
    input logic [63:0] ra_xgd,
    input logic [ 7:0] ra_xgc,
    // RX timestamp take, rxmac to tsu (never gated)
    input logic        rxm_ts_take,
    // frame words, rxmac to rxcls
    input logic        rxm_valid,
    // statistics event valids to stats
    input logic        txq_st_valid,
    input logic        txmm_st_valid,
    input logic        txfr_st_valid,
    input logic        rxm_st_valid,
    input logic        rxm_mm_st_valid,
    input logic        rxc_st_valid,
    // interrupt events to pwr (never gated)
    input logic [ 1:0] txq_irq_ev,
    input logic [ 1:0] txmm_irq_ev,
    input logic        rxc_irq_ev,
    input logic [ 1:0] stats_irq_ev,
    // host clock and its register reset, for the cross-domain follow terms
    input logic        clk_host,
    input logic        rst_host_n,
    // busy flags of the two RX classifier gates (registered idle flags, interfaces page)
    input logic        rxcls_core_idle,
    input logic        rxcls_host_idle,
    // time-stamp unit statistics record and the statistics unit's tsu input register
    input logic        tsu_st_valid,
    input logic        stats_tsu_ev_pending
);
  localparam logic [7:0] XG_IDLE = 8'h07;  // /I/
  localparam logic [7:0] XG_START = 8'hfb;  // /S/
  localparam logic [63:0] XG_IDLE_D = {8{XG_IDLE}};
  localparam logic [7:0] XG_IDLE_C = 8'hff;
  // Remote fault ordered set (IEEE 802.3 Clause 46, sequence ordered set: /Q/ 0x9C, then 0x00,
  // 0x00, 0x02) in lanes 0..3 and again in lanes 4..7.
  localparam logic [63:0] XG_RF_D = 64'h0200_009c_0200_009c;
  localparam logic [7:0] XG_RF_C = 8'h11;
  // ra_rs_tx encoding (interfaces page, "Fault reaction"): 1 = send remote fault.
  localparam logic [1:0] RS_SEND_RF = 2'd1;
  // Cycles from a verify/respond event to the cycle in which TXMM takes it (see above).
  localparam int MM_TAKE_MAX = 4;

  wire rst_all_n = rst_n && dp_rst_n;

  // gate numbers (register map, PWR_CG_EN)
  localparam int G_TXQ_CORE = 1;
  localparam int G_TSEL = 2;
  localparam int G_TXMM = 3;
  localparam int G_TXFR = 4;
  localparam int G_RXMAC = 5;
  localparam int G_RXCLS_CORE = 6;
  localparam int G_STATS = 8;
  localparam int G_TXQ_HOST = 0;
  localparam int G_RXCLS_HOST = 7;
  // Cross-domain follow terms (power page, "Clock gating"): the source level through a two-flop
  // synchronizer, the term one cycle later opening the enable register: the enable read at a
  // destination edge n follows the source read at edge n - 3. The crossing terms TXQ_HOST to
  // TXQ_CORE and RXCLS_CORE busy to RXCLS_HOST are held 4 destination cycles after the
  // synchronized level falls. A source level counts only when it was read at two consecutive
  // destination edges (a change close to an edge may be taken one edge later by the design's
  // flop than by this checker's sample); the hold is checked for 3 of its 4 cycles.
  localparam int XD_LAT = 3;
  localparam int XD_HOLD = 3;

  // ---- RX line section frame tracker (interfaces page, "Rate adapter to RX MAC": /S/ only in
  // lane 0 or 4; a frame's words are data lanes up to the lane with /T/ or /E/) ----
  wire s_lane0 = ra_xgc[0] && (ra_xgd[7:0] == XG_START);
  wire s_lane4 = ra_xgc[4] && (ra_xgd[39:32] == XG_START);
  // a control lane other than the /S/ of lane 0 ends the frame that the word continues
  wire ctl_after_s0 = |ra_xgc[7:1];
  wire ctl_any = |ra_xgc;
  logic ra_in_frame;
  wire ra_frame_word = ra_in_frame || s_lane0 || s_lane4;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) ra_in_frame <= 1'b0;
    else if (ra_col_en) begin
      if (s_lane4) ra_in_frame <= 1'b1;
      else if (s_lane0) ra_in_frame <= !ctl_after_s0;
      else if (ctl_any) ra_in_frame <= 1'b0;
    end
  end

  // ---- transfers: both ends run ----
  a_exp_grant :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      tsel_exp_grant |-> run_tsel && run_txq_core)
  else $error("vg_pwr_hs_sva: tsel_exp_grant with TSEL %0d TXQ_CORE %0d", run_tsel, run_txq_core);

  a_pre_grant :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      tsel_pre_grant |-> run_tsel && run_txq_core)
  else $error("vg_pwr_hs_sva: tsel_pre_grant with TSEL %0d TXQ_CORE %0d", run_tsel, run_txq_core);

  // tsel charges a taken word to the class's shaper: the selector is a third end.
  a_exp_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txq_exp_valid && txmm_exp_ready |-> run_txq_core && run_txmm && run_tsel)
  else
    $error(
        "vg_pwr_hs_sva: express context word taken with TXQ_CORE %0d TXMM %0d TSEL %0d",
        run_txq_core,
        run_txmm,
        run_tsel
    );

  a_pre_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txq_pre_valid && txmm_pre_ready |-> run_txq_core && run_txmm && run_tsel)
  else
    $error(
        "vg_pwr_hs_sva: preemptable context word taken with TXQ_CORE %0d TXMM %0d TSEL %0d",
        run_txq_core,
        run_txmm,
        run_tsel
    );

  a_exp_drop :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_exp_drop |-> run_txmm && run_txq_core)
  else $error("vg_pwr_hs_sva: txmm_exp_drop with TXMM %0d TXQ_CORE %0d", run_txmm, run_txq_core);

  a_pre_drop :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_pre_drop |-> run_txmm && run_txq_core)
  else $error("vg_pwr_hs_sva: txmm_pre_drop with TXMM %0d TXQ_CORE %0d", run_txmm, run_txq_core);

  a_exp_done :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_exp_done |-> run_txmm && run_tsel)
  else $error("vg_pwr_hs_sva: txmm_exp_done with TXMM %0d TSEL %0d", run_txmm, run_tsel);

  a_pre_done :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_pre_done |-> run_txmm && run_tsel)
  else $error("vg_pwr_hs_sva: txmm_pre_done with TXMM %0d TSEL %0d", run_txmm, run_tsel);

  // The events go to pwr's merge-event input register (ungated) and enter it only while
  // MERGE_EN (txmm_merge_en, interfaces page); the RX MAC end must run.
  a_verify_rx :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxm_verify_rx && txmm_merge_en |-> run_rxmac)
  else $error("vg_pwr_hs_sva: rxm_verify_rx with RXMAC stopped");

  a_respond_rx :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxm_respond_rx && txmm_merge_en |-> run_rxmac)
  else $error("vg_pwr_hs_sva: rxm_respond_rx with RXMAC stopped");

  // ---- merge-event input register, pwr to txmm ----
  wire mm_ver_q = pwr_mm_verify_rx;
  wire mm_rsp_q = pwr_mm_respond_rx;
  wire ev_ver = rxm_verify_rx && txmm_merge_en;
  wire ev_rsp = rxm_respond_rx && txmm_merge_en;
  logic ev_ver_d;
  logic ev_rsp_d;
  int unsigned mm_ver_age;
  int unsigned mm_rsp_age;

  always_ff @(posedge clk or negedge rst_all_n) begin
    if (!rst_all_n) begin
      ev_ver_d <= 1'b0;
      ev_rsp_d <= 1'b0;
      mm_ver_age <= 0;
      mm_rsp_age <= 0;
    end else begin
      ev_ver_d <= ev_ver;
      ev_rsp_d <= ev_rsp;
      // Cycles since the oldest event not yet taken by TXMM (0: none pending).
      if (mm_ver_age != 0 && !(mm_ver_q && run_txmm)) mm_ver_age <= mm_ver_age + 1;
      else if (ev_ver) mm_ver_age <= 1;
      else mm_ver_age <= 0;
      if (mm_rsp_age != 0 && !(mm_rsp_q && run_txmm)) mm_rsp_age <= mm_rsp_age + 1;
      else if (ev_rsp) mm_rsp_age <= 1;
      else mm_rsp_age <= 0;
    end
  end

  // Datapath resets that begin or end with the register set (for the soft-reset test).
  logic dp_rst_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dp_rst_seen_q <= 1'b0;
    else begin
      dp_rst_seen_q <= dp_rst_n;
      if (dp_rst_seen_q != dp_rst_n && (mm_ver_q || mm_rsp_q)) vg_sva_meas_pkg::pwr_mm_rst_hits++;
    end
  end

  a_mm_verify_capture :
  assert property (@(posedge clk) disable iff (!rst_all_n) ev_ver |=> mm_ver_q)
  else $error("vg_pwr_hs_sva: verify event with MERGE_EN not in the merge-event register");

  a_mm_respond_capture :
  assert property (@(posedge clk) disable iff (!rst_all_n) ev_rsp |=> mm_rsp_q)
  else $error("vg_pwr_hs_sva: respond event with MERGE_EN not in the merge-event register");

  a_mm_verify_held :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_ver_q && !run_txmm |=> mm_ver_q)
  else $error("vg_pwr_hs_sva: merge-event verify register dropped before TXMM ran");

  a_mm_respond_held :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_rsp_q && !run_txmm |=> mm_rsp_q)
  else $error("vg_pwr_hs_sva: merge-event respond register dropped before TXMM ran");

  // Taken means one cycle at the merge: cleared after a TXMM cycle unless a new event came.
  a_mm_verify_once :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      mm_ver_q && run_txmm && !ev_ver |=> !mm_ver_q)
  else $error("vg_pwr_hs_sva: merge-event verify register still set after TXMM took it");

  a_mm_respond_once :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      mm_rsp_q && run_txmm && !ev_rsp |=> !mm_rsp_q)
  else $error("vg_pwr_hs_sva: merge-event respond register still set after TXMM took it");

  a_mm_verify_source :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_ver_q |-> ev_ver_d || $past(
      mm_ver_q && !run_txmm))
  else $error("vg_pwr_hs_sva: merge-event verify register set without a verify event");

  a_mm_respond_source :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_rsp_q |-> ev_rsp_d || $past(
      mm_rsp_q && !run_txmm))
  else $error("vg_pwr_hs_sva: merge-event respond register set without a respond event");

  a_mm_verify_bound :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_ver_age <= MM_TAKE_MAX)
  else $error("vg_pwr_hs_sva: verify event not taken by TXMM within %0d cycles", MM_TAKE_MAX);

  a_mm_respond_bound :
  assert property (@(posedge clk) disable iff (!rst_all_n) mm_rsp_age <= MM_TAKE_MAX)
  else $error("vg_pwr_hs_sva: respond event not taken by TXMM within %0d cycles", MM_TAKE_MAX);

  a_mpkt_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_valid && txfr_ready |-> run_txmm && run_txfr)
  else $error("vg_pwr_hs_sva: mPacket word taken with TXMM %0d TXFR %0d", run_txmm, run_txfr);

  a_fc_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txfr_fc_valid && txmm_fc_ready |-> run_txfr && run_txmm)
  else
    $error("vg_pwr_hs_sva: MAC control word taken with TXFR %0d TXMM %0d", run_txfr, run_txmm);

  // RS fault state as the checker sees it: send remote fault or not, and the ptx_col_en
  // cycles seen at or after its last change (saturating at 2: the word is then decided).
  wire       rs_rf = ra_rs_tx == RS_SEND_RF;
  logic      rs_rf_q;
  logic [1:0] rs_words_q;
  wire       rs_chg = rs_rf != rs_rf_q;
  wire [1:0] rs_words = rs_chg ? 2'd0 : rs_words_q;
  wire       tx_word_idle = txfr_xgd == XG_IDLE_D && txfr_xgc == XG_IDLE_C;
  wire       tx_word_rf = txfr_xgd == XG_RF_D && txfr_xgc == XG_RF_C;

  always_ff @(posedge clk or negedge rst_all_n) begin
    if (!rst_all_n) begin
      rs_rf_q <= 1'b0;
      rs_words_q <= 2'd2;
    end else begin
      rs_rf_q <= rs_rf;
      if (ptx_col_en && rs_words != 2'd2) rs_words_q <= rs_words + 2'd1;
      else rs_words_q <= rs_words;
    end
  end

  a_xgmii_tx_idle :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      ptx_col_en && !run_txfr |-> !txfr_ts_mark && (rs_words != 2'd2 ? tx_word_idle || tx_word_rf :
      rs_rf ? tx_word_rf : tx_word_idle))
  else
    $error(
        "vg_pwr_hs_sva: TXFR stopped on a ptx_col_en cycle with word %h/%h mark %0d %s %0d, %0d %s",
        txfr_xgd,
        txfr_xgc,
        txfr_ts_mark,
        "(RS state",
        ra_rs_tx,
        rs_words,
        "words since its change)"
    );

  a_tx_ts_req :
  assert property (@(posedge clk) disable iff (!rst_all_n) txfr_ts_req |-> run_txfr)
  else $error("vg_pwr_hs_sva: txfr_ts_req while TXFR is stopped");

  a_tx_ts_end :
  assert property (@(posedge clk) disable iff (!rst_all_n) txfr_ts_end |-> run_txfr)
  else $error("vg_pwr_hs_sva: txfr_ts_end while TXFR is stopped");

  a_ra_frame_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      ra_col_en && ra_frame_word |-> run_rxmac)
  else $error("vg_pwr_hs_sva: RX frame word %h/%h on ra_col_en while RXMAC is stopped",
              ra_xgd, ra_xgc);

  a_rx_ts_take :
  assert property (@(posedge clk) disable iff (!rst_all_n) rxm_ts_take |-> run_rxmac)
  else $error("vg_pwr_hs_sva: rxm_ts_take while RXMAC is stopped");

  a_rxm_word :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxm_valid |-> run_rxmac && run_rxcls_core)
  else
    $error("vg_pwr_hs_sva: rxm_valid with RXMAC %0d RXCLS_CORE %0d", run_rxmac, run_rxcls_core);

  a_st_txq :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txq_st_valid |-> run_txq_core && run_stats)
  else $error("vg_pwr_hs_sva: txq_st_valid with TXQ_CORE %0d STATS %0d", run_txq_core, run_stats);

  a_st_txmm :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txmm_st_valid |-> run_txmm && run_stats)
  else $error("vg_pwr_hs_sva: txmm_st_valid with TXMM %0d STATS %0d", run_txmm, run_stats);

  a_st_txfr :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      txfr_st_valid |-> run_txfr && run_stats)
  else $error("vg_pwr_hs_sva: txfr_st_valid with TXFR %0d STATS %0d", run_txfr, run_stats);

  a_st_rxm :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxm_st_valid |-> run_rxmac && run_stats)
  else $error("vg_pwr_hs_sva: rxm_st_valid with RXMAC %0d STATS %0d", run_rxmac, run_stats);

  a_st_rxm_mm :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxm_mm_st_valid |-> run_rxmac && run_stats)
  else $error("vg_pwr_hs_sva: rxm_mm_st_valid with RXMAC %0d STATS %0d", run_rxmac, run_stats);

  a_st_rxc :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      rxc_st_valid |-> run_rxcls_core && run_stats)
  else
    $error("vg_pwr_hs_sva: rxc_st_valid with RXCLS_CORE %0d STATS %0d", run_rxcls_core, run_stats);

  a_irq_txq :
  assert property (@(posedge clk) disable iff (!rst_all_n) |txq_irq_ev |-> run_txq_core)
  else $error("vg_pwr_hs_sva: txq_irq_ev %b while TXQ_CORE is stopped", txq_irq_ev);

  a_irq_txmm :
  assert property (@(posedge clk) disable iff (!rst_all_n) |txmm_irq_ev |-> run_txmm)
  else $error("vg_pwr_hs_sva: txmm_irq_ev %b while TXMM is stopped", txmm_irq_ev);

  a_irq_rxc :
  assert property (@(posedge clk) disable iff (!rst_all_n) rxc_irq_ev |-> run_rxcls_core)
  else $error("vg_pwr_hs_sva: rxc_irq_ev while RXCLS_CORE is stopped");

  a_irq_stats :
  assert property (@(posedge clk) disable iff (!rst_all_n) |stats_irq_ev |-> run_stats)
  else $error("vg_pwr_hs_sva: stats_irq_ev %b while STATS is stopped", stats_irq_ev);

  // ---- follow terms of the wake table ----
  f_tsel_txq_core :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      gate_en[G_TSEL] |=> gate_en[G_TXQ_CORE])
  else $error("vg_pwr_hs_sva: TXQ_CORE enable low in the cycle after the TSEL enable");

  f_txmm_tsel :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      gate_en[G_TXMM] |=> gate_en[G_TSEL])
  else $error("vg_pwr_hs_sva: TSEL enable low in the cycle after the TXMM enable");

  f_txmm_txfr :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      gate_en[G_TXMM] |=> gate_en[G_TXFR])
  else $error("vg_pwr_hs_sva: TXFR enable low in the cycle after the TXMM enable");

  f_rxmac_rxcls_core :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      gate_en[G_RXMAC] |=> gate_en[G_RXCLS_CORE])
  else $error("vg_pwr_hs_sva: RXCLS_CORE enable low in the cycle after the RXMAC enable");

  f_stats :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      gate_en[G_TXQ_CORE] || gate_en[G_TXMM] || gate_en[G_TXFR] || gate_en[G_RXMAC] ||
      gate_en[G_RXCLS_CORE] |=> gate_en[G_STATS])
  else $error("vg_pwr_hs_sva: STATS enable low in the cycle after the enable of an event source");

  // ---- cross-domain follow terms ----
  // Source levels read at every destination edge, newest in bit 0.
  logic [XD_LAT+XD_HOLD+1:0] txqh_en_h;  // TXQ_HOST enable at clk_core
  logic [XD_LAT+1:0]         rxch_busy_h;  // RXCLS_HOST busy at clk_core
  logic [XD_LAT+XD_HOLD+1:0] rxcc_busy_h;  // RXCLS_CORE busy at clk_host
  wire                       rst_host_all_n = rst_host_n && rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txqh_en_h   <= '0;
      rxch_busy_h <= '0;
    end else begin
      txqh_en_h   <= {txqh_en_h[XD_LAT+XD_HOLD:0], gate_en[G_TXQ_HOST]};
      rxch_busy_h <= {rxch_busy_h[XD_LAT:0], !rxcls_host_idle};
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_all_n) begin
    if (!rst_host_all_n) rxcc_busy_h <= '0;
    else rxcc_busy_h <= {rxcc_busy_h[XD_LAT+XD_HOLD:0], !rxcls_core_idle};
  end

  // Bit i of a history holds the level read i + 1 edges before the current one.
  function automatic logic held_term(logic [XD_LAT+XD_HOLD+1:0] h);
    logic t = 1'b0;
    for (int k = XD_LAT; k <= XD_LAT + XD_HOLD; k++) t |= h[k-1] && h[k];
    return t;
  endfunction

  logic txqh_term;
  logic rxcc_term;
  logic rxch_term;
  assign txqh_term = held_term(txqh_en_h);
  assign rxcc_term = held_term(rxcc_busy_h);
  assign rxch_term = rxch_busy_h[XD_LAT-1] && rxch_busy_h[XD_LAT];

  f_txq_host_core :
  assert property (@(posedge clk) disable iff (!rst_all_n) txqh_term |-> gate_en[G_TXQ_CORE])
  else $error("vg_pwr_hs_sva: TXQ_CORE enable low %0d core cycles after the TXQ_HOST enable",
              XD_LAT);

  f_rxcls_host_core :
  assert property (@(posedge clk) disable iff (!rst_all_n) rxch_term |-> gate_en[G_RXCLS_CORE])
  else $error("vg_pwr_hs_sva: RXCLS_CORE enable low %0d core cycles after RXCLS_HOST was busy",
              XD_LAT);

  f_rxcls_core_host :
  assert property (@(posedge clk_host) disable iff (!rst_host_all_n)
      rxcc_term |-> gate_en[G_RXCLS_HOST])
  else $error("vg_pwr_hs_sva: RXCLS_HOST enable low %0d host cycles after RXCLS_CORE was busy",
              XD_LAT);

  // ---- time-stamp unit record into the statistics unit (statistics page, "tsu input
  // register"; stats_tsu_ev_pending is a wake term of STATS) ----
  a_tsu_st_wait :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      tsu_st_valid && !run_stats |=> stats_tsu_ev_pending)
  else $error("vg_pwr_hs_sva: tsu record with STATS stopped not held in the tsu input register");

  a_tsu_st_direct :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      tsu_st_valid && run_stats && !stats_tsu_ev_pending |=> !stats_tsu_ev_pending)
  else $error("vg_pwr_hs_sva: tsu record with STATS running and the register empty held");

  a_tsu_st_held :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      stats_tsu_ev_pending && !run_stats |=> stats_tsu_ev_pending)
  else $error("vg_pwr_hs_sva: tsu input register emptied while STATS was stopped");

  a_tsu_st_taken :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      stats_tsu_ev_pending && run_stats && !tsu_st_valid |=> !stats_tsu_ev_pending)
  else $error("vg_pwr_hs_sva: tsu input register still full after a STATS cycle");

  a_tsu_st_source :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      !$past(stats_tsu_ev_pending) && stats_tsu_ev_pending |-> $past(tsu_st_valid))
  else $error("vg_pwr_hs_sva: tsu input register filled without a tsu record");

  f_tsu_stats :
  assert property (@(posedge clk) disable iff (!rst_all_n)
      stats_tsu_ev_pending |=> gate_en[G_STATS])
  else $error("vg_pwr_hs_sva: STATS enable low in the cycle after the tsu input register filled");

  // ---- counts: transfers, and transfer-free cycles with one end stopped ----
  typedef enum int {
    I_GRANT,
    I_WORD,
    I_DROP_DONE,
    I_VERIFY,
    I_MPKT,
    I_FC,
    I_XGMII_TX,
    I_TX_TS,
    I_RA,
    I_RX_TS,
    I_RXM,
    I_ST,
    I_IRQ,
    I_NUM
  } if_e;
  longint unsigned n_xfer [I_NUM];
  longint unsigned n_stop [I_NUM];
  string           if_name[I_NUM];
  logic     [I_NUM-1:0] xfer_v;
  logic     [I_NUM-1:0] stop_v;

  always_comb begin
    xfer_v = '0;
    stop_v = '0;
    xfer_v[I_GRANT] = tsel_exp_grant || tsel_pre_grant;
    stop_v[I_GRANT] = !run_tsel || !run_txq_core;
    xfer_v[I_WORD] = (txq_exp_valid && txmm_exp_ready) || (txq_pre_valid && txmm_pre_ready);
    stop_v[I_WORD] = !run_txq_core || !run_txmm || !run_tsel;
    xfer_v[I_DROP_DONE] = txmm_exp_drop || txmm_pre_drop || txmm_exp_done || txmm_pre_done;
    stop_v[I_DROP_DONE] = !run_txmm || !run_txq_core || !run_tsel;
    xfer_v[I_VERIFY] = (rxm_verify_rx || rxm_respond_rx) && txmm_merge_en;
    stop_v[I_VERIFY] = !run_rxmac || ((mm_ver_q || mm_rsp_q) && !run_txmm);
    xfer_v[I_MPKT] = txmm_valid && txfr_ready;
    stop_v[I_MPKT] = !run_txmm || !run_txfr;
    xfer_v[I_FC] = txfr_fc_valid && txmm_fc_ready;
    stop_v[I_FC] = !run_txfr || !run_txmm;
    xfer_v[I_XGMII_TX] = ptx_col_en && !tx_word_idle && !tx_word_rf;
    stop_v[I_XGMII_TX] = ptx_col_en && !run_txfr;
    xfer_v[I_TX_TS] = txfr_ts_req || txfr_ts_end;
    stop_v[I_TX_TS] = !run_txfr;
    xfer_v[I_RA] = ra_col_en && ra_frame_word;
    stop_v[I_RA] = ra_col_en && !run_rxmac;
    xfer_v[I_RX_TS] = rxm_ts_take;
    stop_v[I_RX_TS] = !run_rxmac;
    xfer_v[I_RXM] = rxm_valid;
    stop_v[I_RXM] = !run_rxmac || !run_rxcls_core;
    xfer_v[I_ST] = txq_st_valid || txmm_st_valid || txfr_st_valid || rxm_st_valid ||
        rxm_mm_st_valid || rxc_st_valid;
    stop_v[I_ST] = !run_stats || !run_txq_core || !run_txmm || !run_txfr || !run_rxmac ||
        !run_rxcls_core;
    xfer_v[I_IRQ] = |{txq_irq_ev, txmm_irq_ev, rxc_irq_ev, stats_irq_ev};
    stop_v[I_IRQ] = !run_txq_core || !run_txmm || !run_rxcls_core || !run_stats;
  end

  initial begin
    if_name[I_GRANT] = "grants tsel->txq";
    if_name[I_WORD] = "read-context words txq->txmm";
    if_name[I_DROP_DONE] = "drop/done pulses txmm->txq/tsel";
    if_name[I_VERIFY] = "verify/respond rxmac->txmm";
    if_name[I_MPKT] = "mPacket words txmm->txfr";
    if_name[I_FC] = "MAC control words txfr->txmm";
    if_name[I_XGMII_TX] = "XGMII words txfr->pcs_tx";
    if_name[I_TX_TS] = "TX timestamp pulses txfr->tsu";
    if_name[I_RA] = "RX frame words rxra->rxmac";
    if_name[I_RX_TS] = "RX timestamp takes rxmac->tsu";
    if_name[I_RXM] = "frame words rxmac->rxcls";
    if_name[I_ST] = "statistics events ->stats";
    if_name[I_IRQ] = "interrupt events ->pwr";
    foreach (n_xfer[i]) begin
      n_xfer[i] = 0;
      n_stop[i] = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_all_n) begin
      for (int i = 0; i < I_NUM; i++) begin
        if (xfer_v[i]) n_xfer[i] <= n_xfer[i] + 1;
        else if (stop_v[i]) n_stop[i] <= n_stop[i] + 1;
      end
    end
  end

  final begin
    if ($test$plusargs("PWR_HS_SVA_STATS")) begin
      for (int i = 0; i < I_NUM; i++)
        $display("INFO  vg_pwr_hs_sva: %-32s %0d transfers, %0d cycles with an end stopped",
                 if_name[i], n_xfer[i], n_stop[i]);
    end
  end
endmodule
