TX framer ``vg_txfr``
=====================

Folder ``rtl/txfr`` (file list ``rtl/txfr/txfr.f``), implementation constants in
``rtl/include/vg_tx_impl.vh``. The framer sits in the TX line section between the merge and the
PCS encoder. It takes the mPacket word stream of the merge, computes the CRC-32 with one running
context per MAC, pads short frames, appends the FCS (or the mCRC on a cut and on verify and
respond mPackets), wraps each mPacket in preamble and SFD/SMD (six preamble octets, SMD-C and
frag_count for a continuation), places /S/ on lane 0 or 4 with the deficit idle count, ends each
mPacket with /T/ (or /E/ for an aborted frame) and sends idles between frames. A fault stage on
the ungated core clock, at the framer's output, puts remote-fault ordered sets in place of idle
words while the RS fault state asks for them (section "Fault reaction"). Beside the line it
raises the timestamp request and end records for the time-stamp unit and applies the one-step
updates of Layer-2 PTP event messages (the residence time into the correctionField, and the
origin time of a Sync into originTimestamp) so that the CRC covers them, and its
PAUSE/PFC generator offers MAC control frames to the merge from a register request and from the
automatic flow-control levels of the RX classifier. It gives one statistics event per frame,
which the statistics unit counts.

Parameters
----------

=============  =======  ===========================================================
parameter      default  meaning (checked at elaboration)
=============  =======  ===========================================================
NUM_CLASSES    8        traffic classes, 2 to 8: width of ``rxc_fc_xoff``
=============  =======  ===========================================================

The framer carries the class number of each frame (3 bits); the PFC frame always has the eight
time fields of IEEE 802.1Qbb, and classes at or above ``NUM_CLASSES`` never raise XOFF.

Ports
-----

====================================  ===  =====  ========================================================
port                                  dir  width  meaning
====================================  ===  =====  ========================================================
**clock and resets**
clk_core                              in   1      TXFR gated core clock (power page, "Clock gating")
clk_core_aon                          in   1      ungated core clock: the fault stage only
dp_rst_core_n                         in   1      datapath reset: pipeline, frame state, DIC,
                                                  timestamp state, flow-control generator state
rst_core_n                            in   1      register reset: configuration registers
pwr_run_txfr                          in   1      TXFR has a clock edge at the end of this cycle
txfr_idle                             out  1      idle flag, registered ("Clock gating")
txfr_fc_auto_en                       out  1      ``TXFR_FC_CTRL.AUTO_EN`` (a register on the TXFR
                                                  clock: holds while closed); only while it is set
                                                  does ``rxc_fc_xoff`` act in the framer
**line section enable, from pcs_tx**
ptx_col_en                            in   1      the line section advances (registered in pcs_tx)
**mPacket stream from txmm**
txmm_valid                            in   1      word valid
txfr_ready                            out  1      framer takes the word; from framer registers only
txmm_data                             in   64     octets
txmm_nbytes                           in   4      valid octets, 8 except on eop
txmm_sop                              in   1      first word of an mPacket
txmm_eop                              in   1      last word of an mPacket
txmm_smd                              in   8      with sop: SFD or SMD octet
txmm_cont                             in   1      with sop: continuation fragment
txmm_fcnt                             in   8      with sop and cont: frag_count octet
txmm_pmac                             in   1      preemptable MAC (CRC context select)
txmm_final                            in   1      with eop: append FCS (1) or mCRC (0)
txmm_err                              in   1      with eop: end with /E/
txmm_tscmd                            in   2      timestamp command (sop of the first mPacket)
txmm_tsid                             in   8      timestamp ID (sop of the first mPacket)
txmm_class                            in   3      class (sop of the first mPacket)
txmm_fc                               in   1      with sop: the mPacket is this framer's control frame
**control frame source, to txmm**
txfr_fc_valid                         out  1      word valid (register)
txmm_fc_ready                         in   1      merge takes the word
txfr_fc_data                          out  64     octets (register)
txfr_fc_nbytes                        out  4      valid octets: 8, and 4 on the last word
txfr_fc_sof                           out  1      first word of the frame
txfr_fc_eof                           out  1      last (eighth) word of the frame
**flow control, from rxcls**
rxc_fc_xoff                           in   NC     per class: queue fill at or above its XOFF threshold
**PTP time and timestamps, tsu**
tsu_tx_egress_sec                     in   48     egress time of the word in the PTP stage: seconds
tsu_tx_egress_ns                      in   30     nanoseconds within the second
tsu_tx_egress_fns                     in   16     fraction of a nanosecond (2^-16 ns)
txfr_ts_req                           out  1      one cycle: SFD/SMD-S word of a timestamped frame in
                                                  the PTP stage
txfr_ts_cmd                           out  2      with req: ``VG_TSCMD_TWO_STEP``, ``_ONE_STEP``
                                                  or ``_ORIGIN``
txfr_ts_id                            out  8      with req: timestamp ID
txfr_ts_pmac                          out  1      with req or end: the frame's MAC
txfr_ts_end                           out  1      one cycle: that MAC's timestamped frame has ended
txfr_ts_status                        out  2      with end: ``VG_TXTS_ABORTED``, ``VG_TXTS_NOT_PTP`` bits
**internal XGMII to pcs_tx**
txfr_xgd                              out  64     data: the output register through the fault
                                                  select (one gate level); advances on
                                                  ``ptx_col_en``
txfr_xgc                              out  8      control, likewise
txfr_ts_mark                          out  1      this word carries the /S/ of a frame with a
                                                  timestamp command (two-step, one-step or
                                                  origin)
**fault reaction, from rxra**
ra_rs_tx                              in   2      ``VG_RS_TX_NORMAL``, ``_SEND_RF``, ``_SEND_IDLE``;
                                                  registered in the fault stage (``clk_core_aon``)
**statistics events**
txfr_st_valid                         out  1      one cycle per frame, at its last word
txfr_st_len                           out  14     octets DA to FCS (padding included)
txfr_st_class                         out  3      the frame's class
txfr_st_flags                         out  16     ``VG_STF_*``
txfr_st_vec                           out  8      with ``VG_STF_PFC``: the class-enable vector
**core register bus**
rb_req_txfr                           in   1      request to this window
rb_wr                                 in   1
rb_addr                               in   12
rb_wdata                              in   32
rb_lock                               in   1      no lockable register in this window: not used
txfr_rb_ack                           out  1      one cycle after the request
txfr_rb_rdata                         out  32     read data with the ack, zero otherwise
txfr_rb_err                           out  1      undefined offset
====================================  ===  =====  ========================================================

Enable fan-out and the hold register
------------------------------------

