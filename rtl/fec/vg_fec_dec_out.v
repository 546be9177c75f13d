// vg_fec_dec_out: delay buffer, correction and 66-bit block output of the BASE-R FEC decoder,
// clk_rx_pma (stages K0, K1, K2; doc/uarch/fec.rst, "Decoder", correction and output).
//
// Function: the descrambled FEC words with {valid, index} are written into a 64-entry
// delay buffer (two vg_ram_1r1w, flops) in every cycle and read VG_FEC_BUF_LAT cycles later, so
// that word 0 of a FEC block leaves the buffer (K0, the RAM output register) after its block
// result; the result is taken with word 0, with the synchronized err_ind_en and bypass_corr,
// and kept for words 1..32. K1 XORs word c with the correction vector (low 64 bits at c = n /
// 64, high 11 bits at the next word; none with bypass_corr). K2 forms block k = c - 1 from the
// corrected words c - 1 and c: SH.1 = T XOR D8, SH.0 = NOT SH.1, or 2'b11 in blocks 0, 8, 16,
// 24 and 31 of an uncorrectable block with error indication; word 0 ends no block.
// Latency: out_blk of block k is registered VG_FEC_BUF_LAT + 3 edges after S1 registers FEC word
// k + 1 (buffer read, K0, K1, K2).
// Handshakes: none; in_valid and res_valid qualify their inputs, out_valid the block.
module vg_fec_dec_out (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // Configuration (synchronized levels)
  input  wire        en,
  input  wire        err_ind_en,
  input  wire        bypass_corr,
  // Descrambled FEC word (S1)
  input  wire        in_valid,
  input  wire [63:0] in_word,
  input  wire [ 5:0] in_idx,
  input  wire        in_tag,
  // Block result of the search (X4)
  input  wire        res_valid,
  input  wire        res_corr,
  input  wire        res_uncorr,
  input  wire [ 5:0] res_word,
  input  wire [74:0] res_vec,
  input  wire [ 5:0] res_off,
  // 66-bit block to the PCS (K2 register)
  output wire        out_valid,
  output wire [65:0] out_blk,
  output wire [ 4:0] out_idx,
  output wire [ 6:0] out_phase,
  // Word in K1 (it forms the K2 block of the next edge) and its alignment tag
  output wire        k1_valid,
  output wire        k1_tag
);

  `include "vg_fec_impl.vh"

  localparam integer AW = VG_FEC_BUF_AW;
  localparam integer DEPTH = 1 << AW;
  localparam integer CW = VG_FEC_BUF_CW;
  localparam integer RD_OFS_I = DEPTH - VG_FEC_BUF_LAT;
  localparam [AW-1:0] RD_OFS = RD_OFS_I[AW-1:0];
  localparam integer FILL_I = VG_FEC_BUF_LAT;
  localparam [AW:0] FILL = FILL_I[AW:0];
  localparam integer TS_OFS_I = VG_FEC_TS_OFS;
  localparam [6:0] TS_OFS = TS_OFS_I[6:0];

  // Word 0 leaves the buffer 33 - 32 + VG_FEC_BUF_LAT + 1 edges after S1 registers word 32 of
  // its block; the block result must be registered before that and the next block's result
  // after word 32 has left (the result is taken with word 0).
  generate
    if ((VG_FEC_BUF_LAT + 1 - (VG_FEC_WORDS - 1) <= VG_FEC_RES_LAT) ||
        (VG_FEC_BUF_LAT + 1 - (VG_FEC_WORDS - 1) > VG_FEC_RES_LAT + VG_FEC_WORDS - 1) ||
        (VG_FEC_BUF_LAT >= DEPTH) || (CW != 8)) begin : g_check
      vg_param_error_fec_buf_lat u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Delay buffer: written in every cycle while FEC is on, read at a fixed distance behind.
  // ---------------------------------------------------------------------------------------------
  reg  [AW-1:0] wp_q;
  reg  [  AW:0] fill_cnt_q;
  reg           fill_q;  // the entry read in this cycle was written since FEC went on
  wire [AW-1:0] rp = wp_q + RD_OFS;
  wire [  63:0] k0_word;
  wire [CW-1:0] k0_ctrl;
  wire [CW-1:0] wr_ctrl = {in_tag, in_valid, in_idx};
  reg           rd_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q       <= {AW{1'b0}};
      fill_cnt_q <= {(AW + 1) {1'b0}};
      fill_q     <= 1'b0;
      rd_fill_q  <= 1'b0;
    end else if (!en) begin
      wp_q       <= {AW{1'b0}};
      fill_cnt_q <= {(AW + 1) {1'b0}};
      fill_q     <= 1'b0;
      rd_fill_q  <= 1'b0;
    end else begin
      wp_q      <= wp_q + {{(AW - 1) {1'b0}}, 1'b1};
      rd_fill_q <= fill_q;
      if (!fill_q) begin
        fill_cnt_q <= fill_cnt_q + {{AW{1'b0}}, 1'b1};
        fill_q     <= (fill_cnt_q == FILL - 1);
      end
    end
  end

  vg_ram_1r1w #(
    .W    (64),
    .DEPTH(DEPTH),
    .OREG (0)
  ) u_buf_data (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (en),
    .waddr(wp_q),
    .wdata(in_word),
    .re   (en),
    .raddr(rp),
    .rdata(k0_word)
  );

  vg_ram_1r1w #(
    .W    (CW),
    .DEPTH(DEPTH),
    .OREG (0)
  ) u_buf_ctrl (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (en),
    .waddr(wp_q),
    .wdata(wr_ctrl),
    .re   (en),
    .raddr(rp),
    .rdata(k0_ctrl)
  );

  // K0 fields; entries not written since FEC went on are not valid (rd_fill_q low).
  wire        k0_valid = rd_fill_q && k0_ctrl[6];
  wire [ 5:0] k0_idx = k0_ctrl[5:0];
  wire        k0_tag = k0_ctrl[7];

  // ---------------------------------------------------------------------------------------------
  // Block results: the pending one (last from the search) and the current one (taken with
  // word 0, with the settings of the block).
  // ---------------------------------------------------------------------------------------------
  reg         pend_corr_q;
  reg         pend_uncorr_q;
  reg  [ 5:0] pend_word_q;
  reg  [74:0] pend_vec_q;
  reg  [ 5:0] pend_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_corr_q   <= 1'b0;
      pend_uncorr_q <= 1'b0;
    end else if (!en) begin
      pend_corr_q   <= 1'b0;
      pend_uncorr_q <= 1'b0;
    end else if (res_valid) begin
      pend_corr_q   <= res_corr;
      pend_uncorr_q <= res_uncorr;
    end
  end

  always @(posedge clk) begin
    if (res_valid) begin
      pend_word_q <= res_word;
      pend_vec_q  <= res_vec;
      pend_off_q  <= res_off;
    end
  end

  reg         cur_corr_q;
  reg         cur_uncorr_q;
  reg  [ 5:0] cur_word_q;
  reg  [74:0] cur_vec_q;
  reg  [ 5:0] cur_off_q;
  reg         cur_errind_q;
  wire        take = k0_valid && (k0_idx == 6'd0);
  // Selected result of this word: the pending one for word 0, the current one after it.
  wire        sel_corr = take ? (pend_corr_q && !bypass_corr) : cur_corr_q;
  wire        sel_uncorr = take ? pend_uncorr_q : cur_uncorr_q;
  wire [ 5:0] sel_word = take ? pend_word_q : cur_word_q;
  wire [74:0] sel_vec = take ? pend_vec_q : cur_vec_q;
  wire [ 5:0] sel_off = take ? pend_off_q : cur_off_q;
  wire        sel_errind = take ? err_ind_en : cur_errind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_corr_q   <= 1'b0;
      cur_uncorr_q <= 1'b0;
      cur_errind_q <= 1'b0;
    end else if (take) begin
      cur_corr_q   <= sel_corr;
      cur_uncorr_q <= sel_uncorr;
      cur_errind_q <= sel_errind;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      cur_word_q <= sel_word;
      cur_vec_q  <= sel_vec;
      cur_off_q  <= sel_off;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // K1: correction of word c.
  // ---------------------------------------------------------------------------------------------
  wire        at_lo = sel_corr && (k0_idx == sel_word);
  wire        at_hi = sel_corr && (k0_idx == sel_word + 6'd1);
  wire [63:0] mask = ({64{at_lo}} & sel_vec[63:0]) | ({64{at_hi}} & {53'h0, sel_vec[74:64]});

  reg         v1_q;
  reg  [63:0] w1_q;
  reg  [ 5:0] idx1_q;
  reg         uncorr1_q;
  reg         errind1_q;
  reg  [ 5:0] off1_q;
  reg         tag1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= en && k0_valid;
    end
  end

  always @(posedge clk) begin
    if (k0_valid) begin
      w1_q      <= k0_word ^ mask;
      idx1_q    <= k0_idx;
      uncorr1_q <= sel_uncorr;
      errind1_q <= sel_errind;
      off1_q    <= sel_off;
      tag1_q    <= k0_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // K2: block k = c - 1 from words c - 1 (held) and c; sync header and error indication.
  // ---------------------------------------------------------------------------------------------
  reg  [ 63:0] prev_q;
  wire [127:0] pair = {w1_q, prev_q};
  wire [  4:0] k = idx1_q[4:0] - 5'd1;
  wire [ 64:0] tc = pair[{2'b00, k}+:65];
  wire         sh1 = tc[0] ^ tc[1+8];
  wire         mark = uncorr1_q && errind1_q && VG_FEC_ERRIND_MASK[k];
  wire [  1:0] sh = mark ? VG_FEC_SH_INVALID : {sh1, !sh1};
  wire         blk_now = v1_q && (idx1_q != 6'd0);
  wire [  6:0] phase_next = (k == 5'd31) ? {1'b0, off1_q} : {1'b0, off1_q} + {2'b00, k} + TS_OFS;

  always @(posedge clk) begin
    if (v1_q) begin
      prev_q <= w1_q;
    end
  end

  reg        v2_q;
  reg [65:0] blk2_q;
  reg [ 4:0] idx2_q;
  reg [ 6:0] phase2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= blk_now;
    end
  end

  always @(posedge clk) begin
    if (blk_now) begin
      blk2_q   <= {tc[64:1], sh};
      idx2_q   <= k;
      phase2_q <= phase_next;
    end
  end

  assign out_valid = v2_q;
  assign out_blk   = blk2_q;
  assign out_idx   = idx2_q;
  assign out_phase = phase2_q;
  assign k1_valid  = v1_q;
  assign k1_tag    = tag1_q;

endmodule
