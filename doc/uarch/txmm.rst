TX MAC merge ``vg_txmm``
========================

Folder ``rtl/txmm`` (file list ``rtl/txmm/txmm.f``), implementation constants in
``rtl/include/vg_tx_impl.vh``, register offsets and fields in ``rtl/include/vg_regmap.vh``.
The merge is the transmit half of the IEEE 802.3 Clause 99 MAC merge sublayer. It takes four
word sources (the express and preemptable read contexts of txq, the framer's MAC control frame
source and its own verify/respond generator) and sends one mPacket word stream to the framer,
tagged with MAC, SFD/SMD, continuation, frag_count and final/cut. It cuts a preemptable frame
for an express frame or a hold, on 64-bit word boundaries and under the Clause 99 fragment
size rules, resumes it with SMD-C, runs the verify state machine and answers verify mPackets.
It starts no frame of a paused class: such a frame, not yet started, goes back to its read
context, which returns it to its queue ("Pause at the frame start").

Parameters
----------

=============  =======  ===========================================================
parameter      default  meaning (checked at elaboration)
=============  =======  ===========================================================
NUM_CLASSES    8        traffic classes, 2 to 8: width of ``tsel_pmac_map``
=============  =======  ===========================================================

Ports
-----

================================  ===  =====  ====================================================
port                              dir  width  meaning
================================  ===  =====  ====================================================
**clock and resets**
clk_core                          in   1      core clock
dp_rst_core_n                     in   1      datapath reset: lanes, merge state, verify state
                                              machine
rst_core_n                        in   1      register reset: configuration registers
pwr_run_txmm                      in   1      TXMM has a clock edge at the end of this cycle
txmm_idle                         out  1      idle flag, registered ("Clock gating")
**express read context** (X =
``exp``), from txq
txq_X_valid                       in   1      word valid (first word fall through)
txmm_X_ready                      out  1      lane buffer has room (register)
txq_X_data                        in   64     octets
txq_X_nbytes                      in   4      valid octets
txq_X_sof                         in   1      first word of a frame
txq_X_eof                         in   1      last word of a frame
txq_X_err                         in   1      with eof: end with /E/
txq_X_class                       in   3      class
txq_X_tscmd                       in   2      timestamp command
txq_X_tsid                        in   8      timestamp ID
txq_X_len                         in   14     frame length without FCS, all ones if unknown
txmm_X_drop                       out  1      one cycle: frame ended early by underrun
txmm_pre_abort                    out  1      register, one cycle: the suspended preemptable frame
                                              was ended after a link failure; the context
                                              discards its rest ("Link failure")
txmm_X_start                      out  1      register, one cycle: the first word of a frame of
                                              this context (its first mPacket) was loaded into
                                              the output register ("Pause at the frame start")
txmm_X_ret                        out  1      register, one cycle: the frame at the head of this
                                              lane is of a paused class and has not started; the
                                              merge has discarded the lane's words and the
                                              context returns its frames that have not started
**preemptable read context**                  same signals as above, X = ``pre``
**MAC control frame source**
(txfr)
txfr_fc_valid                     in   1      word valid
txmm_fc_ready                     out  1      lane buffer has room (register)
txfr_fc_data                      in   64
txfr_fc_nbytes                    in   4
txfr_fc_sof                       in   1
txfr_fc_eof                       in   1
**merge control**
tsel_pmac_map                     in   NC     not used by the merge (the read context names the
                                              MAC)
tsel_hold_req                     in   1      hold preemptable transmission (level)
rxm_verify_rx                     in   1      one cycle: SMD-V mPacket with good mCRC received
                                              (from pwr's merge-event register,
                                              ``pwr_mm_verify_rx``, on the merge's first edge)
rxm_respond_rx                    in   1      one cycle: SMD-R mPacket with good mCRC received
                                              (``pwr_mm_respond_rx``, likewise)
rxm_pause                         in   NC     class paused (rxmac's registered level, on its
                                              ungated quanta timers)
pwr_link_ok                       in   1      level: block lock, no hi_ber and the RS link-fault
                                              state OK (pwr, from ``prx_block_lock``,
                                              ``prx_hi_ber`` and ``ra_fault_state``, all in
                                              ``clk_core``)
pwr_mm_link_chg                   in   1      one cycle in the merge's clock: ``pwr_link_ok``
                                              changed since the merge's previous edge (pwr's
                                              ungated link-event register, "Clock gating")
txmm_preempt_active               out  1      register: ``MERGE_EN`` and verify state SUCCEEDED or
                                              DISABLED
txmm_hold_active                  out  1      register: a hold is in effect and no preemptable
                                              mPacket is in the merge
txmm_cfg_hold                     out  1      register level ``TXMM_CTRL.HOLD``: the software
                                              hold ("Hold and release", "Clock gating")