``ptx_col_en`` is a register output of pcs_tx. Inside the framer it drives only the output
register (word, idle flag and ``txfr_ts_mark``), the pause-quantum counter of the
flow-control generator, and five copies of itself one cycle later (``adv_*_q``, each a
``vg_txfr_en_flop`` instance), one per group of stages (slot scheduler with the PTP stage, CRC,
token registers with the one-step update, RS formation, hold register and output select). In
the fault stage (``clk_core_aon``) it drives the word's fault-state register and a sixth copy
(``adv_flt_q``) for that stage alone.
Synthesis note: Yosys ``read_slang`` flattens the design by default and ``opt`` then merges the
identical flops into one. The copies stay apart only if the synthesis script keeps
``vg_txfr_en_flop`` as its own module (``read_slang --best-effort-hierarchy`` and
``setattr -mod -set keep_hierarchy 1 vg_txfr_en_flop`` before ``flatten`` did so in a Yosys
run); otherwise the single flop's net is left to the placer's buffering.
Every pipeline stage loads on its copy of ``adv``: a slot of the framer pipeline is the cycle
after a ``ptx_col_en``.

The hold register and an output select take the one-cycle lag. The pipeline makes one word per
``adv`` cycle (the cycle after each ``ptx_col_en``, ``adv`` = ``ptx_col_en`` one cycle late)
and the output register takes one per ``ptx_col_en``:

* a cycle with both ``adv`` and ``ptx_col_en`` (at 25G nearly every cycle): the output register
  takes the word S3 makes in that cycle (bypass);
* ``adv`` without ``ptx_col_en``: the word S3 makes goes into the hold register;
* ``ptx_col_en`` without ``adv`` (the cycle before was one without ``ptx_col_en``): the output
  register takes the hold register.

The hold register loads on every ``adv``, so in a cycle with ``ptx_col_en`` and no ``adv`` it
holds the word of the last ``adv`` cycle, and that cycle had no ``ptx_col_en`` (else ``adv``
would be high now): it is the word not yet sent, and no word is lost or sent twice. The output
select is ``adv`` (its own copy), a register, so the path is S3's logic and one 2:1 select into
the output register. A loaded flag (reset) makes the hold register read as the idle word before
its first load: the first ``ptx_col_en`` after reset has no ``adv`` and sends idles.

Structure and pipeline
----------------------

Modules: ``vg_txfr`` (top, token registers, hold register, output register),
``vg_txfr_en_flop`` (one enable copy), ``vg_txfr_fault`` (fault stage on ``clk_core_aon``:
registered RS state, word substitution), ``vg_txfr_sched``
(S0: slot scheduler, padding, DIC, statistics event), ``vg_txfr_crc`` (S1 and S2: CRC
contexts, candidates, final-word selection, one-step CRC correction), ``vg_txfr_crc_step``
(combinational CRC-32 over a fixed number of octets), ``vg_txfr_ptp`` (PTP stage: timestamp
records, PTP event message recognition, the originTimestamp override), ``vg_txfr_ptp_add``
(the residence arithmetic of the correctionField, the new octets and their CRC correction
term),
``vg_txfr_rs``
(S3: FCS insertion, preamble, /T/, /E/, lane alignment, idle flag, timestamp mark),
``vg_txfr_fc`` (PAUSE/PFC generator), ``vg_txfr_regs`` (register window).

=====  ================================================================================
stage  function (each loads on ``adv``)
=====  ================================================================================
S0     slot scheduler: each slot is an idle slot, a preamble slot or a data slot. A data
       slot takes the merge word (``txfr_ready``) or makes a padding word; the eop word is
       masked to its valid octets and, for a short frame, extended. At the last word the next
       start slot and lane are computed (DIC). Per-MAC frame length, class and DA/Ethertype
       flags. The S0 token register is the **PTP stage**: the timestamp request is raised in
       the ``adv`` cycle in which it holds the preamble word.
S1     CRC-32: the eight candidates over octets 0..k-1 (k = 1..8) of the word, from the MAC's
       running context (all ones at the start of a new frame), XORed with the one-step
       correction term in the one slot where it applies; the eight-octet candidate is the new
       running context of a non-final word. Candidates are registered on eop only.
S2     final-word selection: the candidate of the word's octet count, registered. On a cut
       (eop, not final) it becomes the MAC's running context for the continuation. The token
       register of S2 takes the one-step octets in place of the original correctionField and
       reserved field.
S3     RS formation, frame-relative word: preamble word, data, last word with FCS (or mCRC, or
       /E/ x4) and /T/, the spill word of an FCS/T past lane 7, idles. Then the lane
       alignment (below), the idle flag of the aligned word (all eight lanes /I/) and the
       timestamp mark. The result goes to the output select (and the hold register).
OUT    on ``ptx_col_en``: S3's word of this cycle when ``adv`` is high, else the hold
       register, into the output register (word, idle flag, ``txfr_ts_mark``).
