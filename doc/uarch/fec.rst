BASE-R FEC ``vg_fec_enc``, ``vg_fec_dec``
=========================================

Folder ``rtl/fec`` (file list ``rtl/fec/fec.f``), implementation constants in
``rtl/include/vg_fec_impl.vh``, constant matrices in ``rtl/include/vg_fec_tables.vh`` (generated
by ``rtl/fec/gen_fec_tables.py``, committed with it; its header says so). The unit is the BASE-R
forward error correction sublayer of IEEE Std 802.3, Clause 74 "Forward Error Correction (FEC)
sublayer for BASE-R PHYs" (10GBASE-KR, and 25GBASE-R with BASE-R FEC), between the 64b/66b PCS
and the 64-bit PMA interface. It is built when the configuration parameter ``HAS_FEC`` is 1 (both
shipped configurations: ``VG_GW_HAS_FEC``, ``VG_SP_HAS_FEC``) and switched on per direction by
register (``PTX_CTRL.FEC_EN``, ``PRX_FEC_CTRL.FEC_EN``). With FEC off the PCS runs exactly as
without the unit (PCS transmit and PCS receive pages) and the FEC logic is held quiet.

The encoder sits in ``vg_pcs_tx`` on ``clk_tx_pma``, the decoder in ``vg_pcs_rx`` on
``clk_rx_pma``; both are instantiated inside the PCS units (no top-level ports of their own).

Function
--------

* TX: the 32 scrambled 66-bit blocks of one 33-word gearbox pattern (slots 0..31) form one FEC
  block of 2112 bits = 33 PMA words: each block is transcoded to 65 bits, the 32 parity bits of
  the shortened cyclic (2112, 2080) code are appended, and the whole FEC block is scrambled with
  the PN-2112 sequence. The FEC path replaces the 66:64 gearbox while FEC is on; the slot pattern,
  the rate and the IPG are unchanged (32 blocks in 33 PMA words either way).
* RX: FEC block synchronization with the lock state machine, descrambling, syndrome, burst
  search by parallel error trapping, correction of every burst of up to 11 bits, error
  indication for uncorrectable blocks, and the 66-bit blocks with reconstructed sync headers to
  the PCS block lock, descrambler and decoder, which take them instead of the 64:66 gearbox
  output. Every FEC block is processed at line rate; the decoder never stalls and never drops a
  block.

Bit order and code
------------------

FEC block bits are numbered n = 0..2111 in transmission order; bit n is bit n mod 64 of PMA
word n / 64 of the FEC block (bit 0 of a PMA word is first on the line). As a polynomial bit n
is the coefficient of x^(2111-n).

* Transcoding (Clause 74, "FEC block format" and its figure of the transcoding; Annex 74A
  tables): 66-bit block k (k = 0..31) with sync bits SH.0, SH.1 and scrambled payload D0..D63
  in transmission order (``blk[0]`` = SH.0, ``blk[1]`` = SH.1, ``blk[2+i]`` = Di, as in the PCS)
  becomes the 65 bits T, D0..D63 at FEC bits 65k .. 65k+64, with T = SH.1 XOR D8. Receiver:
  SH.1 = T XOR D8, SH.0 = NOT SH.1. Block k therefore starts at bit k of FEC word k.
* Parity: p(x) = x^32 m(x) mod g(x), g(x) = x^32 + x^23 + x^21 + x^11 + x^2 + 1, m(x) the 2080
  transcoded bits (bit 0 the highest power x^2079). The parity bits are FEC bits 2080..2111,
  highest power first: FEC bit 2080 + q = coefficient of x^(31-q) of p(x), so FEC word 32 is
  {reversed p[31:0], last 32 bits of block 31}: word 32 bit 32+q = p[31-q].
* PN-2112 (Clause 74, "FEC (2112,2080) encoding", scrambling of the FEC block): the sequence of
  r(x) = 1 + x^39 + x^58 run as a generator, restarted at bit 0 of every FEC block with
  S57..S0 = 58'h2AA_AAAA_AAAA_AAAA; output o = S38 XOR S57, shifted into S0; transmitted bit n =
  FEC bit n XOR o(n). Written as a sequence: o(j) = o(j-39) XOR o(j-58) with o(-1-i) = S(i).
  The receiver XORs the same sequence from each candidate block start.
* Syndrome: s(x) = r(x) mod g(x) over the 2112 descrambled received bits; zero for a codeword.

Structure
---------