txmm_merge_en                     out  1      register level ``TXMM_CTRL.MERGE_EN`` ("Clock
                                              gating")
txmm_exp_done                     out  1      register, one cycle per express frame: its eof word
                                              taken (or the frame ended by underrun)
txmm_pre_done                     out  1      the same for the preemptable context (final
                                              fragment)
txmm_irq_ev                       out  2      register, one-cycle events: [0] verification
                                              succeeded, [1] verification failed
**statistics event record**
txmm_st_valid                     out  1      register: an event record
txmm_st_len                       out  14     0 (merge events carry no length)
txmm_st_class                     out  3      class of the frame for ``VG_STM_FRAG_TX``, else 0
txmm_st_flags                     out  16     ``VG_STM_*`` flags of this cycle (one or more)
txmm_st_vec                       out  8      0
**mPacket stream to txfr**
txmm_valid                        out  1      word valid (register)
txfr_ready                        in   1      framer takes the word
txmm_data                         out  64
txmm_nbytes                       out  4
txmm_sop                          out  1
txmm_eop                          out  1
txmm_smd                          out  8      SFD (0xd5), SMD-S0..3, SMD-C0..3, SMD-V, SMD-R
txmm_cont                         out  1      with sop: continuation (SMD-C) fragment
txmm_fcnt                         out  8      with sop and cont: frag_count octet
txmm_pmac                         out  1      word of the preemptable context
txmm_final                        out  1      with eop: 1 FCS, 0 mCRC (cut, verify, respond)
txmm_err                          out  1      with eop: txq error or merge underrun
txmm_fc                           out  1      the mPacket is a MAC control frame of the framer
txmm_tscmd                        out  2
txmm_tsid                         out  8
txmm_class                        out  3
**core register bus**
rb_req_txmm                       in   1
rb_wr                             in   1
rb_addr                           in   12
rb_wdata                          in   32
rb_lock                           in   1      no lockable register in this window: not used
txmm_rb_ack                       out  1      one cycle after the request
txmm_rb_rdata                     out  32
txmm_rb_err                       out  1      undefined offset, or a write out of a register's
                                              range
================================  ===  =====  ====================================================

Every output is a register except ``txmm_X_ready`` and ``txmm_fc_ready``, which are the
``!full`` flags of the lane buffers (registers inside ``vg_sync_fifo``).

Structure
---------

Modules: ``vg_txmm`` (lanes, selection, cut rule, output register, events), ``vg_txmm_verify``
(verify state machine, timers, verify and respond requests), ``vg_txmm_regs`` (register
window).

* Lane buffers: a two-entry ``vg_sync_fifo`` per stream (express, preemptable, MAC control),
  ready = ``!full``. With one pop and one push per cycle a buffer passes one word per cycle. A
  lane whose frame is suspended keeps its two words and, through ``!full``, stalls its read
  context (the context's prefetch FIFO keeps the rest; nothing is lost or repeated).
* Verify/respond lane: no buffer; the generator makes the eight words of a 60-octet zero
  mPacket (seven of 8 octets, the last of 4) from a word index when selected.
* Successor rule (express, preemptable and MAC control lanes): a word is moved to the output
  register only if it is its frame's last word, or its successor is already there (buffer
  full, or a push in the same cycle), or it is the last word of a fragment (a cut). An mPacket
  (frame start or continuation) starts only on the same condition, so inside an mPacket the
  next word exists whenever the framer asks for it. A word that breaks the rule ends the
  mPacket with ``txmm_err`` (underrun, below).
* Output register: loads when it is empty or its word is taken (``txfr_ready``). The flags
  (``txmm_valid``, ``txmm_sop``, ``txmm_eop``, ``txmm_err``, ``txmm_pmac``, ``txmm_final``,
  ``txmm_cont``, ``txmm_fc``) are reset; octets and the other fields are datapath registers
  loaded with the word.

Selection at an mPacket boundary
--------------------------------

At a boundary (no mPacket in progress, output register free), in this order:

1. MAC control frame: the control lane's head is a frame start that meets the successor rule.
   It goes between fragments of a suspended preemptable frame (it is an express frame) and
   never cuts one: only boundaries are considered here.
2. End of a suspended preemptable frame after a link failure ("Link failure"): one word of the
   frame as a continuation mPacket ended with ``txmm_err``.
3. Express frame: the express lane's head is a frame start of a class that is not paused and
   meets the successor rule.
4. Verify or respond mPacket (respond first when both are pending), only while no preemptable
   frame is suspended, and only when no express frame is ready (below) or the request has been
   pending for ``VG_TXMM_VR_WAIT`` (4095) cycles ("Verify and respond").
5. Resume of the suspended preemptable frame: no express frame is ready (below), no MAC control
   frame is ready, no hold is in effect, no link failure in this cycle (the term of "Link
   failure": the frame is ended instead, step 2), and the preemptable head meets the successor
   rule.
6. New preemptable frame: none is suspended, no express or MAC control frame is ready, no hold
   is in effect, and the preemptable head is a frame start of a class that is not paused and
   meets the successor rule.

"Ready" is the cut trigger of Clause 99: the express context shows a word of a class that is
not paused (``txq_exp_valid``, or a frame start waiting in the express lane) or the MAC control
source shows one (``txfr_fc_valid``, or a frame start in the control lane). A ready express
frame that does not yet meet the successor rule (a cut-through frame waiting for its second
word) holds back the preemptable lane; the line stays idle until it starts. An express frame of
a paused class is not ready: it neither cuts a preemptable frame nor holds back a resume, and
it is returned (next section).

Outside an mPacket, a head of the express or control lane that is not a frame start, or of the
preemptable lane when no frame of it is suspended, is discarded (the rest of a frame ended by
underrun or by a link failure).

Pause at the frame start
------------------------

IEEE 802.3 Annex 31B (as quoted publicly: 80 pause quanta, 40,960 bit times, at 25G and 60
quanta at 10G, from the last bit of the PAUSE or PFC frame at the PMA interface to the latest
start of a frame of a paused class; the figures were not checked against the standard's text
here) lets a frame already on the line finish but no new frame of a paused class start once
the reaction time has passed. The selector masks a paused class at its grant (transmission
selector page), but a frame granted before the pause can wait in the read context's prefetch
FIFO or in a lane buffer behind express traffic for longer than the reaction time. The merge's
frame-start decision therefore sees the pause vector itself:

* ``rxm_pause[c]`` (a registered level of the RX MAC's ungated quanta timers) is looked up with
  the class of the express and of the preemptable lane head (``h_class``; a class at or above
  ``NUM_CLASSES`` is never paused). A frame start of a paused class is never loaded (steps 3 and
  6 above); a frame that has started (its first mPacket loaded) is on the line and is never
  stopped, and a suspended preemptable frame is in transmission: its resume (step 5) does not
  look at the pause vector.
* Return: when the head of the express lane (no express mPacket in progress) or of the
  preemptable lane (no preemptable mPacket in progress and none suspended) is a frame start of a
  paused class, the merge pulses ``txmm_X_ret`` (registered, the cycle after) and discards the
  lane: it pops the head in that cycle and, while its discard flag is set, every word in the
  lane until the lane is empty and no word is pushed. Every word in the lane then belongs to a
  frame that has not started (no frame of the context is in progress), so nothing on the line
  is touched. The read context stops presenting words from the cycle ``txmm_X_ret`` is high and
  returns every frame it holds that has not started to the head of its queue, in order (TX
  queue manager page, "Frames that have not started"); the selector grants the class again
  when it is no longer paused. The discard flag is clear before the context presents a word
  again (the context stays out of the stream for at least four cycles).
* ``txmm_X_start`` (registered, the cycle after) pulses when the first word of a frame of that
  context is loaded into the output register (steps 3 and 6; a continuation is no start). The
  context uses it to know which of its frames have started and may no longer be returned.

Order and loss. Frames of one class come from one context in grant order (the selector's
context tracking, transmission selector page), so the frame at a lane head is the oldest frame
of its class that has not started; the returned frames go back to the front of their queues in
the same order, and the selector cannot grant those classes until the context has put every one
of them back. No frame is lost (its pages stay owned until it starts, TX queue manager page)
and no word of it has reached the framer.

Reaction time (design figures, ``clk_core`` cycles): ``rxm_pause`` follows the received frame's
end by the RX path latency (PCS RX, rate adapter, RX MAC, three cycles after the frame's eof in
the RX MAC, RX MAC page); from the cycle it is high no frame of the class starts at the merge;
a frame started in the cycle before reaches the PMA interface after the framer and PCS transmit
latency (about 15 cycles, TX framer and PCS transmit pages) and the IPG and preamble. The
reaction is thus the RX latency plus about 20 cycles, whatever the contexts and lanes hold,
far below 60 quanta at 10G (1200 core cycles) and 80 quanta at 25G (640 core cycles). Measured
on the line by ``make test-fc_rx_pfc_25g``, ``make test-fc_rx_pause_25g``, ``make
test-fc_sensor_rx_pfc_10g`` and ``make test-sensor_pwr_mix_10g`` (README, results table).

SMD and frag_count
------------------

==========================  ==================  ====================================================
mPacket                     ``txmm_smd``        other fields
==========================  ==================  ====================================================
express frame               SFD 0xd5            ``txmm_pmac`` 0, ``txmm_final`` 1
MAC control frame           SFD 0xd5            ``txmm_fc`` 1, class, tscmd and tsid 0
preemptable frame start,    SMD-S[n]            ``txmm_pmac`` 1; ``n`` is the frame count,
``MERGE_EN`` set                                advancing modulo 4 per new preemptable frame
preemptable frame,          SFD 0xd5            ``txmm_pmac`` 1, never cut; the count stays
``MERGE_EN`` clear
continuation                SMD-C[n]            ``txmm_cont`` 1, ``txmm_fcnt`` frag_count ``k``:
                                                0 for the frame's first continuation, then
                                                advancing modulo 4 per continuation; ``n`` as in
                                                the frame's SMD-S
verify / respond            SMD-V / SMD-R       60 zero octets, ``txmm_final`` 0 (mCRC),
                                                ``txmm_pmac`` 0 (the framer runs them on the
                                                express CRC context)
==========================  ==================  ====================================================

A fragment that is cut ends with ``txmm_eop`` and ``txmm_final`` 0: the framer appends the mCRC
and keeps the frame's CRC context. The final fragment (or an uncut frame) ends with
``txmm_final`` 1.

Preemption active and the cut rule
----------------------------------

``txmm_preempt_active`` (registered) is ``MERGE_EN && (verify state SUCCEEDED or DISABLED)``.
While it is low no frame is cut: a preemptable frame goes whole with SMD-S (``MERGE_EN`` set,
verification not yet succeeded or failed) or with the SFD (``MERGE_EN`` clear). A frame
suspended when preemption goes inactive is still resumed and finished with SMD-C; no new cut
is made.

A preemptable frame is cuttable if it started with ``MERGE_EN`` set and its length
(``txq_pre_len`` on its sof word) is known. A cut-through frame of unknown length is never cut
(txq makes cut-through frames only for express classes, so one reaches the preemptable context
only across a class-to-MAC map change; it then goes as one mPacket and an underrun of it is a
cut-through underrun).

The word moved into the output register becomes the last word of its fragment (a cut) when all
of these hold in that cycle:

* preemption is active and the frame is cuttable;
* an express or MAC control frame is ready, or a hold is in effect (``tsel_hold_req`` or
  ``TXMM_CTRL.HOLD``, while preemption is active);
* size rule: the fragment, with this word, holds at least ``8 x (1 + ADD_FRAG_SIZE)`` words,
  which is ``64 x (1 + ADD_FRAG_SIZE)`` octets and meets the Clause 99 minimum non-final
  fragment of ``64 x (1 + addFragSize) - 4`` octets before the mCRC (fragments are cut on word
  boundaries, so the first legal cut is at the next multiple of 8 octets);
* remainder rule: the octets of the frame after this word (``len - 8 x words sent``) are at
  least 60, so the final fragment with its FCS has at least 64 octets; the word is not the
  frame's last.

Both size conditions are known one word ahead: at each preemptable word the merge registers
whether the next word may end a fragment, from the fragment's word count (6 bits, saturating)
and the frame's remaining octets (14 bits, ``len - 8`` at the start, minus 8 per word), so the
cut decision in the load cycle is a single AND of registers and the ready/hold terms.

Consequences (the Clause 99 corner cases):

* An express frame that becomes ready before the minimum fragment has been sent waits until
  the first legal word; one that becomes ready when the remainder is under the minimum waits
  for the preemptable frame's end and follows after the IPG.
* A frame may be cut many times; each continuation must again reach the minimum fragment
  size before it can be cut.
* A frame shorter than ``8 x (1 + ADD_FRAG_SIZE) x 8 + 60`` octets is never cut.

Hold and release
----------------

While preemption is active and a hold is requested (``tsel_hold_req`` or ``TXMM_CTRL.HOLD``) no
preemptable frame starts or resumes, and a frame in flight is cut at its first legal word.
``txmm_hold_active`` is registered: hold requested, preemption active and no preemptable
mPacket in the merge (neither being loaded nor in the output register). Its rising edge is a
``VG_STM_HOLD`` event. When the request falls (release), the suspended frame resumes at the
next boundary with no express frame ready. A hold while preemption is not active has no
effect; the selector's guard band for that case uses ``txmm_preempt_active``. The hold request
is ``tsel_hold_req || TXMM_CTRL.HOLD``; the register bit leaves the unit as the level
``txmm_cfg_hold``, so that a unit outside the merge can form the same request.

Verify and respond (``vg_txmm_verify``)
---------------------------------------

States (``TXMM_STATUS[6:4]``, the Clause 30 status values): DISABLED while ``VERIFY_DIS``;
otherwise INITIAL while ``MERGE_EN`` is clear or the link is down (``pwr_link_ok`` low), in the
first cycle of the link up (the merge's registered copy of ``pwr_link_ok``, reset low by the
datapath reset, still low) and in the cycle of a link event (``pwr_mm_link_chg``, one edge
after the level changed), so a link return restarts verification once; ``MERGE_EN`` set with
the link up, from INITIAL or DISABLED, enters VERIFYING with the attempt count at 0 and a
verify request pending.

* VERIFYING: a pending verify request goes out at a boundary where no preemptable frame is
  suspended (selection step 4); its first word starts the timer and counts an attempt.
  ``rxm_respond_rx`` after at least one attempt enters SUCCEEDED (``txmm_irq_ev[0]``,
  ``VG_STM_VERIFY_OK``). When the timer expires without it: with fewer attempts than
  ``TXMM_VERIFY_LIMIT``, a new verify request; otherwise FAILED (``txmm_irq_ev[1]``,
  ``VG_STM_VERIFY_FAIL``). With the reset limit of 3: three verify mPackets, FAILED one
  ``verifyTime`` after the third.
* SUCCEEDED and FAILED are kept until ``MERGE_EN`` or ``VERIFY_DIS`` changes, the link fails
  (below) or a datapath reset.
* Restart (IEEE 802.3 Clause 99 verify state machine: its initial state on a link failure, a
  change of the preemption enable or of the verify-disable setting): ``MERGE_EN`` cleared or
  the link down holds INITIAL, which drops the verify and respond requests and stops the timer;
  ``VERIFY_DIS`` set holds DISABLED; ``MERGE_EN`` set, ``VERIFY_DIS`` cleared or the link back
  up then enters VERIFYING as above. While the state is not SUCCEEDED or DISABLED preemption is
  inactive (``txmm_preempt_active`` low, "Preemption active and the cut rule"), so after a link
  failure no frame is cut until verification has succeeded again (or is disabled).
* Timer: a millisecond prescaler counts ``TXMM_MS_CYCLES`` core cycles down (reloaded, no
  divide), and a millisecond count expires at ``TXMM_VERIFY_TIME``; both restart in the cycle
  a verify mPacket's first word is loaded, so the timer expires ``TXMM_VERIFY_TIME x
  TXMM_MS_CYCLES`` cycles after it. A retry is requested at the expiry and its verify mPacket
  starts at the next boundary where it may (on an idle merge, the cycle after the expiry).
* Respond: ``rxm_verify_rx`` while ``MERGE_EN`` is set (in any verify state) sets a respond
  request; it is sent at the next boundary where a verify or respond may go (step 4), ahead of a
  pending verify. Verify mPackets received while one is pending are answered by that one.
* Express first: a verify or respond request waits while an express frame is ready (the
  cut-trigger term of the selection) and is sent at the first boundary with none, so it never
  delays an express frame. So that an express backlog cannot hold it back without limit, a
  request pending for ``VG_TXMM_VR_WAIT`` = 4095 cycles (10.5 us at 390.625 MHz; counted from
  the cycle it is raised, restarted when its mPacket starts) goes ahead of a ready express
  frame at the next boundary where no preemptable frame is suspended. The respond thus leaves
  at most about 10.5 us plus one frame after the verify was received, far inside the shortest
  verify time the partner may use (1 ms, ``verifyTime`` 1 to 128 ms). Only then does an express
  frame wait behind it: by the eight words of the mPacket, its mCRC, IPG and preamble (about 11
  cycles), once per such request; that takes an express backlog that has kept every boundary
  for 4095 cycles.
* The verify lane's mPacket is eight words; once started it runs to its end. A verify or
  respond mPacket sent is a ``VG_STM_VERIFY_TX`` or ``VG_STM_RESPOND_TX`` event.

Link failure
------------

The link is up when the PCS receive has block lock and no hi_ber and the rate adapter's RS
link-fault state is OK (neither local nor remote fault): ``pwr_link_ok``, formed in pwr from
``prx_block_lock`` and ``prx_hi_ber`` (synchronized into ``clk_core`` in pcs_rx) and
``ra_fault_state`` (``clk_core``, rxra), so the merge needs no synchronizer of its own. A change
of it is held for the merge in pwr's ungated link-event register and reaches the merge as the
one-cycle ``pwr_mm_link_chg`` in its own clock, so a failure that comes and goes while the
merge's clock is stopped still restarts verification (power page, "Clock gating").

* Verification restarts (previous section): INITIAL while the link is down, in its first cycle
  up and in the cycle of the event; it enters VERIFYING once, in the next cycle.
* Suspended frame: a preemptable frame that is suspended when the link fails (the same term as the
  restart: the link down, its first cycle up or the event) is ended: its abort flag is set, and at
  the next boundary (selection step 2, behind a MAC control frame only) its next word is sent as a
  continuation mPacket (SMD-C, frag_count) of that one word with ``txmm_eop``, ``txmm_final`` 1
  and ``txmm_err``, so the framer ends it with /E/ instead of an FCS and closes the preemptable
  CRC context; the receiver discards the reassembly (the RX MAC discards an open reassembly on the
  link loss anyway). ``txmm_pre_done`` pulses for the frame with that word: the frame ends there.
  The rest of the frame is not read: if its eof word has not yet been taken from the context,
  ``txmm_pre_abort`` pulses in the cycle after the word is loaded, and the context discards the
  frame's remaining words itself and returns its pages, as after a drop, without counting an
  underrun (TX queue manager page, "Frames the merge ended early"); if the eof word is already in
  the lane, no pulse is sent. Either way the frame's words left in the lane (at most one after the
  aborting word) are discarded as stale words. ``txmm_pre_ready`` is low while the abort flag is
  set and the lane holds a word, and in the cycle of ``txmm_pre_abort``, so the lane takes no word
  of the frame after the decision (an empty lane takes one, which the end then sends) and the
  pulse never meets the transfer of its eof word. Reading the rest to its end instead would read
  both contexts at the line rate at once (an express frame is on the line meanwhile), which the
  buffer port does not carry in every configuration (TX queue manager page, "Packet-buffer
  arbitration"). The end is a ``VG_STM_LINK_ABORT`` event (statistics counter ``MM_LINK_ABORT``).
* A preemptable frame in progress (not suspended) and express frames are not touched: the
  framer's RS fault reaction decides what the line carries during a fault (TX framer page).
* ``MERGE_EN`` or ``VERIFY_DIS`` changing does not end a suspended frame: it is resumed and
  finished with SMD-C ("Preemption active and the cut rule").

Underrun, done pulses and drop
------------------------------

When the word moved to the output register is not its frame's last word, is not a cut, and has
no successor, it is sent with ``txmm_eop`` and ``txmm_err`` (the framer ends the mPacket with
/E/), the lane's ``txmm_X_drop`` pulses in the next cycle and txq discards the rest of the
frame. A store-and-forward frame never underruns, also not around a cut: a suspended frame's
words wait in the lane buffer and the context's prefetch FIFO, and a continuation starts only
when the successor rule holds.

``txmm_exp_done`` / ``txmm_pre_done`` pulse (registered, the cycle after) when the eof word of
a frame of that context is moved to the output register, or the frame is ended by underrun or
by a link failure (its aborting word loaded): one pulse per frame in grant order. A cut is not
a done.

Statistics events
-----------------

One record per cycle at most, registered; several flags may be set in one record when their
events fall in the same cycle: ``VG_STM_FRAG_TX`` (a continuation started: SMD-C word loaded;
``txmm_st_class`` is its class), ``VG_STM_HOLD`` (``txmm_hold_active`` rises),
``VG_STM_VERIFY_TX``, ``VG_STM_RESPOND_TX`` (first word of that mPacket loaded),
``VG_STM_VERIFY_OK``, ``VG_STM_VERIFY_FAIL`` (state entered), ``VG_STM_LINK_ABORT`` (a
suspended preemptable frame ended after a link failure: its aborting continuation word
loaded). The statistics unit counts them (``MM_FRAG_TX`` .. ``MM_VERIFY_FAIL`` and
``MM_LINK_ABORT``); the merge window has no counter of its own.

Latency and throughput
----------------------

* A word pushed into a lane buffer at an edge is in the output register one edge later when the
  output register is free (two cycles from ``txq_X_valid`` to ``txmm_valid`` on an idle merge;
  the sof word of a frame moves when its successor is pushed, the cycle after it arrives).
* Pace: the merge takes words from a read context no faster than ``txfr_ready`` (at most three
  words ahead of its count: lane buffer and output register; Unit-to-unit interfaces page,
  "Read-context word streams, txq to txmm"); it reads one context at a time at the line rate
  (a link-failure end reads no more of the frame: ``txmm_pre_abort``).
* One word per cycle inside every mPacket. Between mPackets the merge adds no cycle: the next
  mPacket's first word loads in the cycle the previous last word is taken if it is already
  movable. A resume needs no extra cycle either: the suspended lane keeps two words.
* Cut decision: in the cycle the express context first shows ``txq_exp_valid`` (or the control
  source ``txfr_fc_valid``), the preemptable word loaded in that cycle is already the last of
  its fragment when the size rules allow; the express sof word is in the output register two
  cycles later (it needs its successor), so the merge's own decision and switch take 2 cycles.

Express start budget (the requirement: an express frame queued while a 1518-octet preemptable
frame is on the line starts within 40 core cycles), gateway at 25G, from the cycle the express
queue is eligible at the selector to the first 66-bit block of the express frame at the PMA
interface, in ``clk_core`` cycles, design figures:

==============================================  ============  =================================
step                                            cycles        source
==============================================  ============  =================================
selector grant and read context to the first    5 to 6        TX queue manager page
``txq_exp_valid`` (store-and-forward: held
lines; cut-through: 3 to 4, the first line
presented at once)
merge decision and switch                       2             this page
wait for a legal cut (``ADD_FRAG_SIZE`` 0: up   0 to 8        this page (table below)
to 8 words of minimum fragment, or a remainder
under 60 octets sent to the frame end)
the fragment's mCRC, IPG and preamble with the  3 to 4        TX framer page
DIC
framer pipeline to ``txfr_xgd``                 4             TX framer page
PCS TX: S0 to S2, FIFO, PMA                     about 10      PCS transmit page
**total, design**                               **24 to 34**
==============================================  ============  =================================

The wait for a legal cut is the longer of the two Clause 99 rules: the fragment in progress
must reach ``8 x (1 + ADD_FRAG_SIZE)`` words (the minimum non-final fragment of ``64 x (1 +
addFragSize) - 4`` octets before the mCRC, on word boundaries), and a remainder under 60 octets
goes to the frame's end (at most 8 words, since a cut needs at least 60 octets after it). When
the express frame becomes ready in the first word of a fragment (a frame start or a
continuation), the first rule sets the wait; when it becomes ready with at most 8 words of the
frame left, the second. Per ``ADD_FRAG_SIZE``, the wait and the design total of the budget
above:

=================  ===============================  ==========================  =============
``ADD_FRAG_SIZE``  minimum fragment (words, octets  wait for a legal cut        total, design
                   with the mCRC)                   (words = cycles at 25G)
=================  ===============================  ==========================  =============
0                  8, 64                            0 to 8                      24 to 34
1                  16, 128                          0 to 16                     24 to 42
2                  24, 192                          0 to 24                     24 to 50
3                  32, 256                          0 to 32                     24 to 58
=================  ===============================  ==========================  =============

The target of 40 cycles is met at ``ADD_FRAG_SIZE`` 0, the reset value, and at 1 only when the
express frame does not arrive in the first words of a fragment. A larger ``addFragSize`` is the
partner's request for longer fragments (Clause 99): the longer wait is the standard's, by 8
words per step, and these figures are the bound a sweep of ``ADD_FRAG_SIZE`` 0 to 3 is checked
against (the express frame's start at the PMA minus its eligibility at the selector, plus the
host-side terms the test adds, below). Where a frame can be cut at all, the bound holds for
store-and-forward and for cut-through express frames alike: a cut-through express frame is
ready at its first word at ``txq_exp_valid`` (the cut decision needs no more), reaches the
merge 2 cycles earlier than a store-and-forward one (no held lines) and starts as soon as its
second word is pushed (the same line). Not covered by the bound: a preemptable frame of unknown
length (a cut-through frame that reached the preemptable context after a class-to-MAC map
change) is never cut, so an express frame waits for its end; while preemption is not active
(``MERGE_EN`` clear, verification not succeeded) no frame is cut; a hold does not delay express
frames; a verify or respond mPacket delays an express frame only after its 4095-cycle wait
("Verify and respond"); a MAC control frame ready at the same boundary goes first (at most 60
octets plus its IPG and preamble, about 11 cycles).

The merge's own share is the 2-cycle switch. Measured on the line by ``make
test-preempt_latency_25g`` (seed 1, the express frame's TLAST to its start block, every word
offset of the 1518-octet preemptable frame, store-and-forward express frames,
``ADD_FRAG_SIZE`` 0 only): 27.32 min, 30.61 avg, 38.82 max core cycles, against the target of
at most 40; on an idle line 27.42 cycles. Only seed 1 was run, at equal clocks. The test counts from
the host's TLAST handshake, so its figure also holds the host FIFO crossing and the link of the
frame (about 5 cycles, TX queue page, "Latencies"), which the budget above leaves out.
``ADD_FRAG_SIZE`` 1 to 3 and cut-through express frames are measured by ``make
test-preempt_latency_afs1_25g`` to ``afs3_25g`` and ``make test-preempt_latency_ct_25g``
(README, results table).

Cut-through express frame behind an uncut preemptable frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The longest case of a cut-through express frame: its first beat arrives at the host just too
late for the last legal cut of the 1518-octet preemptable frame (the word after which 60
octets or more are left; word 181 of 190), so the express frame follows the frame's end after
the IPG. Its latency is the time from that beat to the express start block, counted from the
host's first beat (``make test-preempt_latency_ct_25g`` counts so), gateway at 25G, 64-octet
express frame (two 32-octet buffer lines, two host beats each), ``TXQ_CT_THRESH`` one line.
Cycle numbers are ``clk_core`` edges after the host edge of the first beat, from a probe of
the signals on seed 1 at the worst offset (153), design figures otherwise:

====  =========================================================================  ===========
edge  event                                                                      unit
====  =========================================================================  ===========
0     first beat taken at the host (``s_axis_tx_tvalid && tready``)              txq
~8    first line in the write register and granted: link event (open, the        txq
      frame is queued cut-through): host FIFO crossing 3 to 4, second beat of
      the line 1.6, look-ahead beat 1.6, line to write register 1
9     ``txq_q_nonempty`` of the class (registered from the event)                txq
10    tsel's grant register (``tsel_exp_grant``); the read context takes the     tsel, txq
      head in that cycle; its first buffer request loses that cycle to the
      writer, which writes the frame's second and last line (the done event,
      taken with the descriptor: the frame stays a cut-through frame, no
      store-and-forward hold)
11    first line granted: a frame's first line goes ahead of the preemptable     txq
      context streaming its frame (TX queue page, "Packet-buffer arbitration")
14    ``txq_exp_valid``: input register, SRAM, OREG, prefetch FIFO bypassed;     txq, txmm
      the express frame is ready (cut trigger). The last legal cut word of the
      preemptable frame was loaded one edge before: no cut
14    words 182 to 189 of the preemptable frame: its eof word is loaded at 22    txmm
      to 22
23    the express sof word loads into the merge output register in the cycle     txmm
      the framer takes the preemptable eof word (the express lane holds it
      and its successor from about edge 16)
25    the framer's start decision at the earliest start position: /T/ of the     txfr
      1518-octet frame, IPG of 12 octets with the DIC (two idle slots)
29    preamble word with /S/ on ``txfr_xgd`` (S0 to S3 and the output register)  txfr
~38   start block at the PMA interface (PCS transmit: encoder, FIFO, scrambler,  pcs_tx
      gearbox, about 9 to 10 by the FIFO level and the clock phase)
====  =========================================================================  ===========

Total about 38 cycles (``make test-preempt_latency_ct_25g``, seed 1: max 38.13 at offset 153;
min 27.44, avg 30.73 over every offset, against the target of at most 40). A first beat a
fraction of a cycle earlier makes the last legal cut, and the express frame starts 30 to 31
cycles after it. The two txq
steps at edges 10 to 14 were 2 cycles longer before: the read context held a cut-through
frame whose done came with its take as a store-and-forward frame (both lines in the prefetch
FIFO before ``txq_X_valid``), and the first line waited for one more read of the streaming
preemptable context; the express frame then became ready 3 cycles after the last legal cut
word and started up to 41.62 cycles after its first beat (seed 1). The steps that remain are
the host-side crossing and line fill (CDC and the one-line threshold), the writer's cycle
(the writer has priority on the buffer port), the 3-cycle read, the 8 words of the uncut
frame, the IPG and the framer and PCS pipelines; none of them is specific to this case.

Register window (0x6000)
------------------------

As in the register map: ``TXMM_CTRL`` (``MERGE_EN``, ``VERIFY_DIS``, ``HOLD``,
``ADD_FRAG_SIZE``), ``TXMM_STATUS``, ``TXMM_VERIFY_TIME`` (1 to 128, reset 10),
``TXMM_VERIFY_LIMIT`` (1 to 7, reset 3) and ``TXMM_MS_CYCLES`` (1 to 2^20 - 1, reset 390625).
The offsets 0x020 to 0x034 that held event counters in earlier releases are undefined. A write
outside a register's range, or to an undefined offset, answers with ``txmm_rb_err`` and changes
nothing. Configuration is reset by ``rst_core_n`` and kept through a soft reset. Every access is
answered one cycle after the request.

Clock gating
------------

The whole unit runs on the TXMM gated clock (power page, "Clock gating").

* ``txmm_idle`` (registered): the three lane buffers and the output register are empty, no
  mPacket is in progress and no preemptable frame is suspended; the verify state machine is
  quiet (state settled, no verify or respond request pending, timer stopped: a unit in
  VERIFYING stays open, since its timer must run); no lane discard flag, abort flag or
  discard of an aborted frame is set; no word is presented (``txq_exp_valid``,
  ``txq_pre_valid``, ``txfr_fc_valid``), no ``rxm_verify_rx`` / ``rxm_respond_rx`` /
  ``pwr_mm_link_chg``, and the registered copy of ``pwr_link_ok`` equals it;
  ``txmm_hold_active`` and ``txmm_preempt_active`` equal their next values; no drop, done or
  statistics pulse and no register access is pending. The state kept while the clock stops is
  then a fixed point; ``txmm_hold_active`` and ``txmm_preempt_active`` hold their values for
  tsel.
* Levels for the wake terms of pwr: ``txmm_merge_en`` and ``txmm_cfg_hold`` are the
  ``TXMM_CTRL.MERGE_EN`` and ``TXMM_CTRL.HOLD`` bits themselves (registers of the window, reset
  by ``rst_core_n``). They hold while TXMM is closed and change only on a register write, which
  runs TXMM, so they need no run mask. ``txmm_hold_active`` follows the hold request
  ``tsel_hold_req || txmm_cfg_hold`` (while preemption is active and no preemptable mPacket is
  in the merge): a wake term that compares the hold request with ``txmm_hold_active`` has to
  take both sources, since with ``TXMM_CTRL.HOLD`` set and ``tsel_hold_req`` low
  ``txmm_hold_active`` stays 1 and a compare with ``tsel_hold_req`` alone would keep TXMM open
  for as long as the bit is set. The term ``txmm_preempt_active && ((tsel_hold_req ||
  txmm_cfg_hold) != txmm_hold_active)`` is 0 once the hold or its release has taken effect,
  whichever source it came from.
* Run masks (``pwr_run_txmm``): ``txmm_exp_ready``, ``txmm_pre_ready``, ``txmm_fc_ready`` (to
  txq and txfr, other gates), ``txmm_valid`` (to the framer, another gate), ``txmm_irq_ev`` and
  ``txmm_rb_ack`` (to pwr, ungated). So a closed merge shows not-ready to every source and no
  word to the framer.
* Link: ``pwr_link_ok`` is a level of ungated units; a change of it while TXMM is closed is
  held in pwr's link-event register, which is a wake term of TXMM and is taken at the merge's
  next edge as ``pwr_mm_link_chg`` (the same rule as the merge-event register of verify and
  respond). So a port whose link stays down closes TXMM after one wake, and a link that fails
  and returns while TXMM is closed still restarts verification. ``rxm_pause`` needs no wake
  term: a frame waiting in a lane keeps the merge open (the lanes are not empty), and a word
  presented by a context is a wake term.
* One-cycle outputs (``txmm_X_drop``, ``txmm_pre_abort``, ``txmm_X_done``, ``txmm_X_start``,
  ``txmm_X_ret``,
  statistics records) are zero while
  the unit is idle, so none is held while the clock stops; while TXMM runs, TSEL, TXQ_CORE
  (through TSEL), TXFR and STATS run too (wake table), so each pulse is seen once.
* Inputs from other gates: the framer's ``txfr_ready`` is masked there; ``txq_X_valid`` and
  ``txfr_fc_valid`` are masked by their sources and are wake terms of TXMM.

Timing
------

Timed by ``make synth CFG=sensor`` (flow synthesis and OpenSTA at the slow corner before
placement, commit ``3cbc70b``, before the merge's one verification restart per link return
(0d0c4e6) and the later TX queue commits; the gateway was not synthesized on that RTL; the later
runs of both configurations are in "Synthesis and layout", "Results"): the worst
``clk_core`` path ending in the merge has +1291.3 ps of slack (the express read context's
prefetch FIFO pointer into ``txmm_pre_done``), the worst ending in the TX queue manager +915.6
ps (``tsel_pre_class`` into a read context's line index, the selector-class path of the
transmission selector page). Longest paths by construction: the boundary selection (lane
flags, ready terms, hold) and the four-way word multiplexer into the output register; the cut
decision (registered size flags AND the ready terms) into the preemptable lane's pop and the
``txmm_final`` flag; the remaining-octet update (a 14-bit subtract and compare, registered). The
pause lookup (an ``NC``-to-1 select of the registered ``rxm_pause`` by the lane head's class, a
register of the lane buffer) enters the start terms and the ready terms; for the ready term
the class of ``txq_exp_class`` (from the context's prefetch FIFO) selects it. The verify timer
has a 20-bit down counter and an 8-bit compare, the verify/respond wait a 12-bit counter.
``txq_exp_valid`` and ``txfr_fc_valid`` enter only the ready terms.

Checks
------

Verilator ``-Wall`` and slang lint of both shipped configurations (``make lint`` checks) pass
for these files. The unit has no bench of its own; it is exercised at the top level by the
frame preemption tests (``dv/tests/preempt``: ``preempt_latency_25g``, ``preempt_verify_10g``,
``preempt_mix_25g``, ``preempt_mix_10g``, ``sensor_preempt_10g``, ``preempt_rx_errors_25g``)
and by the TX-path and loopback tests. The express start figure is printed by
``make test-preempt_latency_25g`` as ``preempt_express_latency_cycles``. After the changes for
the pause at the frame start, the verify/respond wait and the link-failure restart, these
were run and passed on every registered seed: ``sensor_pwr_mix_10g``, ``pwr_mix_25g``,
``preempt_mix_25g``, ``preempt_mix_10g``, ``preempt_latency_25g``, ``sensor_preempt_10g``,
``preempt_rx_errors_25g``, ``fc_rx_pfc_25g``, ``fc_rx_pause_25g``, ``fc_sensor_rx_pfc_10g``,
``fc_rx_pmac_ctl_25g``, ``tx_priority``, ``tx_map_change``, ``tx_linerate_25g`` and the power
tests ``pwr_rev_merge_rx_25g``, ``pwr_rev_hold_25g``, ``pwr_rev_fault_25g``,
``pwr_quiesce_25g``, ``pwr_quiesce_race_25g``, ``pwr_gate_idle_25g``; ``preempt_verify_10g``
fails in its silent-line part, whose premise (verification without a link) the restart rule
removed (README, known issues). A copy of the tree with display statements (not kept) showed
returns in ``sensor_pwr_mix_10g`` (10 returns of the preemptable context) and in
``fc_rx_pfc_25g`` (1 to 4 per seed of the express context, one of them of two frames of one
class). No test targets the link-failure end of a suspended frame.

Deviations from the interface page
----------------------------------

* Verify and respond mPackets are sent with ``txmm_pmac`` 0; the framer runs them on the
  express CRC context (TX framer page).
* ``txmm_hold_active`` is low while preemption is not active, also with a hold requested: the
  hold has no effect then.
* ``txmm_st_flags`` may carry several ``VG_STM_*`` flags in one record.
* A verify or respond mPacket waits for a boundary with no express frame ready, up to
  ``VG_TXMM_VR_WAIT`` cycles ("Verify and respond").
