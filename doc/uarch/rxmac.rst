RX MAC and merge ``vg_rxmac``
=============================

Folder ``rtl/rxmac`` (file list ``rtl/rxmac/rxmac.f``), implementation constants in
``rtl/include/vg_rx_impl.vh``. The unit receives the internal XGMII words of the rate adapter
on ``ra_col_en`` (RX line section), aligns each frame start to word 0, recognizes the SFD and
the SMDs of IEEE 802.3 Clause 99 (MAC merge sublayer), checks the FCS and the mCRC with one CRC
context per MAC, reassembles preemptable frames from their fragments (discarding a reassembly
on any error), marks runt, jabber and oversize frames, passes the frames (DA to FCS) to the
classifier with their status and RX timestamp on the last word, detects verify and respond
mPackets, decodes PAUSE and PFC frames (IEEE 802.3 Clause 31 and Annex 31B, IEEE 802.1Qbb) and
runs the quanta timers that pause the transmission selector. The unit is the RXMAC gate (power
page, "Clock gating"): everything but the quanta timers runs on the gated clock.

Parameters
----------

=============  =======  ===========================================================
parameter      default  meaning (checked at elaboration)
=============  =======  ===========================================================
NUM_CLASSES    8        traffic classes, 2 to 8: width of ``rxm_pause``
=============  =======  ===========================================================

Ports
-----

Names and timing as in the interface page ("Rate adapter to RX MAC", "RX MAC to classifier",
"RX timestamps", "Merge control", "Statistics events", "txq and tsel").

=============================  ===  =====  ========================================================
port                           dir  width  meaning
=============================  ===  =====  ========================================================
**clocks and resets**
clk_core                       in   1      gated RXMAC clock (``clk_rxmac`` of the top level):
                                           every stage, the decoder, the registers
clk_core_aon                   in   1      free-running core clock: quanta timers, pause
                                           vector, their enable copy
dp_rst_core_n                  in   1      datapath reset (pipeline, frame and merge state,
                                           timers, power state)
rst_core_n                     in   1      register reset (RXM_CTRL, station address)
**from rxra (line section)**
ra_col_en_early                in   1      ``ra_col_en`` of the next cycle (registered in rxra)
ra_col_en                      in   1      the line section advances
ra_xgd                         in   64     data, valid with ``ra_col_en``
ra_xgc                         in   8      control
ra_word_link_ok                in   1      with ``ra_col_en``: the word came from a
                                           block-locked PCS without hi_ber
**power**
pwr_run_rxmac                  in   1      the gated clock has an edge at the end of this cycle
rxmac_idle                     out  1      registered on ``clk_core``: section "Power"
**configuration from pwr**
pwr_rx_en                      in   1      receive enable, sampled at each frame start
pwr_max_len                    in   14     longest good frame, octets with FCS
pwr_jabber_len                 in   14     frames are cut at this length
**timestamps (tsu)**
rxm_ts_take                    out  1      one cycle: the last /S/ started a frame of MAC
                                           ``rxm_ts_pmac`` (SFD, or SMD-S0..3)
rxm_ts_pmac                    out  1      with the take
tsu_rx_ts_exp                  in   80     time of the last express take
tsu_rx_ts_pre                  in   80     time of the last preemptable take
tsu_rx_ts_en                   in   1      RX timestamps enabled: sets TS_VALID
**stream to rxcls**
rxm_valid                      out  1      word valid (one cycle per word)
rxm_data                       out  64     octets DA..FCS
rxm_nbytes                     out  4      valid octets, 8 except on eof
rxm_sof                        out  1      first word of a frame
rxm_eof                        out  1      last word; status valid
rxm_pmac                       out  1      word of the preemptable MAC's frame
rxm_status                     out  16     with eof: ``VG_RXS_*`` bits
rxm_len                        out  14     with eof: octets including FCS
rxm_ts                         out  80     with eof: the frame's RX timestamp
**merge control to txmm**
rxm_verify_rx                  out  1      one cycle: verify mPacket with a good mCRC
rxm_respond_rx                 out  1      one cycle: respond mPacket with a good mCRC
**flow control to tsel**
rxm_pause                      out  NC     registered: the class's quanta timer runs
**statistics events**
rxm_st_valid ... rxm_st_vec    out         a frame ended (``VG_STR_*``), class 0, vec = PFC
                                           class-enable vector of a good PFC frame