::

   clk_tx_pma (in vg_pcs_tx)
   vg_pcs_tx_pma P0 -> vg_pcs_tx_scr (P0 register: scrambled block, slot k)
        -> vg_fec_enc: transcode, shift by k, parity LFSR (65 bits per step), PN-2112 (vg_fec_pn)
        -> fec word -> vg_pcs_tx_gbx line register (selects the fec word while FEC is on)

   clk_rx_pma (in vg_pcs_rx)
   pma_rx_data -> vg_fec_dec_align (R0 word history, A1 shift by 8s, A2 shift by 0..7,
                  bit offset, word count, slip, alignment tag)
     -> vg_fec_dec_syn (S1 descramble with vg_fec_pn, S2 input matrix, S3 syndrome)
     -> vg_fec_dec_lock (lock state machine: slip, fec_lock, n / m counters)
     -> vg_fec_dec_trap (T0 initial shift, X1 16 coarse shifts, X2 128-position test,
                         X3 accumulate, X4 correction vector)
     -> vg_fec_dec_out (55-cycle delay buffer: two vg_ram_1r1w; K0 buffer output, K1
                        correction, K2 block assembly, sync header, error indication)
     -> 66-bit blocks to the PCS block lock and descrambler (vg_pcs_rx)

Modules: ``vg_fec_pn`` (PN-2112 generator, 64 bits per step; used by both sides),
``vg_fec_enc`` (encoder), ``vg_fec_dec`` (decoder top) with ``vg_fec_dec_align``,
``vg_fec_dec_syn``, ``vg_fec_dec_lock``, ``vg_fec_dec_trap``, ``vg_fec_dec_out``. Each checks at
elaboration the constants it depends on (an unmet check instantiates an undefined module).
Control state has the asynchronous reset; datapath registers load only with their enables.

Encoder ``vg_fec_enc`` (``clk_tx_pma``)
---------------------------------------

==============  ===  =====  ====================================================================
port            dir  width  meaning
==============  ===  =====  ====================================================================
clk             in   1      ``clk_tx_pma``
rst_n           in   1      datapath reset (``dp_rst_tx_pma_n``)
en              in   1      FEC on (``PTX_CTRL.FEC_EN`` through ``vg_cdc_sync2``, quasi-static);
                            low: every register of the encoder holds
in_valid        in   1      a block is in the P0 register (slots 0..31); low in slot 32
in_blk          in   66     scrambled block (P0 register of ``vg_pcs_tx_scr``), [1:0] sync
                            header, [65:2] payload, bit 0 first