FLT    fault stage, ``clk_core_aon``, no register in the word path: the output register's
       word, or two remote-fault ordered sets in place of an idle word (section "Fault
       reaction"), on ``txfr_xgd``/``txfr_xgc``.
=====  ================================================================================

Latency: a merge word taken in the cycle after the n-th ``ptx_col_en`` (the cycle with
``txfr_ready`` high) is on ``txfr_xgd`` after the (n+4)-th ``ptx_col_en`` edge (S0, S1, S2, and
S3 with the output select or the hold register; the fault stage adds no register) and is taken
by the encoder at the (n+5)-th.
Octets that a lane-4 start moves into the next word are one ``ptx_col_en`` later. The preamble
word goes out one word before the first data word. Time stamping, the one-step updates and the
flow-control generator add no stage and no cycle to this path: the correctionField and
reserved octets replace the original ones in the S2 token register and the CRC is corrected by
linearity, and the originTimestamp octets replace merge octets as S0 is loaded (section
"One-step").

Latency budget of the cut-through express latency (the requirement: at most 32 core cycles from
the first AXI4-Stream beat to the first 66-bit block; the whole-chip figure and the other
units' shares are on the PCS transmit page, "Latencies"): at 25G, 4 ``clk_core`` cycles from
the first cycle of ``txmm_valid`` with the sop word (the scheduler's start decision, S0) to the
preamble word with /S/ on ``txfr_xgd``: S0, S1, S2 and S3 with the output register. The
preamble word is built from the sop word's fields and does not wait for the CRC; S1 and S2
carry it only to keep the word order. Design values from the pipeline: no make target
measures the framer's share on its own; ``make test-tx_ct_latency`` measures the whole path.

Slot scheduler and line rate
----------------------------

A slot is one output word. In a preamble slot the merge is not read; in the data slots the
merge word (or a padding word) is taken, one per slot, without a gap until the mPacket's last
word; then idle slots follow until the next start. ``txfr_ready`` is
``adv_q && (state_q == DATA)``: a function of framer registers only. The decision to start is
taken in the idle slot at the earliest start position if the merge shows ``txmm_valid`` and
``txmm_sop`` and the RS state (``ra_rs_tx`` registered in the fault stage) is normal; the sop
word is taken in the following slot. ``txfr_ready`` is high only in a cycle that follows a
``ptx_col_en``, so the framer never needs a word more often than one per ``ptx_col_en``, and it
never stalls the merge inside an mPacket.

End position: the mPacket's last word (after padding) has k valid octets; with the frame's
start lane s (0 or 4) the /T/ lies at octet t = s + k + 4 of the output word of the last data
slot D (counting the first octet of that word as 0). The end position e is t, except after an
mPacket ended with /E/ (``txmm_err``): there the /T/ follows a control octet in its word
unless t is a multiple of 8, and the 64b/66b encoder sends such a word as an error block (no
block type carries /E/ before /T/; IEEE 802.3 Clause 49, 64B/66B transmission code), so the
line shows /E/ up to the end of that word and no /T/. For such an end e is t rounded up to a
multiple of 8 (the first octet after the error block; t <= 16, so e <= 16). The gap on the
line is then counted from the first octet that follows the mPacket on the line, as for every
other end, and the /T/ on ``txfr_xgd`` lies 1 to 7 octets before e.
The next /S/ lies at octet p of that word
(p = e + gap, a multiple of 4): its slot is D + p/8 (a shift, no divide) and its lane is 4 if
bit 2 of p is set. Since e >= 5 and the gap >= 9, p >= 16: there is always at least one idle
slot after the last data slot, which is the slot where an FCS or /T/ that passes lane 7 goes
out.

A frame that is not ready at the earliest start position starts at lane 0 of a later slot
(the gap is then at least four octets longer than the minimum) and the deficit count is reset
to zero.

Deficit idle count
------------------

IEEE 802.3 Clause 46 (RS, 10 Gb/s), deficit idle count. G0 = ``TXFR_CTRL.IPG`` (values below 12
act as 12) is the nominal gap in octets from the /T/ (included) to the next /S/ (excluded);
``dic`` (0..3) is the deficit. With m = (e + G0) mod 4:

* m = 0: gap G0, ``dic`` unchanged.
* m != 0, ``DIC_EN`` and ``dic + m <= 3``: gap G0 - m (idles deleted), ``dic += m``.
* otherwise: gap G0 + 4 - m (idles inserted), ``dic -= 4 - m`` when ``DIC_EN`` (never below
  zero: the condition above failed, so ``dic >= 4 - m``).

With G0 = 12 each gap is 9 to 15 octets and the gaps of any run of frames average 12 within
three octets, because ``dic`` stays in 0..3. Without ``DIC_EN`` every gap is rounded up
(12 to 15 octets). The rule is the same after every mPacket: express frames, the fragments of
a preempted frame, verify and respond mPackets, the framer's own control frames and mPackets
ended with /E/ (an underrun, a host error, the one-word continuation that ends a suspended
frame after a link failure; e as in "Slot scheduler and line rate") all keep the minimum
average gap to the next mPacket. After an /E/ end e is a multiple of 8, so with G0 = 12 the gap
from e is 12 octets whatever ``dic`` holds.

Padding and FCS
---------------

* Padding applies to the final mPacket of a frame that is not a continuation: a frame of fewer
  than 60 octets is extended with zero octets to 60 before the FCS. The eop word is masked to
  its valid octets; its octet count becomes 8 and the scheduler makes the padding words in the
  following slots (a padded frame always ends with word 7 holding 4 octets). A frame ended with
  ``txmm_err`` is padded the same way before its /E/ octets. Verify and respond mPackets
  (60 octets from the merge, ``txmm_final`` low) and the control frames of the generator (60
  octets) need no padding.
* CRC-32: the IEEE 802.3 FCS polynomial in the reflected form used by zlib (octet 0 first, bit 0
  of each octet first), initial value all ones. The FCS octets 0..3 are bits [7:0] .. [31:24] of
  the complemented CRC register, i.e. the value Python's ``zlib.crc32`` returns for the frame,
  least significant octet first.

Preemption: continuation, mCRC and CRC contexts
-----------------------------------------------

The merge decides the cuts (TX MAC merge page); the framer forms each mPacket from its sop
fields:

* Start of an mPacket that is not a continuation: /S/, six 0x55, then ``txmm_smd`` (SFD 0xd5
  for an express frame or a preemptable frame without merge, SMD-S0..3, SMD-V or SMD-R).
* Continuation (``txmm_cont``): IEEE 802.3 Clause 99, mPacket format: six preamble octets (the
  first of them is the /S/ on the XGMII), the SMD-C octet ``txmm_smd`` and the frag_count octet
  ``txmm_fcnt``: /S/, five 0x55, SMD-C, frag_count. The framer sends the codes it is given; the
  merge chooses them.
* CRC context per MAC: a frame that is not a continuation starts from all ones; every word that
  is not an mPacket's last word writes the running value back to its MAC's context; a cut (last
  word, ``txmm_final`` low, not verify/respond) writes the value after its last octet. A
  continuation starts from the context saved at the cut of its MAC, so the FCS of the final
  fragment is the FCS of the whole frame. Express frames between the fragments use the express
  context only; the preemptable context is left alone for as long as the frame stays
  suspended. Hazard: a continuation's first word reaches S1 at least three slots after its cut
  left S1 (at least one idle slot and the preamble slot lie between), and S2 writes the context
  one slot after S1, so the continuation reads the value of the cut.
* Verify and respond mPackets (SMD-V, SMD-R, 60 zero octets from the merge, ``txmm_final`` low)
  start from all ones and run on the express context whatever their ``txmm_pmac``: that context
  is free between mPackets because express frames are never cut, so a suspended preemptable
  frame's context is left alone; they never save a context. They get the mCRC.
* mCRC (IEEE 802.3 Clause 99, MAC merge sublayer, mCRC): the CRC of all octets of the frame
  sent so far, computed as for the FCS (IEEE 802.3 Clause 3, frame check sequence field), with
  the CRC value XORed with 32'h0000FFFF before it is complemented. Complementing and the XOR
  commute, so the mCRC is the FCS of the octets so far with its last 16 bits inverted: the
  constant is written with the coefficient of x^31 as its most significant bit, as the FCS is
  in Clause 3, and the x^31 coefficient is the first bit sent, so the ones of 0x0000FFFF fall on
  the last two FCS octets sent (octets 2 and 3). In the zlib form used here the mCRC is
  ``crc32(frame octets so far) ^ 0xFFFF0000`` (``VG_TX_MCRC_MASK``). The standard's text was not
  among the reference documents available for this page: the rule above is the reading of the
  specification given for this block, and the reference model must take its definition from
  the standard; a difference changes only that constant.
* An mPacket ended with ``txmm_err`` carries four /E/ control octets in place of the FCS or
  mCRC, then /T/; the encoder turns the block into an error block (and the block holding the
  /T/, unless the /T/ is in lane 0; the next start counts from that block's end, "Slot
  scheduler and line rate"). A frame whose final mPacket ends so is an event with ERR
  (``TX_FRAMES_ERR`` of the statistics unit).

RS formation and alignment buffer
---------------------------------

S3 builds the frame-relative word of each slot, lane 0 first:

=================  ============================================================================
slot               frame-relative word
=================  ============================================================================
preamble           /S/, six 0x55, SFD/SMD; for a continuation /S/, five 0x55, SMD-C, frag_count
data               the eight data octets
last data (k)      octets 0..k-1, four FCS (or mCRC, or /E/) octets, /T/, idles; what passes lane
                   7 is kept as the spill word (k >= 4)
idle               the spill word if one is kept, else eight /I/
=================  ============================================================================

Alignment buffer: a four-lane hold register and the current shift. With shift 0 the output word
is the frame-relative word and the hold register is loaded with idles. With shift 4 the output
word is ``{frame-relative lanes 0..3 in lanes 4..7, hold in lanes 0..3}`` and the hold register
takes frame-relative lanes 4..7. A preamble slot sets the shift to the start lane computed by
the scheduler. The shift changes only in a preamble slot, and the end-position rule above places
a preamble at lane 4 only where lanes 0..3 of that word are idle, and at lane 0 only where the
hold register holds idles, so no octet is lost or duplicated at a change. A lane-4 start costs no
slot: the scheduler counts it in the octet position of the next start, so the merge is never
stalled inside an mPacket.

Fault reaction
--------------

The RS fault reaction (IEEE 802.3 Clause 46, link fault signalling: send remote fault while
local fault is received, idles while remote fault is received) is split so that it needs no
edge of the TXFR clock:

* Start gating, in the scheduler (TXFR clock). While the RS state is not ``VG_RS_TX_NORMAL``
  the scheduler starts no mPacket; a frame or fragment in progress runs to its end and the
  merge holds the rest. A start that the RS state prevents is a late start: the first mPacket
  after the fault starts at lane 0 of a later slot and the deficit idle count restarts at zero
  (sections "Slot scheduler and line rate" and "Deficit idle count").
* Word substitution, in the fault stage ``vg_txfr_fault`` on ``clk_core_aon``, at the framer's
  output. While the RS state of a word (below) is ``VG_RS_TX_SEND_RF`` and the word is all idle
  (eight /I/, the idle flag registered beside the output register), ``txfr_xgd``/``txfr_xgc``
  carry two remote-fault ordered sets in its place (``VG_TX_RF_WORD_D``/``_C``: /Q/ in lanes 0
  and 4, 0x00, 0x00, 0x02 in lanes 1..3 and 5..7). In every other case, ``VG_RS_TX_SEND_IDLE``
  included, the framer's word passes unchanged; between frames it is the idle word. A word
  that carries a frame octet, /T/ or /S/ (a frame's last word, the spill word of an FCS or /T/
  past lane 7, a lane-4 start word) is never replaced, so a change acts at a frame boundary and
  never cuts a frame. ``txfr_ts_mark`` is never set on an idle word and passes unchanged.

Registers of the fault stage (``clk_core_aon``, datapath reset):

==============  ==========================================================================
register        function
==============  ==========================================================================
rs_mode_q       ``ra_rs_tx``, loaded in every cycle (reset ``VG_RS_TX_NORMAL``): the RS
                state. The scheduler reads it too, so the first edge of a reopened framer
                sees the state of the cycle before, never one from before the close.
adv_flt_q       ``ptx_col_en`` one cycle late (``vg_txfr_en_flop``): while the framer runs it
                equals the framer's ``adv`` copies.
hold_rf_q       on ``adv_flt_q``: ``rs_mode_q`` is send remote fault. The state of the word
                that S3 makes in that cycle, which the hold register takes.
word_rf_q       on ``ptx_col_en``: ``hold_rf_q`` when ``adv_flt_q`` is low, else ``rs_mode_q``
                is send remote fault. The state of the word loaded into the output register in
                the same edge (S3's word, or the hold register's).
==============  ==========================================================================

The RS state of a word is therefore the value ``rs_mode_q`` held in the ``adv`` cycle in which
S3 made the word: the cycle of the ``ptx_col_en`` edge that loads it when ``adv`` is high in
it, else the last ``adv`` cycle before (the word then came from the hold register). Before the
hold register's first load after reset the output register takes the idle word and
``hold_rf_q`` is at its reset value, so those words are sent as idles. Equivalently, with the
framer running, ``txfr_xgd``/``txfr_xgc`` carry bit for bit the words that a substitution in S3
itself would give: the aligned idle word replaced by the remote-fault word when ``rs_mode_q``
of that cycle is send remote fault, before the hold register and the output register take it.
A change of ``ra_rs_tx`` in cycle t is in ``rs_mode_q`` from cycle t+1; it acts on the first
word that S3 makes from cycle t+1 on (in a cycle with ``adv`` and ``ptx_col_en``, at 25G
nearly every cycle, the word loaded at the edge ending cycle t+1; otherwise the word made in
the first ``adv`` cycle at or after t+1, loaded at the first ``ptx_col_en`` edge at or after
that cycle), and on the scheduler's start decision in cycle t+1.

Closed framer: the stage presents what a running framer would present. The framer closes only
after ``txfr_idle`` (section "Clock gating"): no mPacket in progress, the S0 to S2 tokens idle,
S3 emptied, the hold and output registers holding the idle word without a mark, no merge word.
While it is closed its registers hold, so the output register presents the idle word with its
idle flag set in every column. A running framer in the same state with no merge word makes
idle slots, and its output register takes the idle word with the idle flag set at every
``ptx_col_en``: the same words. A merge word is never taken while the framer is closed
(``txfr_ready`` is masked); its mPacket starts once the framer runs, as a late start, and only
while the RS state is normal. The fault stage runs on
``clk_core_aon``: ``rs_mode_q``, ``adv_flt_q``, ``hold_rf_q`` and ``word_rf_q`` follow
``ra_rs_tx`` and ``ptx_col_en`` in every cycle as they would beside a running framer, so
``txfr_xgd``/``txfr_xgc`` carry the remote-fault word in every column while the RS state is send
remote fault and the idle word otherwise, exactly as from a running framer between frames.

Timing: the select is ``word_rf_q AND idle flag``, both registers, into a 2:1 select against a
constant: one AND-OR (or OR-AND) cell per bit, no register, in front of the encoder's first
stage, which classifies the lanes of ``txfr_xgd``/``txfr_xgc`` in the same cycle (PCS transmit
page). The word's idle flag is compared in S3 on the aligned word and carried through the hold
register and the output select, so no compare lies after the output register. Timed in the
sensor-port configuration on the RTL of commit 77fa9b8, before the PCS transmit unit's BASE-R
FEC and later PCS commits (``make synth CFG=sensor``, slow corner before placement): the
path ends in the PCS transmit unit, whose worst endpoint had +869.3 ps (section "Timing").

Timestamps
----------

A frame is timestamped when the sop of its first mPacket (not a continuation, not verify or
respond) carries ``txmm_tscmd`` two-step, one-step or origin (every code but
``VG_TSCMD_NONE``).

* PTP stage and lead: the PTP stage is the S0 token register. ``txfr_ts_req`` is high in the
  ``adv`` cycle in which S0 holds the preamble word of a timestamped frame (one cycle, also at
  10G where the word stays in S0 for several cycles), with ``txfr_ts_cmd``, ``txfr_ts_id``
  and ``txfr_ts_pmac`` of the frame; the framer latches ``tsu_tx_egress_sec``, ``_ns`` and
  ``_fns`` at the edge ending that cycle. In that cycle ``txfr_xgd`` holds the word of the last
  ``ptx_col_en`` edge, and the preamble word is loaded into ``txfr_xgd`` at the third
  ``ptx_col_en`` edge after it, counting the edge that ends the ``txfr_ts_req`` cycle when
  ``ptx_col_en`` is high in it: ``VG_TXFR_PTP_LEAD`` = 3 (S1, S2, S3 with the output select or
  the hold register). The lead is the same at 25G and at 10G because every stage advances on
  ``adv``. For a frame that starts on lane 4 the /S/ is in lanes 4..7 of that word, which is
  the word carrying it (the 66-bit block with /S/ in lane 4); for a lane-0 start it is lanes
  0..3.
* ``txfr_ts_mark`` is set on the output word that carries that /S/.
* ``txfr_ts_end`` is high in the ``adv`` cycle in which S0 holds the last word (after padding)
  of the final mPacket of a timestamped frame of MAC ``txfr_ts_pmac``, ``VG_TXFR_PTP_LEAD``
  column enables before that word is on ``txfr_xgd``. ``txfr_ts_status``:
  ``VG_TXTS_ABORTED`` when that mPacket ends with ``txmm_err`` (/E/), ``VG_TXTS_NOT_PTP`` when
  the command was one-step or origin and the frame was not updated (below). A request and an end never
  fall in the same cycle (they come from a preamble token and a data token of S0). Each MAC
  keeps its own pending flag, command and one-step result, so a preemptable frame's end follows
  the express frames sent between its fragments, in line order.

One-step
--------

Two one-step commands act on Layer-2 PTP event messages (IEEE 1588-2008, common message
header; multi-octet fields are sent most significant octet first):

* ``VG_TSCMD_ONE_STEP`` (TUSER code 2), transparent-clock update: the framer adds the residence
  time to the correctionField (header octets 8..15, a signed 64-bit count of 2^-16 ns) and
  clears the reserved field that carried the ingress time (header octets 16..19, the
  messageTypeSpecific field, below).
* ``VG_TSCMD_ORIGIN`` (TUSER code 3), one-step origin of a Sync: the framer writes the egress
  time into originTimestamp (header octets 34..43: 48-bit seconds in octets 34..39, 32-bit
  nanoseconds in octets 40..43), adds the egress fraction below one nanosecond to the
  correctionField and clears the reserved field.

The egress time is the value ``tsu_tx_egress_sec``, ``_ns``, ``_fns`` latched with the
frame's ``txfr_ts_req`` (section "Timestamps"): E = ``tsu_tx_egress_ns`` * 2^16 +
``tsu_tx_egress_fns`` (nanoseconds within the second with their 16-bit fraction, below
10^9 * 2^16). The completion of the frame carries the same seconds and whole nanoseconds
(time-stamp unit page, "TX completions"), so what is on the line equals the completion.

Reserved field (ingress time), for ``VG_TSCMD_ONE_STEP``: the host writes the ingress time of
the message into header octets 16..19 before it queues the frame, as a 32-bit unsigned value
R, octet 16 = R[31:24] .. octet 19 = R[7:0]:

=========  =============================================================================
bits of R  content
=========  =============================================================================
[31:2]     ingress nanoseconds within the second, 0 to 999,999,999 (the nanoseconds of the
           ingress timestamp; the seconds are not carried)
[1:0]      ingress fraction of a nanosecond in units of 2^-2 ns (0.25 ns): the two most
           significant bits of the 16-bit fraction of the block's time (time-stamp unit page)
=========  =============================================================================

So R is the ingress time within its second in quarter nanoseconds, and the ingress time in the
units of the correctionField is I = R * 2^14. With S = 10^9 * 2^16 (one second):

* Residence: D = E - I when E >= I, else D = E - I + S: the egress time minus the ingress time
  modulo one second, for a residence below one second.
* correctionField := correctionField + D modulo 2^64 (D as a signed value, below).
* Reserved field := 0 (the four octets leave as zero, as IEEE 1588-2008 sends a reserved field).

A residence of one second or more is not detectable: the field carries no seconds, so the
framer adds the residence modulo one second (a residence of 1.2 s adds 0.2 s) and flags
nothing. Software that can hold a message for a second or more must send it two-step. A
reserved field with R[31:2] of 10^9 or more (not a time within a second) gives D = E - I + S
when E < I, which can be negative (down to -4.8 * 10^12 units); it is added as a signed
value. The host writes R[1:0] = 0 when it has no fraction.

For ``VG_TSCMD_ORIGIN`` (a Sync only):

* originTimestamp := {``tsu_tx_egress_sec`` (48 bits), 2 zero bits, ``tsu_tx_egress_ns`` (30
  bits)}: seconds in octets 34..39, nanoseconds in octets 40..43.
* correctionField := correctionField + ``tsu_tx_egress_fns`` modulo 2^64 (the fraction in
  2^-16 ns; the host normally sends the field zero).
* Reserved field := 0; the framer does not read it (D = ``tsu_tx_egress_fns``, the same
  datapath with I = 0 and the nanoseconds of E taken as zero).
* The host sends a Sync with the twoStepFlag clear; the framer changes no other octet.

Recognition, from the frame's first mPacket as it passes S0: the Ethertype at octets 12..13 is
0x88F7 (untagged, header at octet 14), or it is 0x8100 and the Ethertype at octets 16..17 is
0x88F7 (one VLAN tag, header at octet 18); the messageType (low four bits of the header's
first octet) is 0 to 3 (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp) for ``VG_TSCMD_ONE_STEP``
and 0 (Sync) for ``VG_TSCMD_ORIGIN``; and the correctionField and the reserved field (header
octets 8..19) are frame octets from the merge: octet 33 (octet 37 with the tag) lies before
the end of the mPacket (a padding octet is not a frame octet). Any other frame with either
command (other Ethertype, an S-tag 0x88A8, two tags, a general message, an origin command on
a message that is not a Sync, a frame too short) is sent unchanged and its end gets
``VG_TXTS_NOT_PTP``.

originTimestamp lies in octets 48..57 (52..61 with the tag). A Sync holds it (58 octets, 62
with the tag, before the FCS), but the framer decides the update before those octets arrive:
of a recognized frame with the origin command that ends earlier, the originTimestamp octets
that are frame octets from the merge are written and the others (padding octets, octets past
the end) are not; its completion is not flagged.

Octet positions (untagged / one tag): correctionField octets 22..29 / 26..33, reserved field
30..33 / 34..37, originTimestamp 48..57 / 52..61. In words of 8 octets: untagged, the
correctionField is in word 2 lanes 6..7 and word 3 lanes 0..5, the reserved field in word 3
lanes 6..7 and word 4 lanes 0..1; tagged, word 3 lanes 2..7 and word 4 lanes 0..1, then word 4
lanes 2..5. h is the word that holds the correctionField's first octet (2 untagged, 3
tagged).

Pipeline of the correctionField update, in ``adv`` slots (a slot is named by the word S0 holds;
in it the merge word being taken is the next word, S1 holds the word before, and at its end
the S1 word moves into the S2 token register):

=======================  ===========================================================================
slot (S0 holds)          work
=======================  ===========================================================================
word 1                   Ethertype and messageType of an untagged frame, VLAN Ethertype
word 2                   inner Ethertype and messageType of a tagged frame
word h (precompute)      correctionField C (from S0 and the merge word), ingress high half R[31:16]
                         (merge word); registered: A0 = C[45:0] + E - R[31:16] * 2^30,
                         A1 = C[45:0] + (E + S) - R[31:16] * 2^30 (each one three-operand
                         48-bit add), Q = E - R[31:16] * 2^30, and C[63:46] + 1, C[63:46] - 1
word 3                   the update is decided: the merge word taken is word 4 and holds octet 33
                         (untagged: at least 2 octets) or 37 (tagged: at least 6 octets)
word h+1 (final)         ingress low half X = R[15:0] * 2^14 (untagged: merge word lanes 0..1;
                         tagged: S0 lanes 4..5); in parallel T0 = A0 - X, T1 = A1 - X and the sign
                         of Q - X (E < I); L = T1 if E < I else T0 (L = C[45:0] + D); new field
                         {C[63:46] + c, L[45:0]} with c = -1, 0, +1 from L[47:46]; the S2 token of
                         word h takes its new octets (untagged lanes 6..7, tagged lanes 2..7); the
                         new field and the old reserved octets are registered
word h+2                 the S2 token of word h+1 takes its new octets from the registers
                         (untagged: word 3, field lanes 0..5 and reserved lanes 6..7 zero; tagged:
                         word 4, field lanes 0..1 and reserved lanes 2..5 zero); CRC correction
                         term K = L(old XOR new) over the twelve octets, registered
word h+3                 untagged: the S2 token of word 4 takes zero in lanes 0..1; S1 starts the
                         CRC of this word from the running context XOR K
=======================  ===========================================================================

Every add of the final slot is one 48-bit subtraction whose subtrahend has 16 significant bits
(bits 14..29), so the borrow chain is 34 bits, followed by two 2:1 selects and the octet
select of the S2 token; the precompute slot has one three-operand 48-bit add (a carry-save
level and one carry chain). The modulo-10^9 reduction is the compare-and-select of the two
differences T0 and T1; there is no divide or modulo operator. D < 2^46 and C[45:0] < 2^46, so
L lies between -2^46 and 2^47 and the carry into C[63:46] is -1, 0 or +1 (L[47:46] = 11, 00,
01).

Range argument for the selects: D = E - I >= 0 when E >= I, and D = E - I + S otherwise; E < S
and I < 2^46, so D > S - 2^46 > -2^46 and D < S < 2^46.

K is the CRC-32 register difference that the field change makes over the 24 octets from the
first octet of word h to the end of word h+2: the CRC is linear, so the running context XOR
K(D) is the CRC register of the updated frame after word h+2, and every later candidate, FCS
and mCRC included, covers the updated octets. K is a constant 32 x 96 matrix over GF(2), built
at elaboration by ``vg_txfr_ptp_add`` from the bit-serial CRC definition (one column per changed
bit) and applied as one balanced XOR reduction per output bit over the registered old XOR new
octets (at most 96 inputs, seven XOR2 levels, then the tag select), in a slot of its own. A
serial form of the same definition maps, without logic restructuring in synthesis, to a chain
some hundred XORs deep; that was once the failing path of the sensor-port synthesis. Word h+3
is word 5 or 6; the first mPacket of every frame holds words 0 to 7 (60 octets at least,
after padding or as the first fragment), so the correction always finds its word, before the
FCS. The S1 CRC path keeps its one XOR level for the correction.

originTimestamp (``VG_TSCMD_ORIGIN``): its octets depend only on the latched egress time, so
they enter before the CRC: in the slot with S0 = word 4 (word 5 for word 7) ``vg_txfr_ptp``
registers an override mask and octets for the merge word that the scheduler takes in the next
slot, word 6 (word 7); the scheduler puts them in place of the merge octets as it loads S0
(before it masks the eop word to its valid octets, so octets past the end are not written, and
never in a padding word). The CRC then runs over the written octets; no correction is needed.
Untagged: word 6 lanes 0..5 seconds [47:0], lanes 6..7 nanoseconds [31:16]; word 7 lanes 0..1
nanoseconds [15:0]. Tagged: word 6 lanes 4..7 seconds [47:16]; word 7 lanes 0..1 seconds
[15:0], lanes 2..5 nanoseconds [31:0]. The decision (slot of word 3) is registered before the
first override is formed (slot of word 4). The override adds one 2:1 select per octet between
the merge word and the S0 register; the S1 CRC path is unchanged.

PAUSE/PFC generator
-------------------

``vg_txfr_fc`` builds whole MAC control frames of 60 octets (DA to the end of the padding, no
FCS; the framer appends the FCS when the merge sends the frame back through it as an express
frame marked ``txmm_fc``):

=======  ====================================================================================
octets   content
=======  ====================================================================================
0..5     DA 01-80-C2-00-00-01
6..11    SA: ``TXFR_FC_SA_LO`` (octets 6..9), ``TXFR_FC_SA_HI`` [15:0] (octets 10..11)
12..13   Ethertype 0x8808
14..15   opcode 0x0001 (PAUSE, IEEE 802.3 Annex 31B) or 0x0101 (PFC, IEEE 802.1Qbb)
16..     PAUSE: pause_time (2 octets), zeros. PFC: priority-enable vector (octet 16 zero, octet
         17 bit c for class c), time[0..7] (2 octets each, octets 18..33), zeros
..59     zero padding
=======  ====================================================================================

Multi-octet fields are sent most significant octet first. ``TXFR_FC_CTRL.PFC_MODE`` chooses
the opcode for every frame the generator makes.

* Register request: writing ``TXFR_FC_SEND`` with ``SEND`` set asks for one frame with the
  written ``QUANTA`` and ``VECTOR``: a PAUSE frame with pause_time ``QUANTA``, or a PFC frame
  with the enable vector ``VECTOR`` and time ``QUANTA`` for every enabled class (zero for the
  others). ``SEND`` is a self-clearing bit: it reads as zero, and the request waits in
  ``TXFR_FC_STATUS.SEND_PEND`` until the generator takes it (when it presents the frame's first
  word); a second write with ``SEND`` while one waits replaces the quanta and vector of the
  waiting request, still one frame. A write with ``SEND`` clear changes only the stored quanta
  and vector.
* Automatic flow control (``TXFR_FC_CTRL.AUTO_EN``): the target vector ``tgt`` is the
  registered ``rxc_fc_xoff`` (classes at or above ``NUM_CLASSES`` zero; all zero while
  ``AUTO_EN`` is clear), in PAUSE mode reduced to bit 0 = OR of all classes (any class above
  XOFF pauses the link). ``sent`` is the state last announced. A frame is due when ``tgt`` differs
  from ``sent`` or the refresh timer has expired while ``sent`` is not zero. The frame announces
  ``tgt``: PFC: enable vector ``tgt | sent`` (the classes that are XOFF, and those that have just
  fallen to XON), time ``TXFR_FC_XOFF_QUANTA`` for classes in ``tgt`` and zero for the others;
  PAUSE: pause_time ``XOFF_QUANTA`` if ``tgt`` is set, else zero. ``sent`` takes ``tgt`` when
  the frame's first word is presented. Classes that change together, or while a frame waits for
  the merge, go out in one frame; a bit that rises and falls before the generator is free sends
  nothing.
* Refresh timer: counts pause quanta of 512 bit times as eight ``ptx_col_en`` (each
  ``ptx_col_en`` moves one 64-bit word at either speed), restarts at every automatic frame, and
  expires after ``TXFR_FC_REFRESH`` quanta (zero: no refresh). It runs only while ``sent`` is not
  zero. Software sets it below ``XOFF_QUANTA`` by at least the longest wait for the merge (one
  maximum frame, 144 quanta at 9216 octets) and the frame's own time.
* Priority: an automatic frame that is due goes before a waiting register request (the receive
  buffer is at stake); the request follows at most one frame later.
* Stream: a valid/ready word stream with the read-context rules; the output register holds
  ``txfr_fc_valid`` and the word; once the first word is taken the next word is ready in the
  same edge, so the generator presents a word on every cycle until eof (words of 8 octets, the
  eighth with 4). The merge sends it at the next frame boundary of the express MAC, ahead of
  express data, and never cuts it.
* The SA registers and the quanta of the frame are read when its first word is presented
  (quanta and vector) or when each word is made (SA): change the SA only while no frame is in
  progress (``TXFR_FC_STATUS.BUSY`` clear).
* A change of ``PFC_MODE`` with classes announced leaves the peer's timers of the other mode to
  run out: the next frame follows the new mode.

Statistics and register window (0x7000)
---------------------------------------

One ``txfr_st_valid`` per frame, when the final mPacket's last word (after padding) leaves S0:
``txfr_st_len`` = octets DA to FCS over all fragments, padding included (for a frame ended with
/E/: the octets sent before the /E/ octets); ``txfr_st_class`` = ``txmm_class`` of its first
mPacket; flags OK (not ``txmm_err``), BCAST (DA all ones), MCAST (DA octet 0 bit 0, not
broadcast), VLAN (Ethertype 0x8100 or 0x88a8 at octets 12..13), MAC_CTRL (0x8808 there), PMAC,
ERR, PAD, and for the framer's own control frames (``txmm_fc``) PAUSE (opcode 0x0001) or PFC
(opcode 0x0101) with ``txfr_st_vec`` = octet 17 of the frame (the enable vector; zero
otherwise). Flags 10..15 are zero. Verify and respond mPackets give no event.

==========  ===================  ======================================================================
offset      register             function
==========  ===================  ======================================================================
0x000       TXFR_CTRL            RW, reset 0x0c01: [0] DIC_EN, [15:8] IPG octets (below 12 act as 12)
0x004       TXFR_FC_CTRL         RW, reset 0: [0] PFC_MODE (0 PAUSE, 1 PFC), [1] AUTO_EN
0x008       TXFR_FC_STATUS       RO: [7:0] classes announced XOFF (``sent``; PAUSE mode: bit 0),
                                 [8] SEND pending, [9] BUSY (a control frame is being presented)
0x00C       TXFR_FC_SEND         RW, reset 0: [0] SEND (write 1 to send one frame, reads 0), [15:8]
                                 VECTOR, [31:16] QUANTA
0x030       TXFR_FC_SA_LO        RW, reset 0: SA octets 0..3 (octet 0 in [7:0])
0x034       TXFR_FC_SA_HI        RW, reset 0: [15:0] SA octets 4..5
0x038       TXFR_FC_XOFF_QUANTA  RW, reset 0xFFFF: [15:0] quanta of an automatic XOFF
0x03C       TXFR_FC_REFRESH      RW, reset 0x7FFF: [15:0] refresh interval in quanta, 0: none
==========  ===================  ======================================================================

The window has no frame counter: the statistics unit counts the framer's event records (TX
pipe A and B counters of the statistics page); the offsets 0x010 to 0x02C that held counters in
earlier releases are undefined. Configuration registers (everything except ``TXFR_FC_STATUS``
and the pending ``SEND`` request) are on the register reset and kept through a soft reset; the
datapath reset clears the pending request, ``sent``, the timer and a frame in progress.
``txfr_rb_ack`` one cycle after the request, ``txfr_rb_err`` on an undefined offset.

Timing
------

The S1 CRC path (the start-value select of the MAC context, then the eight candidates into
``cand_q`` and the running context ``ctx_q``) was the framer's tight path in synthesis: the
candidates were written as the bit-serial CRC definition, which the flow (no logic
restructuring) mapped to a chain of 30 to 33 cells, nearly all XOR2, from ``s0_sop_q``
(``make synth`` of the gateway on commit a6f2371). ``vg_txfr_crc_step`` now computes the same
linear map as a
constant 32 x 96 matrix at elaboration (columns from the serial definition) and forms each
output bit as one XOR reduction of the masked ``crc_in`` and data bits, a balanced tree of at
most 7 XOR2 levels after the 2:1 start-value selects and the one-step XOR. No register, slot
or cycle is added: the framer latency, the cut-through express budget (``make
test-tx_ct_latency``, target 32 core cycles) and the express start (``make
test-preempt_latency_25g``, target 40) are unchanged by it. Its cost: no latency; the XOR
count per output bit is the size of its row (at most 95 XOR2), the area change has not been
measured. The new form was
compared with the serial one on 2,000 random words for every octet count (Icarus, outside the
test suite) and is covered by every test that checks an FCS with zlib.

Slack before the change, at the slow corner before placement: the ``make synth`` netlists of
the gateway (tree of 2026-12-19, morning) and of the sensor port (an earlier tree) were
queried with OpenSTA for every path that starts or ends in the TX queue manager, the merge,
the framer or the statistics unit with setup slack below +150 ps (a query outside the make
targets, on the netlists ``make synth`` wrote). In both, the only such paths end in the
one-step correction register ``crc_fix_q`` of ``vg_txfr_ptp`` (32 endpoints, worst -617.3 ps
gateway, -553.0 ps sensor port, from ``hi_new_q``); in those trees that path ran through the
serial form of a separate CRC-difference module, which is gone: the one-step stage forms its
correction term itself as balanced XOR trees (section "One-step"). The CRC
start-value path of S1 had at least +150 ps in both.

Slack on the RTL of commit 77fa9b8, before the framer's gap count after an /E/ end (806072b),
sensor-port configuration only (``make synth CFG=sensor``, slow
corner before placement, ideal clocks; section ``worst_per_unit`` of its timing report
``build/syn/sensor/sta_wc.rpt``): the worst path that ends in the framer has +457.9 ps, 43
cells from ``vlan_q`` of ``vg_txfr_ptp`` to ``a1_q`` of ``vg_txfr_ptp_add`` (the tag select of
the correctionField octets and the three-operand 48-bit add of the precompute slot), so every
framer path, the final slot of the one-step update and the S1 CRC included, has at least that.
The gateway configuration was not synthesized on that RTL; the later runs of both
configurations, on the present framer RTL, are in "Synthesis and layout", "Results".

Clock gating
------------

The whole framer runs on the TXFR gated clock (power page, "Clock gating"), while the PCS
behind it runs on: the line section keeps advancing (``ptx_col_en``) and the encoder takes
``txfr_xgd`` / ``txfr_xgc`` / ``txfr_ts_mark`` in every column.

* ``txfr_idle`` (registered): for ``VG_TXFR_QUIET_SLOTS`` (3) ``adv`` slots in a row the
  scheduler has waited at its start position (no mPacket in progress, the gap counted down)
  with the S0, S1 and S2 tokens idle, so S3, a lane-4 spill word included, has emptied into the
  hold and output registers; both of these hold the idle word without a timestamp mark; the
  PAUSE/PFC generator is quiet (no frame presented, no register request, no class announced
  XOFF, ``rxc_fc_xoff`` settled); no merge word, register access, statistics event or
  timestamp pulse. So a closed framer presents the idle word with no mark to the encoder in
  every column: the line carries idles (or, through the fault stage, remote-fault ordered
  sets), never a half frame or a stale /S/ marker. The flag has no term of the RS state: the
  fault reaction runs on ``clk_core_aon`` (section "Fault reaction") and needs no TXFR clock
  edge.
* First edge after reopening: the output select and every stage load on a registered copy of
  ``ptx_col_en`` (``adv``), which holds the value of the last cycle before the clock stopped.
  Count the words the pipeline makes (one per ``adv``) against the words the output register
  takes (one per ``ptx_col_en``): their difference after cycle ``k`` is ``1 - ptx_col_en(k)``
  in normal operation (the hold register holds the one word made and not yet taken). Across a
  closed interval the stale ``adv`` of the first cycle is the ``ptx_col_en`` of the last cycle
  before it, so the sum telescopes to the same ``1 - ptx_col_en(k)``: no word is lost or sent
  twice, and since every word in flight is idle, the first edges after reopening send idles
  and the scheduler starts the next frame at its next start position, if the RS state (the
  fault stage's ``rs_mode_q``, current on the first edge) is normal. The slots that passed
  while closed only lengthen the gap (the deficit idle count then resets, as for any late
  frame).
* Run masks (``pwr_run_txfr``): ``txfr_ready`` and ``txfr_fc_valid`` (to the merge),
  ``txfr_ts_req`` and ``txfr_ts_end`` (to the time-stamp unit, ungated) and ``txfr_rb_ack`` (to
  pwr). The statistics event needs none (STATS runs while TXFR does).
* What the framer needs clock edges for without a merge word or register access: while
  ``TXFR_FC_CTRL.AUTO_EN`` is set (``txfr_fc_auto_en``), any ``rxc_fc_xoff`` bit set (refresh
  timer) or changed since the close (XOFF, XON). While ``AUTO_EN`` is clear the generator's
  target is zero whatever ``rxc_fc_xoff`` is (section "PAUSE/PFC generator") and the idle flag
  waits until nothing is announced XOFF (an XON frame after ``AUTO_EN`` was cleared has been
  presented), so the levels need no edge; ``AUTO_EN`` changes only by a register write, which
  runs the framer. The RS
  fault state needs no edge (section "Fault reaction").

Deviations from the interface page
----------------------------------

* ``txfr_ready`` follows ``ptx_col_en`` by one cycle (it is built from a registered copy), and
  the framer output runs four ``ptx_col_en`` steps behind the merge word.
* A frame ended by ``txmm_err`` that is shorter than 60 octets is padded before its /E/ octets
  and its event carries PAD.
* ``txfr_ts_end`` is raised when the final mPacket's last word is in the PTP stage, three
  column enables before that word is on ``txfr_xgd`` and before the ``ptx_ts_*`` return of the
  frame's marked block arrives at the tsu; the tsu orders completions by the end pulses.
* ``tsu_tx_egress_sec`` is latched with the request and used only by the origin command
  (originTimestamp); the residence of the transparent update needs nanoseconds only.