rxm_mm_st_valid ... _vec       out         merge receive event (``VG_SRM_*``), class 0, vec 0,
                                           len = mPacket octets after the SMD (and
                                           frag_count), with its CRC
**core register bus**
rb_req_rxmac                   in   1      request to this window
rb_wr, rb_addr, rb_wdata       in          held from request to ack
rb_lock                        in   1      no lockable register in this window: not used
rxm_rb_ack                     out  1      one cycle after the request
rxm_rb_rdata                   out  32
rxm_rb_err                     out  1      undefined offset
=============================  ===  =====  ========================================================

All outputs are registered; ``rxm_valid``, ``rxm_ts_take``, ``rxm_verify_rx``,
``rxm_respond_rx``, the statistics valids and ``rxm_rb_ack`` leave through an AND with
``pwr_run_rxmac`` (section "Power"). They are high for one cycle per event; the other stream
outputs hold until the next word.

Structure and pipeline
----------------------

Every stage register P0..P7 loads on ``ra_col_en`` (the line section moves in lockstep; the
cadence never stops, so a frame's last word always drains). P0 loads on ``ra_col_en`` itself,
P1..P7 each on its own copy of it, a ``vg_rxmac_en_flop`` register of ``ra_col_en_early``;
each copy equals ``ra_col_en`` in every cycle (same next value, same datapath reset), so the
pipeline moves exactly as with one enable, and no enable net drives more than one stage.
Synthesis must keep the hierarchy of every ``vg_rxmac_en_flop`` (the module carries the
``keep_hierarchy`` attribute). The flow-control decoder after P7 works on every cycle.

=====  ===================  ==================================================================
stage  module               function
=====  ===================  ==================================================================
P0     ``vg_rxmac_rs``      input word; per-lane /S/ flags
P1     ``vg_rxmac_rs``      alignment: a /S/ in lane 0 selects the word as it is, a /S/ in lane
                            4 of the previous word selects ``{this word lanes 0..3, previous word
                            lanes 4..7}`` for the whole frame; per-lane control and /T/ flags
P2     ``vg_rxmac_rs``      frame state machine on the aligned word with the next aligned word
                            (P1) as lookahead: start decode, end detection, length, jabber cut,
                            CRC tail split, timestamp take
P3     ``vg_rxmac_rs``      slot: frame word (data, valid octets, sof, eof, kind, SMD and
                            frag_count, CRC tail octets, length so far, error flags) and slot
                            events (link-bad word, SMD error)
P4     ``vg_rxmac_fcs``     CRC-32 of full words (running value per MAC context); context value
                            before each word registered; length compares; DA kind, Ethertype
P5     ``vg_rxmac_fcs``     CRC of the last word over its 1 to 8 valid octets; the preemptable
                            context saved over the octets before the CRC tail
P6     ``vg_rxmac_fcs``     residue compares (FCS and mCRC), status word of the mPacket
P7     ``vg_rxmac_asm``     merge: reassembly state, octet realignment of preemptable frames,
                            discard marker, timestamps, verify/respond, merge events; output
                            registers ``rxm_*``
FC     ``vg_rxmac_fc``      PAUSE/PFC parse on the output stream of both MACs, decision one
                            cycle after eof, frame statistics event, timer load request
TMR    ``vg_rxmac_fctmr``   quanta timers and ``rxm_pause`` on ``clk_core_aon``
=====  ===================  ==================================================================

Other modules: ``vg_rxmac`` (top, enable copies), ``vg_rxmac_crc`` (combinational CRC-32 over
a fixed number of octets), ``vg_rxmac_regs`` (window), ``vg_rxmac_en_flop``.

Latency: an express frame octet leaves ``rxm_data`` eight ``ra_col_en`` words after it was on
``ra_xgd`` (nine for a frame that started on lane 4); the octets of a preemptable frame leave
in the same word slot or up to one slot later (realignment), its last word at most one slot
after the slot of its last mPacket word. The frame statistics event follows its eof by two
cycles, ``rxm_pause`` follows a good PAUSE/PFC eof by three cycles (a preemptable one by up
to one slot more, its realignment).

Start decode
------------

An aligned word with /S/ in lane 0, in the idle state, is a start. The kind comes from lanes 6
and 7 (Clause 99 table of SMD and frag_count encodings):

==============================  ============================================================
lanes 1..7                      kind and action
==============================  ============================================================
lane 6 SMD-C0..C3, lanes 1..5   continuation mPacket: lane 6 gives the frame count, lane 7 the
0x55                            frag_count (one of 0xE6, 0x4C, 0x7F, 0xB3 for 0..3; another
                                value is a wrong fragment count). Passed to P7
lane 7 SFD (SMD-E) 0xd5         express frame; ``rxm_ts_take`` with ``rxm_ts_pmac`` 0
lane 7 SMD-S0..S3               start of a preemptable frame, frame count from the SMD;
                                ``rxm_ts_take`` with ``rxm_ts_pmac`` 1
lane 7 SMD-V, SMD-R             verify or respond mPacket, passed to P7 (never delivered)
anything else                   SMD error: discarded to its end; a merge event with SMD_ERR
                                (statistics ``MM_SMD_ERR``)
==============================  ============================================================

For SFD and SMD-S a wrong preamble octet in lanes 1..6 gives SFD_ERR on a frame that is still
passed. For SMD-C, SMD-V and SMD-R, whose preamble is not checked for the frame status, a wrong
preamble octet (lanes 1..5 for SMD-C, 1..6 for SMD-V/R) makes the start an SMD error. A start
word with a control character in lanes 1..7, or a start followed directly by a control
character (no frame octet), is not a frame: nothing is passed and no record is made (the
statistics unit's ``RX_SFD_ERR`` counts frames with SFD_ERR only, so such starts are not counted
anywhere; the window counter that counted them is gone with the per-frame counters). While
``pwr_rx_en`` is low at the start, the mPacket is discarded and not counted; a frame already
started is received to its end (an open reassembly still takes its continuations).

The take is registered from the P2 start decision: at 25G it is high four core cycles after
the ``ra_col_en`` cycle of the /S/ word (five for a lane-4 start), at 10G between eight and
eleven, inside the window of 4 to 12 of the interface page.

End of mPacket
--------------

* The first control lane after the start ends the mPacket. /T/ is a normal end. Any other
  control character ends it at that lane with CODE_ERR; the octets after it up to the next
  start are ignored. A /T/ in lane 0 is found by the lookahead, so the previous word carries
  eof.
* Start event: the P2 step of an accepted SMD-S start word puts a start event into its P3
  slot (the slot has no frame word); the merge stage discards an open reassembly on it.
* Link loss and hi_ber: ``ra_word_link_ok`` travels with each word through P0 and P1 (an
  aligned word of a lane-4 frame takes the bit of its newer half). An mPacket in P2 ends at its
  word with LINK_ERR when that word or the lookahead has the bit low, unless /T/ ends it first;
  its octets up to the end are passed. A frame ended by the link reports LINK_ERR and not
  CODE_ERR. A start word with the bit low, or whose lookahead has it low, starts nothing. Every
  P2 step whose word or lookahead has the bit low also puts a link-bad event into its P3 slot:
  it discards an open reassembly (below).
* Jabber: when an mPacket would pass ``pwr_jabber_len`` octets it is cut at exactly that
  length, ended with JABBER set, and the rest up to its end is discarded.
* CRC tail: the last four octets of every mPacket are its FCS or mCRC. P2 marks them by
  position (``tail_n`` octets at the top of the word's valid octets): on the last word
  ``min(4, nbytes)``, and on the word before it ``4 - k`` when the lookahead shows that the
  next word ends after ``k`` = 1..3 octets. Whether the tail is an FCS (kept) or an mCRC
  (dropped) is known at P6; the split by position lets P7 realign the data octets without
  waiting for it.

CRC, FCS and mCRC
-----------------

One running CRC-32 register per MAC (reflected form, initial value all ones) over the octets
after the SFD/SMD (after frag_count for SMD-C). An mPacket starts from all ones, except a
continuation, which starts from the preemptable context. P6 compares the CRC over all octets
of the mPacket, tail included, with two residues: ``VG_RX_CRC_RESIDUE_REFL`` (0xdebb20e3, a good
FCS) and ``VG_RXM_MCRC_RESIDUE_REFL`` (0x609d321c, a good mCRC). The mCRC is the FCS of the
octets so far XORed with ``0xFFFF0000`` in the zlib form (TX framer page, "mCRC"); by linearity
its residue is 0xdebb20e3 XOR the CRC of the four mask octets from zero, 0x609d321c.

The preemptable context that a continuation needs is the CRC of the frame's data octets, without
the tail. P5 saves it for the word that holds the first tail octet: the CRC from the context
before the word over its ``nbytes - tail_n`` data octets (the same fixed-size trees that finish
the last word). It is written into the preemptable context register at P5, before the next
mPacket's first word reaches P4 (at least one empty step, the next start word, lies between
mPackets). Verify and respond mPackets run on the express context, which is free between
express frames; they never touch the preemptable context.

An express mPacket with a good FCS is a good frame; with a good mCRC or neither, FCS_ERR. A
verify or respond mPacket with a good mCRC and no code or link error pulses ``rxm_verify_rx``
or ``rxm_respond_rx`` and gives a merge event; it is never passed. Preemptable mPackets go to
the merge stage.

Merge and reassembly (P7)
-------------------------

State: ``open`` (a reassembly is open: the first fragment ended with a good mCRC and the frame
has not ended), the frame count of the open frame, the next expected frag_count (0..3,
wrapping), the reassembled length so far, the jabber room, the first fragment's content flags
(broadcast, multicast, VLAN, MAC control, SFD error) and a ``cut`` flag.

================================  ==============================================================
event at P7                       action
================================  ==============================================================
SMD-S start word (slot event)     an open reassembly is discarded (ASM_ERR), marker below
SMD-S first word                  a new frame starts (``rxm_sof``)
SMD-S end, good FCS, or a code,   the frame ends here (one fragment): status as for an express
link or jabber end, or neither    frame; neither CRC gives FCS_ERR
residue
SMD-S end, good mCRC, at least    reassembly opens; the mCRC octets are dropped; expected
64 octets                         frag_count 0
SMD-S end, good mCRC, under 64    ASM_ERR: the partial frame is discarded
SMD-C first word, no reassembly   SMD error (SMD_ERR): the mPacket is discarded, nothing passed
open
SMD-C first word, frame count     ASM_ERR: the reassembly is discarded, the mPacket too
not that of the open frame, or
frag_count not the expected one
SMD-C end, good mCRC, at least    fragment taken (FRAG_RX), expected frag_count + 1; the mCRC is
64 octets                         dropped
SMD-C end, good FCS, at least     the frame ends (FRAG_RX and ASM_OK); length checks on the
64 octets                         reassembled frame
SMD-C end: under 64 octets,       ASM_ERR: the reassembly is discarded
neither residue, code, link or
jabber end
link-bad event, reassembly open   ASM_ERR: the reassembly is discarded
================================  ==============================================================

Express frames between the fragments of a preemptable frame pass normally while the reassembly
stays open (the two MACs' words interleave on the stream at mPacket boundaries). The minimum of
64 octets counts the mPacket's octets after the SMD (and frag_count) with its mCRC or FCS.

Realignment: the classifier packs eight-octet words, so the octets of a preemptable frame are
repacked across fragments. A buffer holds up to 15 octets: the carried data octets (0..7,
kept across fragments and across interleaved express frames) followed by the tail octets seen
so far. Each preemptable word appends its valid octets at the buffer count (an octet
multiplexer of 11 positions per output lane); when eight data octets are present they leave as
one word. At a frame end the data and tail octets (at most 15) leave as one or two words, the
second in the next step, which is always free (the next mPacket's start word occupies it). At a
good-mCRC end the tail octets are dropped and the data octets stay for the next fragment. So
P7 puts out at most one word per step and never delays an express word.

Reassembled frame: ``rxm_len`` and the length checks use the reassembled length: RUNT under 64,
OVERSIZE over ``pwr_max_len``; JABBER when the frame would pass ``pwr_jabber_len``: the word
that passes it leaves cut to the room with eof and JABBER, ``rxm_len`` is the cut length, and
the rest of the frame's fragments are dropped (``cut``) while the reassembly keeps its
fragment-count checks to its end. The content flags are those of the first fragment. A
preemptable frame ended by /E/ has the last four octets of its last mPacket taken as its CRC
tail by position, so its length may differ by up to four octets from the same frame ended by
/E/ on the express MAC.

Reassembly discard
~~~~~~~~~~~~~~~~~~

The words of a preemptable frame reach the classifier as its fragments arrive, so a discard has
to reach the classifier too. rxmac ends a discarded frame with one ``eof`` word on the
preemptable context whose status has FRAG_ERR set: ``nbytes`` 1 (contents undefined),
``rxm_len`` the octets passed so far plus that one, RUNT set when that length is under 64, so
that the word obeys the stream rules. FRAG_ERR is never set on a frame that is delivered. The
word goes in the first step that has no other output word (the step of the discarding event when
that mPacket passes nothing, else the next free one). A discard decided while the frame is
already ended for the classifier (``cut``) sends nothing. An SMD-S while a reassembly is open is
seen at its start word: P2 puts a start event into the slot of that word, which carries no
frame word, and the marker goes out in that step, one step before the new frame's ``sof``. The
classifier returns every page of the frame and the host never sees a byte of it; it also ends
an open frame of a context at a ``sof`` (RX classifier page, "Reassembly discard"), which rxmac
does not rely on.

Status (``rxm_status``, with eof)
---------------------------------

FCS_ERR (not with JABBER or CODE_ERR: their FCS is not checked), CODE_ERR (not with
LINK_ERR), RUNT, JABBER, OVERSIZE (not with JABBER), PMAC (a
preemptable frame), TS_VALID (``tsu_rx_ts_en`` sampled at the frame's first word), LINK_ERR,
FRAG_ERR (the discard marker only), MAC_CTRL (Ethertype 0x8808 at octets 12..13), SFD_ERR.
VLAN and the match kind are 0 (the classifier fills them).

Timestamps: at the first word of an express frame, or of an SMD-S frame, P7 samples
``tsu_rx_ts_exp`` or ``tsu_rx_ts_pre`` and ``tsu_rx_ts_en`` into that MAC's frame register; the
frame's eof carries it on ``rxm_ts``. The sample is taken at least five steps after the take,
when the tsu has loaded the time of that start, and before the next take of the same MAC can
change it (a frame of at least eight words lies between). A preemptable frame carries the time
of its SMD-S; continuations take nothing.

MAC control frames and quanta timers (FC)
-----------------------------------------

``vg_rxmac_fc`` watches the words of both MACs on ``rxm_*``, with a word index, a DA-match,
an Ethertype and an opcode register per MAC: word 0 (DA compare with 01-80-C2-00-00-01 and the
station address), word 1 (Ethertype, opcode), words 2..4 (pause_time or class-enable vector
and the eight pause_time fields, one register set shared by the two MACs). At eof it registers
the kind: good PAUSE or PFC (length 64, no bad status bit, DA match, opcode 0x0001 or 0x0101,
and no word of the other MAC between the frame's sof and eof, so that the shared fields are
its own), unsupported (Ethertype 0x8808, no bad status bit, another opcode, any length and
DA), or none. One cycle later the load request goes to the timers (``vg_rxmac_fctmr``) and the
frame statistics event leaves with PAUSE, PFC or FC_UNSUP and the vector; a reassembly that is
discarded (FRAG_ERR) makes neither.

MAC control frames on the preemptable MAC. Rule: a good PAUSE or PFC frame acts on the timers
whichever MAC received it: an express frame (SFD), or a preemptable frame (SMD-S) after
reassembly with a good FCS. Unsupported opcodes are reported on either MAC as well, and the
statistics record carries PMAC. The text of IEEE 802.3 Clause 99 (MAC Merge sublayer), which
says which MAC carries MAC Control frames, was not found with the search tools of this work, so
the rule is the conservative one for a receiver: flow control is a request of the link partner
for the whole link (PAUSE) or a priority (PFC), and a MAC that ignores it because the partner's
merge sublayer sent it on the preemptable MAC can overflow the partner's buffers, while a MAC
that obeys it pauses at most for the time the partner asked. A good PAUSE/PFC frame is 64
octets, and a preemptable frame of 64 octets is never cut (each fragment of a cut frame is at
least 64 octets), so it arrives whole and its reaction time is that
of an express frame plus the merge stage's one-slot realignment. A longer MAC control frame of
the preemptable MAC with an express frame inside it is never a good PAUSE/PFC (its length) and
is reported as unsupported when its opcode says so. The classifier drops MAC control frames of
both write contexts unless ``FWD_MAC_CTRL`` (RX classifier page).

A pause quanta is 512 bit times: eight words of the RX line section. Each timer is a 16-bit
quanta count with a 3-bit word prescaler that counts ``ra_col_en`` words (registered copy);
a load sets the count and clears the prescaler; the count falls by one every eight words and
stops at zero. The timers, the mode register and ``rxm_pause`` run on ``clk_core_aon``, with
their own ``vg_rxmac_en_flop`` copy of the enable on that clock, so that a pause keeps its time
while the RXMAC gate is closed. The load request comes from E1 registers on the gated clock and
is taken in a cycle with ``pwr_run_rxmac`` (a request held by a closed gate is taken once, in
the last cycle before the edge that ends it); ``RXM_CTRL`` (FC_EN, PFC_MODE) is read from the
gated register window, which holds its value while closed. ``rxm_pause[c]`` is the registered "count not zero" of the PAUSE timer (PAUSE
mode, every bit) or of the class timer (PFC mode). A load of zero releases at once. The
prescaler makes the first quanta up to one word short of 512 bit times, which is below the
resolution of the standard's timing.

Classes and priorities: bit ``i`` of the PFC class-enable vector is priority ``i`` and acts on
class ``i``. With ``NC`` classes only bits ``0 .. NC-1`` act; on the sensor port (2 classes)
priority 0 pauses class 0, priority 1 pauses class 1, and priorities 2..7 have no effect. A
link partner that sends PFC to the sensor port uses priorities 0 and 1 (the TX framer of this
design sends bit ``c`` for class ``c``).

Statistics
----------

``rxm_st_*``: one event per frame ended and passed (not for a discarded reassembly, which is a
merge event), two cycles after its eof: ``len`` = ``rxm_len``, class 0, flags OK (no bad status
bit and not runt), BCAST, MCAST, VLAN (Ethertype 0x8100 or 0x88A8), MAC_CTRL, PMAC, FCS_ERR,
CODE_ERR, RUNT, JABBER, OVERSIZE, SFD_ERR, LINK_ERR, PAUSE, PFC (vec = class-enable vector),
FC_UNSUP.

``rxm_mm_st_*``: one event per mPacket end where a flag applies, registered at P7: ASM_OK,
ASM_ERR, SMD_ERR, FRAG_RX, VERIFY_RX, RESPOND_RX. A link-bad discard between mPackets gives an
ASM_ERR event of length 0. One event per step at most (one mPacket ends per step).

Register window (0x8000)
------------------------

As in the register map: ``RXM_CTRL`` and the station address (register reset, kept through a
soft reset) and ``RXM_FC_STATUS`` (cleared, with the quanta timers, by the datapath reset). The
per-frame counters of earlier releases (frames, octets,
errors, merge and flow-control frames) are gone: the statistics unit counts them from the two
event records (statistics page, RX pipe A), which are unchanged; their offsets answer with
``rxm_rb_err``. ``rxm_rb_ack`` one cycle after the request, ``rxm_rb_err`` on an undefined
offset.

Power
-----

Gate RXMAC (power page, "Clock gating"). ``clk_core`` is the gated clock; ``clk_core_aon`` runs
the quanta timers (above).

Idle rule: ``rxmac_idle`` is registered on the gated clock. It is 1 when, in the cycle before
its last edge, none of these held:

* a /S/ in P0 (lane 0 or 4), in the lane-4 hold, in P1 or P2; the P2 frame state not idle; a
  word, an SMD-error or SMD-S event or a take in P3; a word or slot event in P4..P6;
* an open reassembly, a classifier frame open on the preemptable context, a pending discard
  marker or flush, an output word, a verify/respond pulse or a merge record (P7);
* a word on the output stream, a judgement in E1 or a frame record in E2 (FC);
* a register request or answer.

Idle words in the stages do not count: while the gate is closed the stages hold the idle words
of the last cycles before it, and in the first cycle after it reopens the enable copies of
P1..P7 are stale, so that a stage may move or stay once; only idle words move then. An open
reassembly keeps the unit running, because a closed unit would not see the link-bad words that
must discard it. Link-bad slot events alone do not (a link that is down sends only link-bad
idle words).

First word of a frame (an argument from the rate adapter's FIFO marks in
``vg_rx_impl.vh``, its wake pulse and the power unit's wake hold in the RTL; no make target
measures the margin): the rate adapter sends ``ra_rx_sof_wake`` when the /S/ word is at its
write side's second stage, through a ``vg_cdc_pulse`` (two or three core cycles). The power unit
holds the RXMAC wake for 96 core cycles from that pulse, longer than a word stays in the FIFO
(32 words on a 25G-capable block, 80 cycles at the 10G cadence; 16 words on the 10G-only sensor
port, 40 cycles), so no idle hold setting and no DRAIN or QUIESCED state closes the gate before
the word arrives. With the pulse in core cycle t the gate's first edge is at the end of t + 1,
and from t + 2 on every stage register and enable copy is right, so the word reaches a running
P0 if it is on ``ra_xgd`` in cycle t + 1 or later. It is read out only after the FIFO's own
pointer crossing and behind the words already in the FIFO: the read side keeps the level above
its low mark (9 words of 32 at 25G, one word per core cycle; 4 words of 16 on the sensor port,
one word per 2.5 cycles), so at least about 9 core cycles at 25G and 10 on the sensor port lie
between the write of the /S/ word and its read, against the 3 to 4 cycles of the wake path. A
second start whose pulse the busy synchronizer drops is inside the first pulse's hold.

Outputs: every one-cycle valid to another unit (``rxm_valid``, ``rxm_ts_take`` to the ungated
time-stamp unit, ``rxm_verify_rx``/``rxm_respond_rx`` to the power unit's merge-event register, which holds
them for txmm, both statistics valids) and
``rxm_rb_ack`` are ANDed with ``pwr_run_rxmac``, so that each pulse is seen once, in the last
cycle before the edge that ends it. Since the gate closes only after an idle cycle, in which
none of these registers is set, the mask never cuts a pulse in practice. ``rxm_pause`` is a
register on the free-running clock and is not masked. The verify/respond pulses reach txmm
while it runs: the power page opens TXMM whenever RXMAC is open while ``MERGE_EN``. The
timestamp take reaches the time-stamp unit in the cycle of the gated edge, and the frame's
timestamps are sampled from that unit (never gated) while the frame is in P7, with the unit
running.

Timing
------

Synthesis of an earlier tree (``make synth``, gateway and sensor port, slow corner before
placement; the gateway netlist's rxmac paths listed again with OpenSTA): the worst rxmac path
is the P5 save of the preemptable CRC context (P4 registers, the CRC tree over the data octets
before the tail, the select by their count, ``crc_pre_q``) at +453.0 ps (gateway) and +483.1 ps
(sensor port) at 390.625 MHz; the FCS select of P5 (``p5_crc_q``) follows at +521 ps. The
window's counters, which left, had no path below +200 ps. No rxmac path is below +150 ps, so
none was pipelined further. The decoder and timer split and the idle flag came after that tree;
the later runs of both configurations, on the present rxmac RTL, are in "Synthesis and layout",
"Results".

Deviations from the interface page
----------------------------------

* ``rxm_len`` of a jabber frame is the cut length (``pwr_jabber_len``), not the length before
  truncation.
* ``ra_sof_depth``/``ra_sof_phase`` are not inputs (the tsu reads them itself).
* The rate adapter's ``ra_link_ok`` level is not an input: ``ra_word_link_ok`` replaces it.

Coding notes
------------

Each module checks at elaboration the parameters and implementation constants it depends on
(an unmet check instantiates an undefined module); next-state logic sits in combinational
blocks apart from the registers; control state (stage valid flags, frame and merge state,
timers, start pending, idle flag) has the asynchronous datapath reset, and datapath registers load only with
their enables.

What is not built or checked
----------------------------

* ``pwr_jabber_len`` below 8 octets is not supported (the cut length would be zero).
* The RX MAC has no unit bench: the pause reaction on the preemptable MAC, the idle flag,
  the wake path and the output masks are checked only by the top-level tests named in the test
  plan (flow-control and power tests).
* Starts that are not a frame (a control character in the start word, or a start ended at
  once) are not counted anywhere since the window counters left (no statistics record).
* A merge event that would carry two flags of one kind in one step (an ASM_ERR of an open
  reassembly and one of a one-word SMD-S mPacket) counts once.
* No bound checker for the unit's internal invariants (one output word per step, the free step
  after a two-word frame end, no express word in that step) and no unit test under
  ``dv/tests`` exist; the latencies above are the stage counts of the design, not figures
  measured by a make target. The top-level tests of the RX path, the loopback tests and the
  preemption and flow-control tests of ``dv/tests`` exercise the unit (``doc/testplan.rst``).
* The interface checker of the RX MAC stream (``dv/sva/if``) was written before timestamps and
  the discard marker: it asserts TS_VALID and FRAG_ERR low on every eof, which this page and the
  interface page ("RX timestamps") now allow.