in_slot         in   5      its slot k (0..31) = its block index in the FEC block
out_word        out  64     FEC word of this cycle (combinational from the P0 register and the
                            encoder's registers), registered by the line register of
                            ``vg_pcs_tx_gbx`` as ``pma_tx_data``: FEC word k in slot k, word 32
                            in slot 32
==============  ===  =====  ====================================================================

In slot k the word is (transcoded block k shifted left by k) OR (the remainder of block k-1),
XOR PN word k; in slot 32 it is the remainder of block 31 (bits 0..31) and the bit-reversed
parity (bits 32..63), XOR PN word 32. Registers: the 32-bit remainder, the 32-bit parity state
(p' = p x^65 + x^32 b_k(x) mod g, one constant matrix of 32 x 97 from the generator, restarted at
k = 0), the 58-bit PN state. The PN state steps in every cycle while ``en``, restarted at slot 0;
the first cycle after reset is slot 32 (the scrambler's valid resets low), so the pattern starts
aligned. Logic depth: one XOR (T), a five-level shift, an OR, the PN XOR (the PN word of a step
is at most three XOR levels from the state) and the line register's select; the parity matrix is
about seven XOR levels in parallel with it.

Decoder ``vg_fec_dec`` (``clk_rx_pma``)
---------------------------------------

==============  ===  =====  ====================================================================
port            dir  width  meaning
==============  ===  =====  ====================================================================
**clocks**
clk             in   1      ``clk_rx_pma``
rst_n           in   1      datapath reset (``dp_rst_rx_pma_n``)
**settings**
en              in   1      FEC on (``PRX_FEC_CTRL.FEC_EN``, quasi-static; all settings are
                            levels synchronized by ``vg_pcs_rx``); low: every register
                            holds, the buffers are not written, ``out_valid`` and ``fec_lock``
                            are low
err_ind_en      in   1      ``PRX_FEC_CTRL.ERR_IND_EN``: error indication to the PCS
bypass_corr     in   1      ``PRX_FEC_CTRL.BYPASS_CORR``: correctable blocks pass uncorrected
                            (still counted)
lock_n          in   8      ``PRX_FEC_LOCK.N_GOOD``: good blocks to lock (1..255, quasi-static)
lock_m          in   8      ``PRX_FEC_LOCK.M_BAD``: consecutive uncorrectable blocks to lose lock
                            (1..255, quasi-static)
**line**
pma_rx_data     in   64     PMA word, bit 0 first (registered by the decoder's R0)
**to the PCS**
out_valid       out  1      registered: a 66-bit block (32 in every 33 cycles while locked)
out_blk         out  66     [1:0] reconstructed sync header (or 2'b11 by error indication),
                            [65:2] payload (scrambled, as on the line without FEC)
out_idx         out  5      block index k (0..31) in its FEC block
out_phase       out  7      arrival code of the block for the RX timestamp (below)
fec_lock        out  1      registered FEC block lock as the PCS follows it: set only while
                            the output blocks are those of the locked candidate (below)
**events**
ev_corr         out  1      one-cycle pulses (registered): a FEC block was corrected (a burst
                            found; also with bypass), while locked
ev_uncorr       out  1      a FEC block was uncorrectable, while locked
ev_lock_loss    out  1      ``fec_lock`` fell
==============  ===  =====  ====================================================================

While not locked the blocks of the current candidate leave uncorrected (the PCS, held out of
lock by ``fec_lock`` low, replaces them by local-fault words).

Alignment (``vg_fec_dec_align``): R0 registers each PMA word; the 128-bit window {newest, older}
is shifted by the bit offset b (0..63) in two stages (A1 by 8 x b[5:3], A2 by b[2:0]) into
aligned FEC words, each with its index c (0..32 within the candidate FEC block) and the
alignment tag. A slip command is held until the in-flight candidate reaches word
``VG_FEC_SLIP_WORD`` = 7; that word is replaced by the first word of the new candidate, one bit
later: offset + 1 and c restarts at 0; the tag toggles. From offset 63 the new word starts at
bit 0 of the newer PMA word, so the new candidate starts one cycle later at offset 0 and the
slip cycle still sends the old candidate's word 7 (old tag; it ends no syndrome): after the
fill the aligner sends a word in every cycle, and the decoder's blocks have one cycle without a
block (word 0) in every candidate, never two in a row. A candidate therefore moves by 64 x (33 + 7) + 1 = 2561 bits = 449 mod 2112 bits per
failed test; 449 and 2112 have no common factor, so every one of the 2112 boundaries is tested
within 2112 tests (``vg_fec_dec_align`` checks the coprimality of ``VG_FEC_SLIP_WORD`` at
elaboration). A test takes 40 words while hunting: at most 2112 x 40 PMA cycles = 210 us at 25G,
524 us at 10G to find the boundary. A slip while hunting (non-zero syndrome, known 3 cycles
after the candidate's word 32) always applies at word 7 of the next candidate: the new candidate
starts 2112 + 449 = 2561 bits after the failed one. The slip after a loss of lock comes from the
search result of the m-th bad block, 23 cycles after its word 32, when the next FEC block is
past its word 7: it applies at word 7 of the FEC block after that, so the first candidate
after a loss of lock starts 2 x 2112 + 449 = 4673 bits after the start of the m-th bad block.

Syndrome (``vg_fec_dec_syn``): S1 XORs the aligned word with PN word c (``vg_fec_pn`` restarted
at c = 0) and registers the descrambled word (it also goes to the buffer); S2 registers the
32-bit contribution B w (matrix 32 x 64: bit i of the word is x^(63-i) mod g); S3 s' = A s XOR
B w (A: multiplication by x^64 mod g, 32 x 32), restarted at c = 0. At c = 32 the syndrome of the
candidate is complete, with its tag and offset.

Lock state machine (``vg_fec_dec_lock``): Clause 74 "FEC block synchronization" lock state
diagram, one evaluation per FEC block: LOCK_INIT (``en`` low or reset: not locked, counters
zero) -> TEST (hunting: a syndrome of the current tag that is zero counts one good block;
``lock_n`` consecutive good blocks set ``fec_lock``; a non-zero syndrome clears the good count
and sends a slip) -> LOCKED (each FEC block's search result of the current tag: uncorrectable
counts one bad block, any other result clears the bad count; ``lock_m`` consecutive bad blocks
clear the lock, pulse ``ev_lock_loss`` and send a slip). While hunting the test is the
syndrome (available at S3), while locked the result of the search (X4, 21 cycles later);
results with a stale tag are ignored.

``fec_lock`` (the lock the PCS follows) covers only blocks of the locked candidate, for every
``lock_n``. The output is 63 edges behind the aligner's input, so at the edge that sets the lock
on a candidate's first good FEC block (``lock_n`` = 1) the output still carries the previous
candidate: its word 16 onwards and words 0 to 6 of its next FEC block, about 24 words. The
alignment tag therefore travels with each word through the delay buffer (control bit 7) to K1,
and ``fec_lock`` rises at the lock edge if the word in K1 (which forms the next output block)
has the locked tag, else at the first edge after which it has; it falls at the edge that
clears the lock. The tag is one bit: at the lock edge K1 holds a word of the previous
candidate (24 words before the locked one starts; a candidate lasts at least 33 + 7 words while
hunting), never one of the candidate before that, whose tag equals the locked one. With
``lock_n`` of 2 or more the output has reached the locked candidate at the lock edge and
``fec_lock`` rises with the lock. ``ev_lock_loss`` pulses when ``fec_lock`` falls.

Error trapping (``vg_fec_dec_trap``): a burst of length <= 11 starting at FEC bit n is the error
polynomial e(x) = x^(2101-n) b(x), deg b <= 10, b10 the error at bit n, b0 at bit n + 10. Its
syndrome is s(x) = e(x) mod g, so b(x) = s(x) x^-(2101-n) mod g: the burst at window n is found
when T(n) = s x^(n-2101) mod g has bits [31:11] zero. Windows n = 0..2101 are tested, 128 per
cycle in 17 cycles: T0 R0 = s x^-2101 (generated 32 x 32 matrix); X1 registers the 16 coarse
values R_t x^(8a), a = 0..15 (generated matrices) and steps R_(t+1) = R_t x^128; X2 takes each
coarse value through 0..7 single shifts (x times, the LFSR step of g) to T(128t + 8a + f) and
tests all 128 windows in parallel (21-bit zero test): a window hits when bits [31:11] are zero
and bit 10 is one (the burst starts at n), or, at n = 2101 only, bits [10:0] are not all zero (a
burst inside bits 2102..2111); windows above 2101 never hit. The 128 hits are OR-encoded with
their patterns and registered; X3 keeps the hit of the block (at most one window can hit: two
bursts of 11 bits or fewer never share a syndrome, the burst-correcting property of the code;
``vg_fec_dec_trap`` is written for one hit and its bound checker asserts it) and X4 registers the
block result: corrected (syndrome non-zero, a hit), uncorrectable (syndrome non-zero, no hit),
the 75-bit correction vector (pattern reversed, shifted to n mod 64) and word n / 64, tag,
offset.

Correction and output (``vg_fec_dec_out``): the descrambled words with {valid, c, tag} enter a
delay buffer of 64 entries (``vg_ram_1r1w`` 64 x 64 data, 64 x 8 control, flops) read 55 cycles
after the write, so that word 0 of a FEC block leaves the buffer (K0) one cycle after its block
result; the result is taken as the block's result with word 0 and kept for words 1..32. K1
XORs word c with the correction vector (its low 64 bits when c = n / 64, its high 11 bits when
c = n / 64 + 1; nothing with ``bypass_corr`` or no correction). K2 assembles block k = c - 1
from corrected words c - 1 and c (k = 0..31; word 0 ends no block: the cycle without a block),
reconstructs SH.1 = T XOR D8, SH.0 = NOT SH.1, and with ``err_ind_en`` and an uncorrectable
block sets the sync header to 2'b11 in blocks 0, 8, 16, 24 and 31 (the 1st, 9th, 17th, 25th and
32nd 66-bit block), so that the PCS decodes them to /E/ and its BER monitor counts them. With
``err_ind_en`` low an uncorrectable block passes uncorrected.

Latencies
---------

In ``clk_rx_pma`` / ``clk_tx_pma`` edges, by construction (stage counts):

* TX: none added. The FEC word of slot k is registered in ``pma_tx_data`` by the same line
  register and at the same edge as the gearbox word of slot k without FEC (P1): the TX latency
  from the FIFO pop to the line is two PMA edges with FEC on or off. The target (at most 4 core
  cycles beyond the FEC framing) is met by construction.
* RX, decoder: ``out_blk`` of block k is registered 63 edges after R0 registers the PMA word
  that holds FEC bit 64k of its FEC block (the first bit of block k is FEC bit 64k + k, in that
  word or the next): A1, A2 of FEC word k + 1 at +3, +4; S1 +5; buffer 56; K1 +62; K2 +63.
* RX, PCS: with FEC on the PCS stages D1, C1, C2, H, O follow: ``prx_*`` 68 edges after that R0
  edge (69 for block 31, which waits in H over the cycle without a block), against 8 edges after
  the word holding the first bit without FEC (7 after the completing word). Added latency: 60 or
  61 PMA edges: 61 x 2.482 ns = 151 ns at 25G (59 core cycles), 61 x 6.206 ns = 379 ns at 10G.
  Target: two FEC block times plus 16 core cycles = 66 T_p + 16 T_c = 205 ns at 25G, 451 ns at
  10G. No make target measures these yet.
* Search: the block result is registered 23 edges after S1 registers FEC word 32 (S2, S3, T0,
  17 X1 cycles, X2, X3, X4).

Timestamps
----------

The reference points of the time-stamp unit page stay: the TX departure is the PMA edge at which
the SerDes takes the word holding the first bit of the marked block plus b UI, b its bit
position in that word; the RX arrival is the R0 edge of the word holding the first bit of the
/S/ block plus p UI. With FEC on the first bit of a block is its transcode bit T.

* TX: the record's ``ptx_ts_phase`` is the bit position of the block's first bit: 2k without
  FEC, k with FEC (slot k, word k). The departure is the pop edge plus two PMA edges plus
  ``ptx_ts_phase`` UI, as without FEC; the time-stamp unit takes the slot as
  ``ptx_ts_phase / 2`` without FEC and ``ptx_ts_phase`` with FEC (``ptx_fec_en``), and the
  one-step estimate adds k UI instead of 2k for the predicted slot k, 65 UI instead of 66 for
  each block it counts late, and 32 UI more for the late block that follows block 31 across
  the parity word (time-stamp unit page, "TX egress estimate").
* RX: with FEC on ``prx_sof_phase`` carries the decoder's arrival code
  ``out_phase`` = b + k + 33 for k = 0..30 and b for k = 31 (b the candidate's bit offset:
  FEC bit 0 is bit b of its PMA word). The arrival is then ``t_e - (64 x 72 + 33 -
  prx_sof_phase) UI`` with ``t_e`` as on the time-stamp unit page (72 = 68 PMA edges in pcs_rx
  from the R0 edge of the word holding FEC bit 64k, plus the rate adapter's 4). The code folds
  the word holding the first bit (bit 64k + k lies in the same PMA word as bit 64k when
  b + k < 64, else in the next) and block 31's extra edge in H into one 7-bit value
  (0..127). The time-stamp unit selects this form with ``prx_fec_en``
  (``VG_TSU_RX_PMA_EDGES_FEC`` = 72, ``VG_TSU_RX_FEC_OFS`` = 33).

Both forms hold at any FEC block position and offset, and at +-100 ppm (the counts are in PMA
edges, timed by the same crossings as without FEC). The TSU error budget is unchanged.

Registers
---------

pcs_tx window: ``PTX_CTRL.FEC_EN`` ([1]). pcs_rx window: ``PRX_FEC_CTRL`` (0x040: [0] FEC_EN,
[1] ERR_IND_EN, [2] BYPASS_CORR), ``PRX_FEC_LOCK`` (0x044: [7:0] N_GOOD reset 4, [15:8] M_BAD
reset 8; a write with a zero field gives PSLVERR and changes nothing), ``PRX_FEC_ABILITY``
(0x048, RO: [0] FEC ability, [1] error indication ability, both ``HAS_FEC``),
``PRX_FEC_STATUS`` (0x04C, RO: [0] FEC block lock, synchronized), counters
``PRX_FEC_CORRECTED`` (0x050), ``PRX_FEC_UNCORRECTED`` (0x054), ``PRX_FEC_LOCK_LOSSES`` (0x058).
Interrupt causes: [21] FEC_LOCK_LOSS (``fec_lock`` fell), [22] FEC_UNCORR (an uncorrectable FEC
block while locked). Details in the register map.

* ``PTX_CTRL.FEC_EN`` and ``PRX_FEC_CTRL.FEC_EN`` are quasi-static: changed only while the
  datapath is held in soft reset (``MAC_CTRL.SOFT_RST``), like the speed. ``N_GOOD`` and
  ``M_BAD`` likewise. They cross to the PMA domains as levels through ``vg_cdc_sync2``.
  ``ERR_IND_EN`` and ``BYPASS_CORR`` may change at any time: they are synchronized levels,
  sampled by each FEC block as it leaves the buffer (K0, word 0).
* Counters: 32 bits, saturating at all ones, cleared by a write (the map's ``RC`` rule) and by
  the datapath reset. ``PRX_FEC_CORRECTED`` counts FEC blocks with a burst found (corrected, or
  passed with ``BYPASS_CORR``), ``PRX_FEC_UNCORRECTED`` FEC blocks found uncorrectable, both
  only while ``fec_lock``: the meaning of the Clause 45 BASE-R FEC corrected-blocks and
  uncorrected-blocks counters. The Clause 45 counters are recalled as cleared on read; this
  design keeps the map's write-to-clear rule.
* Events: the PMA side counts ``ev_corr``, ``ev_uncorr``, ``ev_lock_loss`` in a
  ``vg_pcs_rx_evacc`` (three 8-bit deltas through ``vg_cdc_handshake``), as the other PCS RX
  counters; a delta word with a non-zero lock-loss or uncorrectable count pulses the cause.

Power
-----

The FEC runs on the PCS clocks, never gated (as the PCS). With FEC off (``en`` low) no FEC
register loads: the encoder's remainder, parity and PN state hold, the decoder's R0, aligner,
syndrome, search and output registers hold and the buffers are not written; the PCS gearboxes
run as without the unit. With FEC on the TX gearbox's remainder holds zero; the RX gearbox
keeps running (its output is not used).

Constants and their confirmation
--------------------------------

================================  ==========================================================
constant                          status
================================  ==========================================================
g(x), (2112, 2080), parity order  confirmed against public descriptions (one public check
                                  reproduces the Annex 74A parity); not checked against the
                                  Annex 74A tables here
FEC block of 32 x 65 + 32 bits    confirmed against public descriptions
T = SH.1 XOR D8                   confirmed against public descriptions checked with Annex
                                  74A; one vendor overview says T = SH.1 only (not used)
PN-2112 seed and restart          confirmed against public descriptions
burst correction up to 11 bits    confirmed against public descriptions
lock n = 4, m = 8 (reset values)  not confirmed (registers; one public model uses 2 and 8)
error indication blocks 1, 9,     not confirmed (recalled)
17, 25, 32, header 2'b11
counter registers 1.172, 1.173    not confirmed (recalled): meaning used, Clause 45 addresses
and clear on read                 not used (the map has its own offsets), write-to-clear
ability/control 1.170, 1.171      not confirmed (recalled): bits provided in the pcs_rx
                                  window
================================  ==========================================================

Synthesis
---------

``make synth CFG=sensor`` on commit bd16322, before the decoder's alignment slip change
(5772559), its lock change (33e2427) and the later PCS and time-stamp commits (later runs and
the decoder stages' layouts: "Synthesis and layout", "Results"; slow corner, before placement,
ideal clocks): the
sensor port has 274,059 cells and 47,164 flops ("Results" gives 234,941 and 40,657 for commit
ad12af5, before the FEC). Worst setup slack of the paths ending in each FEC module, from
an OpenSTA query on that netlist (the report's ``worst_per_unit`` section names the PCS units,
which hold the FEC): ``vg_fec_enc`` +1790.3 ps (``clk_tx_pma``), ``vg_fec_dec_align``
+1696.4 ps (from the ``pma_rx_data`` port), ``vg_fec_dec_syn`` +1858.0 ps, ``vg_fec_dec_lock``
+1520.2 ps, ``vg_fec_dec_trap`` +1687.5 ps, ``vg_fec_dec_out`` +1717.7 ps (``clk_rx_pma``);
``vg_pcs_tx_gbx`` with the FEC word select +1775.6 ps. The per-unit worst of the report:
pcs_tx +907.1 ps (``clk_core``), +1648.3 ps (``clk_tx_pma``, the ``pma_tx_data`` port);
pcs_rx +991.2 ps (``clk_core``), +1155.0 ps (``clk_rx_pma``, the BER monitor's timer). The
worst ``clk_core`` path of the design, +475.2 ps, is shared by the RX timestamp's widened
unit-interval product (``vg_tsu_rxts``) and the RX MAC's CRC.

Checks
------

``vg_fec_dec_trap`` is written for at most one hit per FEC block (one-hot OR encoding of the
128 hits of a cycle, one kept per block); a bound checker (``dv/sva/fec``) asserts that at most
one window hits per cycle and per block. The buffer read address is a fixed offset from the
write address (``VG_FEC_BUF_LAT``), checked at elaboration against the search latency.
