// BASE-R FEC implementation constants (IEEE Std 802.3 Clause 74; doc/uarch/fec.rst): FEC block
// geometry, code, PN-2112 seed, burst search, lock state machine, decoder buffer and the
// register defaults. No include guard: the file holds only localparams and is included inside
// each module that uses it.
// FEC block: 32 transcoded 65-bit blocks and 32 parity bits = 33 PMA words of 64 bits.
localparam integer VG_FEC_BLOCKS      = 32;
localparam integer VG_FEC_WORDS       = 33;
localparam integer VG_FEC_BITS        = 2112;
localparam integer VG_FEC_TC_W        = 65;
localparam integer VG_FEC_PAR_W       = 32;
localparam [5:0]   VG_FEC_WORD_LAST   = 6'd32;
// g(x) = x^32 + x^23 + x^21 + x^11 + x^2 + 1 without its x^32 term (the LFSR feedback taps).
localparam [31:0]  VG_FEC_G_LOW       = 32'h00a0_0805;
// Transcoding: T = SH.1 XOR D8, D8 = payload bit 8 = block bit 10.
localparam integer VG_FEC_TC_DBIT     = 10;
// PN-2112: r(x) = 1 + x^39 + x^58 as a generator, state S57..S0 at the start of a FEC block.
localparam [57:0]  VG_FEC_PN_SEED     = 58'h2AA_AAAA_AAAA_AAAA;
// Burst search: windows n = 0..VG_FEC_WIN_LAST (a burst of up to 11 bits from bit n), 128 per
// cycle in VG_FEC_SEARCH_CYC cycles, 16 coarse shifts of 8 bits.
localparam integer VG_FEC_BURST       = 11;
localparam integer VG_FEC_WIN_LAST    = 2101;
localparam integer VG_FEC_SEARCH_W    = 128;
localparam integer VG_FEC_SEARCH_CYC  = 17;
localparam integer VG_FEC_COARSE_N    = 16;
localparam integer VG_FEC_FINE_N      = 8;
// Hunting: a slip takes effect at this word of the next candidate (doc/uarch/fec.rst,
// "Alignment"); 64 x (33 + VG_FEC_SLIP_WORD) + 1 must be coprime to 2112.
localparam integer VG_FEC_SLIP_WORD   = 7;
// Error indication: 66-bit blocks whose sync header is set to 2'b11 (1st, 9th, 17th, 25th and
// 32nd of the FEC block).
localparam [31:0]  VG_FEC_ERRIND_MASK = 32'h8101_0101;
localparam [1:0]   VG_FEC_SH_INVALID  = 2'b11;
// Decoder delay buffer: 2**VG_FEC_BUF_AW entries, a word is read VG_FEC_BUF_LAT cycles after
// the cycle in which it is written (it leaves the buffer one cycle later); the block result
// is registered VG_FEC_RES_LAT edges after S1 registers FEC word 32.
localparam integer VG_FEC_BUF_AW      = 6;
localparam integer VG_FEC_BUF_LAT     = 55;
localparam integer VG_FEC_RES_LAT     = 23;
localparam integer VG_FEC_BUF_CW      = 8;   // control: {tag, valid, word index}
// RX timestamp arrival code: out_phase = b + k + VG_FEC_TS_OFS (k < 31), b (k = 31).
localparam integer VG_FEC_TS_OFS      = 33;
// Lock state machine register defaults (not confirmed against the standard).
localparam [7:0]   VG_FEC_LOCK_N_DEF  = 8'd4;
localparam [7:0]   VG_FEC_LOCK_M_DEF  = 8'd8;
// PMA-side event deltas of the decoder: corrected, uncorrectable, lock loss.
localparam integer VG_FEC_EV_N        = 3;
localparam integer VG_FEC_EV_DW       = 8;
localparam integer VG_FEC_EV_CORR     = 0;
localparam integer VG_FEC_EV_UNCORR   = 1;
localparam integer VG_FEC_EV_LOSS     = 2;
