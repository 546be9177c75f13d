// vg_fec_dec: BASE-R FEC decoder (IEEE Std 802.3 Clause 74), clk_rx_pma.
//
// Function: FEC block alignment with slip (vg_fec_dec_align), PN-2112 descrambling and the
// syndrome 64 bits per cycle (vg_fec_dec_syn), the FEC block lock state machine
// (vg_fec_dec_lock), the burst search by parallel error trapping, 128 windows per cycle
// (vg_fec_dec_trap), and the delay buffer, correction of a burst of up to 11 bits, sync header
// reconstruction and error indication (vg_fec_dec_out). Every FEC block is processed at line
// rate: 32 66-bit blocks in every 33 cycles while locked, no stall, no drop. While not locked
// the blocks of the current candidate leave uncorrected.
// Latency: out_blk of block k is registered 63 edges after R0 registers the PMA word holding
// bit 64k of its FEC block (doc/uarch/fec.rst, "Latencies"); out_phase is the arrival code.
// Handshakes: none; out_valid marks each block, the events are one-cycle pulses. en is a
// quasi-static level: while it is low no register loads and the buffers are not written.
module vg_fec_dec (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // Configuration (synchronized levels)
  input  wire        en,
  input  wire        err_ind_en,
  input  wire        bypass_corr,
  input  wire [ 7:0] lock_n,
  input  wire [ 7:0] lock_m,
  // PMA word
  input  wire [63:0] pma_rx_data,
  // 66-bit blocks to the PCS
  output wire        out_valid,
  output wire [65:0] out_blk,
  output wire [ 4:0] out_idx,
  output wire [ 6:0] out_phase,
  // Lock and events
  output wire        fec_lock,
  output wire        ev_corr,
  output wire        ev_uncorr,
  output wire        ev_lock_loss
);

  wire        slip;
  wire        aw_valid;
  wire [63:0] aw_word;
  wire [ 5:0] aw_idx;
  wire        aw_tag;
  wire [ 5:0] aw_off;

  vg_fec_dec_align u_align (
    .clk        (clk),
    .rst_n      (rst_n),
    .en         (en),
    .pma_rx_data(pma_rx_data),
    .slip       (slip),
    .out_valid  (aw_valid),
    .out_word   (aw_word),
    .out_idx    (aw_idx),
    .out_tag    (aw_tag),
    .out_off    (aw_off)
  );

  wire        dw_valid;
  wire [63:0] dw_word;
  wire [ 5:0] dw_idx;
  wire        dw_tag;
  wire        syn_done;
  wire [31:0] syn;
  wire        syn_tag;
  wire [ 5:0] syn_off;

  vg_fec_dec_syn u_syn (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (en),
    .in_valid(aw_valid),
    .in_word (aw_word),
    .in_idx  (aw_idx),
    .in_tag  (aw_tag),
    .in_off  (aw_off),
    .dw_valid(dw_valid),
    .dw_word (dw_word),
    .dw_idx  (dw_idx),
    .dw_tag  (dw_tag),
    .syn_done(syn_done),
    .syn     (syn),
    .syn_tag (syn_tag),
    .syn_off (syn_off)
  );

  wire        res_valid;
  wire        res_corr;
  wire        res_uncorr;
  wire [ 5:0] res_word;
  wire [74:0] res_vec;
  wire        res_tag;
  wire [ 5:0] res_off;

  vg_fec_dec_trap u_trap (
    .clk       (clk),
    .rst_n     (rst_n),
    .en        (en),
    .syn_done  (syn_done),
    .syn       (syn),
    .syn_tag   (syn_tag),
    .syn_off   (syn_off),
    .res_valid (res_valid),
    .res_corr  (res_corr),
    .res_uncorr(res_uncorr),
    .res_word  (res_word),
    .res_vec   (res_vec),
    .res_tag   (res_tag),
    .res_off   (res_off)
  );

  wire k1_valid;
  wire k1_tag;

  vg_fec_dec_lock u_lock (
    .clk       (clk),
    .rst_n     (rst_n),
    .en        (en),
    .lock_n    (lock_n),
    .lock_m    (lock_m),
    .syn_done  (syn_done),
    .syn       (syn),
    .syn_tag   (syn_tag),
    .res_valid (res_valid),
    .res_corr  (res_corr),
    .res_uncorr(res_uncorr),
    .res_tag   (res_tag),
    .k1_valid  (k1_valid),
    .k1_tag    (k1_tag),
    .fec_lock  (fec_lock),
    .slip      (slip),
    .ev_corr   (ev_corr),
    .ev_uncorr (ev_uncorr),
    .ev_loss   (ev_lock_loss)
  );

  vg_fec_dec_out u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .en         (en),
    .err_ind_en (err_ind_en),
    .bypass_corr(bypass_corr),
    .in_valid   (dw_valid),
    .in_word    (dw_word),
    .in_idx     (dw_idx),
    .in_tag     (dw_tag),
    .res_valid  (res_valid),
    .res_corr   (res_corr),
    .res_uncorr (res_uncorr),
    .res_word   (res_word),
    .res_vec    (res_vec),
    .res_off    (res_off),
    .out_valid  (out_valid),
    .out_blk    (out_blk),
    .out_idx    (out_idx),
    .out_phase  (out_phase),
    .k1_valid   (k1_valid),
    .k1_tag     (k1_tag)
  );

endmodule
