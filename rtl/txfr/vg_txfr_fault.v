// vg_txfr_fault: TX framer fault stage (RS fault reaction on the ungated core clock).
//
// Function: registers ra_rs_tx in every cycle (rs_mode_q, also the RS state the scheduler
// reads) and keeps, for each word the framer's output register takes, the RS state of the adv
// cycle in which S3 made it (a copy of adv and the state of the word in the hold register).
// While that state is send remote fault, a word that is all idle (the framer's registered idle
// flag) goes out as two remote-fault ordered sets; every other word passes unchanged, so a
// change acts at a frame boundary. Runs on clk_core_aon: the reaction needs no edge of the
// TXFR clock, and a closed framer holds the idle word with its idle flag, which is what a
// running framer presents between frames (doc/uarch/txfr.rst, "Fault reaction").
// Latency: no register in the word path; one 2:1 select against a constant, its select the AND
// of two registers. A change of ra_rs_tx in cycle t is in rs_mode_q from cycle t+1.
// Handshakes: none. word_rf_q loads on ptx_col_en (with the framer's output register),
// hold_rf_q on adv_flt_q (with the framer's hold register).
module vg_txfr_fault (
  // Ungated core clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // Line section enable from pcs_tx
  input  wire        ptx_col_en,
  // RS fault state from rxra, and its register (read by the scheduler)
  input  wire [ 1:0] ra_rs_tx,
  output reg  [ 1:0] rs_mode_q,
  // Framer output register (TXFR clock): word and its idle flag
  input  wire [63:0] xgd_q,
  input  wire [ 7:0] xgc_q,
  input  wire        xg_idle_q,
  // Internal XGMII to pcs_tx
  output wire [63:0] txfr_xgd,
  output wire [ 7:0] txfr_xgc
);
  `include "vg_sideband.vh"
  `include "vg_tx_impl.vh"

  // Own copy of adv: while the framer runs it equals the framer's copies.
  wire adv_flt_q;

  vg_txfr_en_flop u_adv_flt (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (ptx_col_en),
    .q    (adv_flt_q)
  );

  // RS state, registered in every cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_mode_q <= VG_RS_TX_NORMAL;
    end else begin
      rs_mode_q <= ra_rs_tx;
    end
  end

  // State of the word S3 makes in this cycle, of the word the hold register keeps, and of the
  // word the output register takes at this ptx_col_en: S3's word when adv is high, else the
  // hold register's (the framer's output select, "Enable fan-out and the hold register").
  reg  hold_rf_q;
  reg  word_rf_q;
  wire mode_rf = (rs_mode_q == VG_RS_TX_SEND_RF);
  wire word_rf_d = adv_flt_q ? mode_rf : hold_rf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rf_q <= 1'b0;
    end else if (adv_flt_q) begin
      hold_rf_q <= mode_rf;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_rf_q <= 1'b0;
    end else if (ptx_col_en) begin
      word_rf_q <= word_rf_d;
    end
  end

  // Remote fault replaces whole idle words only.
  wire sel_rf = word_rf_q && xg_idle_q;

  assign txfr_xgd = sel_rf ? VG_TX_RF_WORD_D : xgd_q;
  assign txfr_xgc = sel_rf ? VG_TX_RF_WORD_C : xgc_q;

endmodule
