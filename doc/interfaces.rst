Unit-to-unit interfaces
=======================

This page fixes every signal that passes between units of ``vg_tsn_mac``: names, widths, domain
and timing. Each unit's microarchitecture page (``doc/uarch``) lists its ports with these names.
Bit positions of sideband fields are in ``rtl/include/vg_sideband.vh``; register addresses in
``rtl/include/vg_regmap.vh``. ``NC`` is the number of classes, ``HDW`` the host data width.
Signal prefixes name the driving unit (``txq_``, ``tsel_``, ``txmm_``, ``txfr_``, ``ptx_`` for
pcs_tx, ``prx_`` for pcs_rx, ``ra_`` for rxra, ``rxm_`` for rxmac, ``rxc_`` for rxcls, ``psf_`` for
psfp, ``pwr_``).

General rules
-------------

* Octet order: octet 0 of a word is bits [7:0] and is the first octet on the wire. A frame's
  first octet is the first octet of its destination address. Frames on the host streams and
  inside the core carry no preamble; TX frames carry no FCS (the framer appends it); RX frames
  carry their FCS (four octets) to the host.
* Valid/ready: a transfer happens on a rising edge with ``valid && ready``. ``valid`` never
  waits for ``ready``; once ``valid`` is high its word stays stable until transferred.
* Word streams inside the core are 64 bits with ``nbytes`` (4 bits, 1..8), which is 8 except
  on the last word of a frame (``eof``), where the valid octets are the low ``nbytes``.
* Configuration from a register window is a level in the unit's domain. PCS configuration that
  enters a PMA domain crosses through ``vg_cdc_handshake`` (or is applied only while that PCS
  direction is held in soft reset, where this page says so).

Resets
------

The top level makes one datapath reset per domain, ``dp_rst_<domain>_n``, from the AND of all
four external resets and the inverse of the ``MAC_CTRL.SOFT_RST`` register bit, each through a
``vg_cdc_rst_sync_sa`` in its domain: any external reset or a soft reset resets the whole
datapath in every domain. The domain's own external reset clears it at once; any other cause is
asserted and released on the domain's clock, so a datapath signal changes only just after a
rising edge of its domain's clock under a reset from another domain (integration guide,
"Resets", which also lists each crossing and how the two sides of a crossing cell meet in
reset). Register windows
use the plain synchronized reset of their own domain (``rst_core_n`` synchronized) and keep
their values through a soft reset. Speed changes take effect through the soft reset.

Core register bus
-----------------

In ``clk_core``, from the APB bridge in pwr to each unit's register window. One access at a
time.

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
rb_req_<unit>       1    one-cycle request to the unit's window (pwr decodes address [15:12])
rb_wr               1    write (with the request)
rb_addr             12   byte offset within the window (bits [1:0] are zero)
rb_wdata            32   write data
rb_lock             1    configuration lock (level): writes to lockable registers fail
<unit>_rb_ack       1    one-cycle answer, exactly one per request, 1 to 15 cycles after it
<unit>_rb_rdata     32   read data with ack, zero otherwise
<unit>_rb_err       1    with ack: undefined offset, or a write to a lockable register while
                         ``rb_lock``; such an access changes no state
==================  ===  ======================================================================

``rb_wr``, ``rb_addr`` and ``rb_wdata`` are held stable from the request until the ack. Writes to
read-only registers are ignored without error. Counters (access ``RC``) are 32 bits, saturate at
all ones and are cleared by a write of any value.

Interrupt and status inputs to pwr (``clk_core``): ``<unit>_irq_ev`` one-cycle event pulses,
one bit per cause listed in the register map, and the link levels ``prx_block_lock``,
``prx_hi_ber``, ``prx_signal_detect`` (already synchronized to ``clk_core`` by pcs_rx) and
``ra_fault_state[1:0]``. pwr sets a cause bit on a change of each link level.

Global configuration from pwr (``clk_core`` levels): ``pwr_tx_en``, ``pwr_rx_en``,
``pwr_speed_25g``, ``pwr_max_len[13:0]`` (maximum frame length including FCS),
``pwr_jabber_len[13:0]``.

Host TX stream (AXI4-Stream slave, ``clk_host``) into txq
----------------------------------------------------------

``s_axis_tx_tvalid``, ``s_axis_tx_tready``, ``s_axis_tx_tdata[HDW-1:0]``,
``s_axis_tx_tkeep[HDW/8-1:0]``, ``s_axis_tx_tlast``, ``s_axis_tx_tdest[2:0]`` (class; values of
``NC`` and above select class ``NC-1``), ``s_axis_tx_tuser[10:0]``: timestamp command [1:0]
(0 none, 1 two-step, 2 one-step transparent update of the correctionField with the ingress
time from the PTP header's reserved field, 3 one-step origin of a Sync: originTimestamp
written with the egress time; ``VG_TSCMD_*`` in ``vg_sideband.vh``, TX framer page,
"One-step"), timestamp ID [9:2], abort [10]. TKEEP is all ones except on the last
beat, where it is a contiguous mask from bit 0 with at least one bit set. TDEST and the
timestamp fields are taken from the first beat. Abort may be raised on any beat; the host still
sends the frame to TLAST and the beats from the abort on are discarded. TREADY falls only when a
frame cannot get buffer space, and is low during a datapath reset (any external reset or
``MAC_CTRL.SOFT_RST``). A host interrupted in the middle of a frame by a datapath reset that did
not reset the host itself sends the rest of that frame to TLAST after the reset; those beats
are discarded and counted in ``TXQ_TAIL_DROPS`` (TX queue page, "Host side"), so the frame is
lost and the next frame is sent whole.

Host TX space status (``clk_host``) from txq
--------------------------------------------

``host_tx_space[NC-1:0]`` (top-level output; ``txq_tx_space`` of txq): bit ``c`` is high while
queue ``c`` can take one more frame of ``MAX_FRAME_LEN`` within ``TXQ_LIMIT[c]`` and the free
pages, ``TXQ_FILL[c] + P <= TXQ_LIMIT[c]`` and ``TXQ_FREE >= P`` with ``P = ceil((MAX_FRAME_LEN -
4) / page octets)``. Registered: computed in ``clk_core`` and carried by a two-flop
synchronizer per bit on the free-running ``clk_host``; each bit is its own level. 0 during any
datapath reset (any external reset or ``MAC_CTRL.SOFT_RST``). A bit may rise and fall late:
the worst-case lag from the transfer of a frame's TLAST beat to a status that includes its
pages is 41 host cycles on the gateway and 26 on the sensor port. A host that presents a frame
of class ``c`` only by the presenting rule of the TX queue page ("Host TX space status";
integration guide, "Host TX space status") never presents a frame that waits for room, so a
class held by PFC never stalls the frames of another class in the host FIFO. The design does
not enforce the rule. ``TXQ_TX_SPACE`` (txq window) reads the core-side register.

Host RX stream (AXI4-Stream master, ``clk_host``) from rxcls
-------------------------------------------------------------

``m_axis_rx_tvalid``, ``m_axis_rx_tready``, ``m_axis_rx_tdata[HDW-1:0]``,
``m_axis_rx_tkeep[HDW/8-1:0]`` (all ones except the last beat), ``m_axis_rx_tlast``,
``m_axis_rx_tdest[2:0]`` (class), ``m_axis_rx_tuser[95:0]`` valid on the last beat: status [15:0]
([0] FCS_ERR, [1] CODE_ERR, [2] RUNT, [3] JABBER, [4] OVERSIZE, [5] PMAC, [6] VLAN, [7] TS_VALID,
[9:8] match kind (0 unicast table hit, 1 multicast: hash or ``MCAST_ALL``, 2 broadcast, 3
promiscuous), [10] LINK_ERR, [11] FRAG_ERR, [12] MAC_CTRL, [13] SFD_ERR), timestamp [95:16]
(seconds [95:48], nanoseconds [47:16]). The frame includes its FCS. TDEST and TUSER are held
constant on every beat of a frame.

Datapath reset is the one exception to the valid/ready rule: while the datapath is held in
reset (any external reset or ``MAC_CTRL.SOFT_RST``), ``m_axis_rx_tvalid`` is low, and a beat
that was presented and not yet transferred is withdrawn. A frame cut this way never gets its
TLAST; the host discards a frame it has received without TLAST when it sets ``SOFT_RST`` or
sees a reset. After the release the first beat is the first beat of a whole frame (RX
classifier page, "Reset").

Completion stream (AXI4-Stream master, ``clk_host``)
----------------------------------------------------

``m_axis_cpl_tvalid``, ``m_axis_cpl_tready``, ``m_axis_cpl_tdata[95:0]`` (timestamp [79:0], ID
[87:80], status [95:88]), ``m_axis_cpl_tlast`` (always 1). One beat per timestamped frame, in
departure order. A timestamped frame that the TX queue drops before it starts (abort, oversize,
queue limit) gets no completion; one ended with /E/ after it started gets one with ABORTED.
Driven by the time-stamp unit.

txq and tsel (``clk_core``)
---------------------------

Queue state from txq, registered, for each class ``c``:

* ``txq_q_nonempty[NC-1:0]``: queue holds a linked descriptor (store-and-forward frame complete,
  or cut-through frame started).
* ``txq_q_head_len[NC*14-1:0]``: length (octets without FCS) of the head frame; all ones for a
  cut-through frame whose length is not yet known.

Grants from tsel, one read context ``X`` in {``exp`` (express), ``pre`` (preemptable)}:

* ``tsel_X_grant`` (one cycle) and ``tsel_X_class[2:0]``: context X takes the head frame of that
  class's queue. tsel raises a grant only for a non-empty queue, only while
  ``txq_X_busy`` is low (in the grant cycle and in the cycle before it, in which tsel decided
  it), and never in the cycle after its own grant. A return pulse ``txmm_X_ret`` in cycle ``r``
  raises ``txq_X_busy`` at the edge that ends ``r``; tsel (which also receives ``txmm_X_ret``)
  decides no grant for context X in ``r``, so no grant rises on that edge. A grant decided
  before ``r`` rises at the latest in ``r`` itself, with ``txq_X_busy`` still low.
* ``txq_X_busy`` (level): from the cycle after a grant until the context has issued its last
  buffer read of that frame (and, for a frame that has not started at the merge, has parked
  it: at most two frames not started per context); the frame's words may still sit in the
  prefetch FIFO. Also high while the context returns frames to their queues (``txmm_X_ret``).
* ``txq_class_pmac[NC-1:0]`` is not a txq output: ``tsel_pmac_map[NC-1:0]`` (tsel register,
  class goes to the preemptable MAC) goes to txq (cut-through is honoured only for express
  classes) and txmm.
* ``rxm_pause[NC-1:0]`` (registered level, from rxmac): the class's quanta timer is running
  (PAUSE mode: every bit together). tsel grants no frame of a paused class. txmm also receives
  it and starts no frame of a paused class: a granted frame that has not started (its first
  word not yet loaded by the merge) goes back to its queue through ``txmm_X_ret`` (below); a
  frame that has started finishes, and a suspended preemptable frame resumes.
* ``txq_X_requeue`` (registered, one cycle, txq): one pulse per frame that context X returned
  to its queue, after all frames of that return are back in their queues. tsel's context
  tracking counts it as a finished frame: the top level drives tsel's ``txmm_X_done`` input
  with ``txmm_X_done || txq_X_requeue`` (the two never pulse in the same cycle).
* ``tsel_gate_open[NC-1:0]``, ``tsel_credit_ok[NC-1:0]``: internal to tsel (gate control list
  and credit-based shapers).
* tsel also observes the mPacket word stream from the merge to the framer (``txmm_valid``,
  ``txfr_ready``, ``txmm_nbytes``, ``txmm_sop``, ``txmm_eop``, ``txmm_smd``, ``txmm_cont``,
  ``txmm_final``, ``txmm_pmac``, ``txmm_fc``, ``txmm_class``, section "Merge to framer" below;
  the read-context handshakes are no longer its inputs): a word is sent in
  the cycles where ``txmm_valid`` and ``txfr_ready`` are both high, and the shaper of its class
  pays for it and, at the mPacket's last word, for its preamble, SFD/SMD, padding, FCS/mCRC and
  IPG (``CBS_LINE_OVH``; MAC control, verify and respond mPackets are not class traffic). The
  TSEL clock runs in every cycle with a sent word (TXMM enable is a follow term of TSEL;
  selector page, "Credit-based shapers").
* ``txmm_cfg_hold`` (txmm level, below) also goes to tsel: with ``tsel_hold_req`` it is the
  effective hold that the guard band and the selection follow (no preemptable grant while it is
  high and preemption is active).

Read-context word streams, txq to txmm (``clk_core``)
-----------------------------------------------------

One stream per context X (``exp``, ``pre``), from the context's prefetch FIFO, first word fall
through:

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
txq_X_valid         1    word valid
txmm_X_ready        1    merge takes the word
txq_X_data          64   octets
txq_X_nbytes        4    valid octets (8 except on eof)
txq_X_sof           1    first word of a frame
txq_X_eof           1    last word of a frame
txq_X_err           1    with eof: the frame must end with /E/ (cut-through abort or
                         truncation)
txq_X_class         3    class, valid on every word
txq_X_tscmd         2    timestamp command, valid on every word
txq_X_tsid          8    timestamp ID, valid on every word
txq_X_len           14   frame length without FCS on every word, all ones if unknown
txmm_X_drop         1    one-cycle: the merge ended the current frame early (underrun); the
                         context discards the frame's remaining words itself and does not
                         present them
txmm_pre_abort      1    one-cycle, registered, preemptable context only: the merge ended the
                         frame in progress after a link failure (TX MAC merge page, "Link
                         failure"); the context discards the frame's remaining words itself and
                         does not present them, as for a drop, but counts no underrun and raises
                         no interrupt. Only while the frame's eof word has not been taken;
                         ``txmm_pre_ready`` is low from the abort decision to this pulse (but
                         for one word into an empty lane), so no word of the frame is taken in
                         its cycle
txmm_X_start        1    one-cycle, registered: the merge loaded the first word of a frame of
                         context X (its first mPacket) into its output register; the frame is
                         on the line. One pulse per frame, in the context's order
txmm_X_ret          1    one-cycle, registered: the frame at the head of the merge's lane for
                         context X is of a paused class and has not started; the merge has
                         discarded the lane. The context stops presenting words in that cycle
                         and returns every frame that has not started to its queue (TX queue
                         manager page, "Frames that have not started"). Also to tsel, which
                         decides no grant for context X in that cycle ("txq and tsel")
==================  ===  ======================================================================

For a store-and-forward frame the context presents a word on every cycle once the frame has
started (the buffer reads at about twice the line rate). The rule rests on the merge's pace:
the merge takes words from a context no faster than the line, and never reads two contexts
at the line rate at once. Over any run of cycles it takes at most three words more from
context X than there are cycles with ``txfr_ready`` high in that run (two in its lane buffer,
one in its output register); the count starts again after a ``txmm_X_drop``, ``txmm_X_ret``
or ``txmm_pre_abort`` of that context. A suspended preemptable frame ended after a link
failure is not read to its end: the merge sends one word of it and pulses ``txmm_pre_abort``,
and the context discards the rest itself (TX MAC merge page, "Link failure"). A cut-through frame can run dry; the merge then ends it
with /E/, pulses ``txmm_X_drop`` and ``txq`` counts the underrun and raises
``TX_CT_UNDERRUN``.

Merge to framer: mPacket word stream, txmm to txfr (``clk_core``, TX line section)
-----------------------------------------------------------------------------------

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
txmm_valid          1    word valid
txfr_ready          1    framer takes the word; a function of framer registers and
                         ``ptx_col_en`` only (no path from ``txmm_valid``)
txmm_data           64   octets
txmm_nbytes         4    valid octets
txmm_sop            1    first word of an mPacket
txmm_eop            1    last word of an mPacket
txmm_smd            8    with sop: the SFD or SMD octet (SFD 0xd5 for express frames, SMD-S0..3,
                         SMD-C0..3, SMD-V, SMD-R)
txmm_cont           1    with sop: continuation fragment; preamble is six octets, then the
                         SMD-C octet, then ``txmm_fcnt``
txmm_fcnt           8    with sop and cont: frag_count octet
txmm_pmac           1    mPacket belongs to the preemptable MAC (selects the CRC context)
txmm_final          1    with eop: last mPacket of the frame, append FCS; 0: append mCRC and
                         keep the frame's CRC context for its continuation
txmm_err            1    with eop: end with /E/ instead of a valid FCS
txmm_tscmd          2    timestamp command (sop of the first mPacket)
txmm_tsid           8    timestamp ID
txmm_class          3    class
==================  ===  ======================================================================

Once an mPacket has started, ``txmm_valid`` is high on every cycle the framer raises
``txfr_ready`` until eop: the framer never sees a gap inside an mPacket. ``txfr_ready`` follows
``ptx_col_en`` by one cycle; at 10G it may be high on two consecutive cycles while the framer's
hold register refills (TX framer page, "Enable fan-out and the hold register"), and over any
window its count exceeds the ``ptx_col_en`` count by at most two. Verify and respond mPackets are 60 zero octets with SMD-V or SMD-R and ``txmm_final`` low (mCRC).
``txmm_fc`` (with sop, 1 bit): the mPacket is the framer's own MAC control frame (below); the
framer counts it as a PAUSE or PFC frame sent.

Merge control (``clk_core``):

====================  ===  ====================================================================
signal                w    meaning
====================  ===  ====================================================================
tsel_hold_req         1    tsel level: hold preemptable transmission (Set-And-Hold-MAC, after the
                           hold advance; falls with Set-And-Release-MAC after the release
                           advance). While high and preemption is active, txmm starts no
                           preemptable frame and cuts one in flight at the first legal word.
txmm_preempt_active   1    txmm level, registered: MERGE_EN and verification succeeded or
                           disabled. tsel uses it for the guard band of preemptable classes.
txmm_hold_active      1    txmm level, registered: a hold has taken effect (no preemptable
                           mPacket is on the line).
txmm_cfg_hold         1    txmm level (its ``TXMM_CTRL.HOLD`` register, to pwr and tsel): the
                           software hold. The hold request that ``txmm_hold_active`` follows is
                           ``tsel_hold_req || txmm_cfg_hold``; changes only on a register write.
rxm_verify_rx         1    rxmac one-cycle event: an SMD-V mPacket with a good mCRC was received;
                           to pwr, whose merge-event register ``pwr_mm_verify_rx`` holds it until
                           txmm runs ("Power and control")
rxm_respond_rx        1    rxmac one-cycle event: an SMD-R mPacket with a good mCRC was received;
                           held for txmm as ``pwr_mm_respond_rx``
txmm_exp_done         1    one cycle: txmm took the eof word of a frame from the express context
                           (or dropped it); one pulse per frame, in grant order, for every frame
                           not returned by ``txmm_X_ret``
pwr_link_ok           1    pwr level to txmm, registered: the link is up (``prx_block_lock``,
                           no ``prx_hi_ber``, ``ra_fault_state`` OK in the previous cycle)
pwr_mm_link_chg       1    pwr to txmm: a change of ``pwr_link_ok`` held in an ungated register
                           until TXMM runs, one cycle in the merge's clock; verification restarts
                           (TX MAC merge page, "Link failure")
txmm_pre_done         1    the same for the preemptable context (the frame's final fragment, or
                           its aborting word after a link failure)
====================  ===  ====================================================================

tsel keeps, per context, the classes of the frames it has granted and txmm has not finished
(``txmm_X_done``) nor txq returned (``txq_X_requeue``), so that a class that moves between the
MACs is masked until its last frame has left the other context; frames of one class are never
reordered.

MAC control frame source, txfr to txmm (``clk_core``)
------------------------------------------------------

The framer's PAUSE/PFC generator offers whole 60-octet frames (DA to the end of the padding, no
FCS) to the merge as a third word stream with the read-context signals' rules:
``txfr_fc_valid``, ``txmm_fc_ready``, ``txfr_fc_data[63:0]``, ``txfr_fc_nbytes[3:0]``,
``txfr_fc_sof``, ``txfr_fc_eof``. Once its first word is taken the generator presents a word
on every cycle until eof. txmm takes it as an express frame ahead of express data at the next
frame boundary of the express MAC (between fragments of a preemptable frame when preemption is
active, as an express frame may go there), never cutting a frame, and marks its mPacket with
``txmm_fc``.

Automatic flow control from rxcls: ``rxc_fc_xoff[NC-1:0]`` (registered level per class): set
when the class queue fill reaches its XOFF threshold, cleared when it falls below its XON
threshold. The generator sends a pause on a rising bit, quanta zero on a falling bit, and
refreshes while a bit stays high, all only while ``TXFR_FC_CTRL.AUTO_EN`` is set.
``txfr_fc_auto_en`` (txfr level to pwr, 1 bit): that register bit, on the TXFR clock, so it
holds while TXFR is closed; while it is clear the ``rxc_fc_xoff`` levels do not act in the
framer.

Framer to PCS encoder: internal XGMII (``clk_core``, TX line section)
---------------------------------------------------------------------

``txfr_xgd[63:0]``, ``txfr_xgc[7:0]`` (the framer's output register through its fault select,
one gate level on ungated ``clk_core``), ``txfr_ts_mark`` (registered; this word carries the /S/
of a frame with a timestamp command), all advancing on ``ptx_col_en``: on a cycle with
``ptx_col_en`` high the framer presents its next word and the encoder registers the current one.
Words are idle (all lanes /I/) between frames, or remote-fault ordered sets while the fault
reaction sends them; the line keeps this while TXFR is closed. /S/ only in lane 0 or 4.

``ptx_col_en`` (pcs_tx, registered): the TX line section advances. At 25G it is high on nearly
every cycle, at 10G on about 2 cycles in 5; it is made from the fill level of the core-to-PMA
block FIFO. pcs_tx keeps its own registered copies for its encoder stages and FIFO write, so
the port register drives only the framer (which registers its own copies per stage group) and
the time-stamp unit.

Timestamp phase return (pcs_tx to tsu, ``clk_core`` through ``vg_cdc_handshake``):
``ptx_ts_valid``, ``ptx_ts_phase[6:0]`` (bit position of the first bit of the marked block
within its 64-bit PMA word: the first sync-header bit, even, 0..62, through the 66:64 gearbox;
with BASE-R FEC on the transcode bit, k for block k of the FEC block, 0..31),
``ptx_ts_idles[7:0]`` (idle blocks inserted ahead of it since the marker entered the FIFO, as
seen by the core about 3 cycles late), ``ptx_ts_depth[5:0]`` (write-side FIFO level when the
marked block was written). Two records may arrive on consecutive cycles.

Fault reaction: ``ra_rs_tx[1:0]`` (rxra to txfr, ``clk_core`` level, registered in the
framer's fault stage on ungated ``clk_core``): normal, send remote fault (local fault is being
received), or send idle only (remote fault is being received). While not normal the framer
starts no frame and sends the ordered set or idles from the next word boundary after a frame in
progress ends. The reaction needs no TXFR clock edge: while TXFR is closed the line carries
remote-fault ordered sets or idles as the state asks.

PCS RX to rate adapter (``clk_rx_pma``)
---------------------------------------

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
prx_valid           1    decoded XGMII word (one per received block, 32 of 33 cycles)
prx_xgd             64   data
prx_xgc             8    control
prx_sof             1    word carries /S/
prx_sof_phase       7    gearbox bit phase of the block carrying /S/; with BASE-R FEC on the
                         FEC decoder's arrival code of that block (BASE-R FEC page,
                         "Timestamps")
prx_link_ok         1    with ``prx_valid``: the word was decoded while block locked and not
                         hi_ber (low exactly on the local-fault words that replace the blocks)
prx_block_lock_pma  1    block lock (PMA domain level)
prx_hi_ber_pma      1    hi_ber (PMA domain level)
==================  ===  ======================================================================

While not locked or hi_ber the decoder outputs local-fault ordered sets (/Q/ with 0x01 in lane
3, in both columns). pcs_rx also synchronizes ``prx_block_lock``, ``prx_hi_ber`` and
``prx_signal_detect`` to ``clk_core`` for pwr.

BASE-R FEC (``doc/uarch/fec.rst``): with ``PRX_FEC_CTRL.FEC_EN`` the PCS block lock and
descrambler take the 66-bit blocks of the FEC decoder instead of the 64:66 gearbox (32 of 33
cycles, as before); the PCS lock state machine runs on them with signal detect gated by the FEC
block lock, and its slip moves no boundary. With ``PTX_CTRL.FEC_EN`` the FEC encoder's words
replace the 66:64 gearbox words in the same line register. The PCS state machines, scrambler
and descrambler are unchanged. New pcs_rx and pcs_tx outputs (``clk_core``):

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
ptx_fec_en          1    pcs_tx to tsu: ``PTX_CTRL.FEC_EN`` (register level, quasi-static)
prx_fec_en          1    pcs_rx to tsu: ``PRX_FEC_CTRL.FEC_EN`` (register level, quasi-static)
prx_irq_ev          2    pcs_rx to pwr, one-cycle pulses: [0] FEC_LOCK_LOSS, [1] FEC_UNCORR
                         (interrupt causes 21 and 22)
==================  ===  ======================================================================

Rate adapter to RX MAC (``clk_core``, RX line section)
------------------------------------------------------

``ra_col_en`` (registered cadence: every cycle at 25G, 2 in 5 at 10G), ``ra_xgd[63:0]``,
``ra_xgc[7:0]`` valid on ``ra_col_en``, ``ra_sof_depth[7:0]`` (FIFO depth sampled with the word
carrying /S/, for timestamp compensation), ``ra_sof_phase[6:0]`` (gearbox phase of that start),
``ra_fault_state[1:0]`` (OK, local fault, remote fault received), ``ra_rs_tx[1:0]``.
``ra_col_en_early`` (registered): the value ``ra_col_en`` takes in the next cycle; the RX MAC
makes its own registered copies of ``ra_col_en`` from it, one per stage group.
``ra_word_link_ok``, valid with ``ra_col_en``: a column of the word on ``ra_xgd``/``ra_xgc``
came from pcs_rx with ``prx_link_ok`` high (low: the word holds only local-fault columns sent
without the link, or is an idle or /E/ word of the read side); it travels through the
rate-adapter FIFO with the word, so it is in step with the data. The RX MAC ends a frame in
progress with LINK_ERR on it. The link status levels for software come from pcs_rx to pwr
(``LINK_STATUS``); the rate adapter has no separate link level.

RX MAC to classifier (``clk_core``)
-----------------------------------

No back-pressure: the classifier accepts one word per cycle and drops whole frames it cannot
store.

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
rxm_valid           1    word valid
rxm_data            64   octets, frame from DA to FCS
rxm_nbytes          4    valid octets
rxm_sof             1    first word of a frame (or of a reassembled preemptable frame)
rxm_eof             1    last word; status valid
rxm_pmac            1    word belongs to the preemptable MAC's frame (the two MACs' words may
                         interleave at fragment boundaries)
rxm_status          16   with eof: RX status bits (``vg_sideband.vh``); the classifier fills
                         VLAN and match fields
rxm_len             14   with eof: frame length in octets including FCS (before truncation)
rxm_ts              80   with eof: RX timestamp (zero and TS_VALID low until the TSU lands)
==================  ===  ======================================================================

Runts reach the classifier with ``RUNT`` set and are always dropped there. A frame over the
jabber limit is cut at the limit, ended with ``JABBER`` set; its ``rxm_len`` is the cut length
(the status leaves with the cut word, before the rest of the frame has arrived). The classifier
counts the stored length from ``rxm_nbytes`` and does not use ``rxm_len``.

Stream filtering and policing, psfp beside the classifier (``clk_core``)
------------------------------------------------------------------------

The per-stream filtering and policing unit (``rtl/psfp``, IEEE 802.1Q "Per-stream filtering and
policing") watches the same RX MAC word stream as the classifier (``rxm_valid`` .. ``rxm_pmac``
above, no back-pressure) and keeps, like the classifier, one frame context per MAC (express and
preemptable; the words of the two may interleave at fragment boundaries). It never stores or
changes a word: it hands the classifier two decisions per frame, through result registers per
context at fixed latencies, and the classifier acts on them with its existing admission and
end-of-frame discard (pages returned, the host never sees a byte of a discarded frame).

* Start decision (``psf_hdr_*``), taken when the frame's word 1 (octets 8..15: the rest of the
  source address and the first VLAN tag) has arrived: the stream handle and filter (or no
  match), the stream gate state at that moment, a filter blocked by an earlier oversize frame,
  and the internal priority value (IPV) of the gate's current entry. A frame that matches no
  filter passes unchanged.
* End decision (``psf_eof_*``), taken when the frame's last word has arrived and its length is
  known: the maximum SDU size check, the gate's octet limit of the interval and the flow meter's
  colour; the frame is discarded, or passes (yellow: with its DEI bit set on the way to the host).

``VG_PSFP_HDR_LAT`` and ``VG_PSFP_EOF_LAT`` (``rtl/include/vg_psfp_impl.vh``) are the cycles from
the word on ``rxm_*`` to the decision in the result registers; the classifier lengthens its
delay line so that its contexts see each word no earlier than the decision it needs. The whole
RX path gains at most 8 core cycles. The signal list, the discard reasons and the classifier's
use of them are on the unit page (``doc/uarch/psfp.rst``, section "Classifier interface").

Statistics of stream filtering use their own event record (one event per cycle at most, on a
frame that matched a stream filter, at its end decision): ``psf_st_valid``,
``psf_st_filter[4:0]`` (stream filter index) and ``psf_st_flags[7:0]`` (``VG_STP_*`` in
``vg_sideband.vh``: MATCH, PASS (the stream gate passed it), GATE_DROP (the gate discarded it),
SDU_PASS, SDU_DROP, RED). The statistics unit counts them in a pipe of its own (``PSF``, per
stream filter the six IEEE 802.1Q stream filter counters), read in the register window
``0xD000``; it loses none.

Interrupt causes from psfp (``psf_irq_ev``, one-cycle pulses): [0] ``PSFP_FLT_BLOCKED``, a stream
filter became blocked by an oversize frame; [1] ``PSFP_GATE_CLOSED``, a stream gate became
closed by an invalid RX frame or by an exceeded octet limit.

Power: psfp runs on the RX classifier's core clock (``clk_rxcls_core``, gate RXCLS_CORE);
``psf_idle`` (registered) joins the classifier's idle flag, and a stream-gate list event that
must be acted on while the clock is closed is a wake term of RXCLS_CORE (the power page and
the unit page say which).

PTP time bus (tsu to tsel and txfr, ``clk_core``)
--------------------------------------------------

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
tsu_time_sec        48   PTP seconds, registered, the time of the current cycle
tsu_time_ns         30   PTP nanoseconds, below 10^9; carries into seconds in the same cycle
tsu_time_step       1    one cycle: the time was set or stepped in this cycle (it may have
                         jumped back or forward by more than one increment); a frequency trim
                         does not raise it
==================  ===  ======================================================================

The clock runs on ``clk_core`` and is never gated. The fraction stays inside the unit. All
fields change together; a unit that compares times registers the bus once and compares in a
stage of its own.

TX timestamps (txfr, pcs_tx and tsu, ``clk_core``)
----------------------------------------------------

* ``tsu_tx_egress_sec[47:0]``, ``tsu_tx_egress_ns[29:0]``, ``tsu_tx_egress_fns[15:0]``
  (registered, every cycle): the predicted time at which the first bit of the 66-bit block that
  holds a word leaves the PMA interface, for the word that is in the framer's PTP stage in this
  cycle, including ``TSU_EGRESS_LAT``. The framer's PTP stage is ``VG_TXFR_PTP_LEAD`` column
  enables ahead of ``txfr_xgd`` (``vg_tx_impl.vh``); the TX line section advances in lockstep,
  so the tsu adds that lead in word times of the active speed to its estimate at ``txfr_xgd``,
  which it makes from the PCS TX FIFO level (``ptx_fifo_level[5:0]``, pcs_tx, registered write
  side level).
* ``txfr_ts_req`` (one cycle), ``txfr_ts_cmd[1:0]``, ``txfr_ts_id[7:0]``, ``txfr_ts_pmac``: the
  SFD or SMD-S word of a frame with a timestamp command other than none is in the PTP stage; the
  framer latches ``tsu_tx_egress_*`` in the same cycle. One-step frames use that value: the
  transparent update adds the egress time minus the ingress time to the correctionField, the
  origin command writes it into originTimestamp (TX framer page, "One-step"); the tsu reports
  the same seconds and nanoseconds in the completion, so the line and the completion agree
  exactly.
* ``txfr_ts_mark`` (on ``txfr_xgd``, existing) marks the /S/ word of such a frame; pcs_tx
  returns ``ptx_ts_valid``, ``ptx_ts_phase``, ``ptx_ts_idles``, ``ptx_ts_depth`` for it, in
  order, with ``ptx_ts_valid`` at a fixed time: 42 core cycles after the first core edge that
  follows the PMA-side read of the marked block (PCS TX page, "Timestamp records"), so the
  cycle of ``ptx_ts_valid`` gives the read time. Two-step frames are reported with the time
  computed from this return.
* ``txfr_ts_end`` (one cycle), ``txfr_ts_pmac``, ``txfr_ts_status[1:0]`` (``VG_TXTS_*``): the
  frame of that MAC has ended on the line (a preemptable frame: its final fragment). A frame
  with a command gets exactly one req and one end; with preemption an express frame's req and
  end may fall between those of a preemptable frame.

Completions are written when the frame ends, in the order of the ``txfr_ts_end`` pulses, with
the status bits ``VG_CPL_ST_*`` of ``vg_sideband.vh`` (valid, one-step, lost before, aborted,
not PTP, no record); an aborted frame or a one-step or origin command on a frame that is not
a PTP event message (for origin: not a Sync) gets a completion without ``VALID`` and with the
reason in the status.

RX timestamps (rxra, rxmac and tsu, ``clk_core``)
---------------------------------------------------

* The tsu watches the RX line section itself: on every ``ra_col_en`` word with /S/ in lane 0 or
  4 it records the time with ``ra_sof_depth`` (the word's delay through the rate-adapter FIFO,
  in core cycles, measured by the rate adapter for that word; rate-adapter page, "Start
  timing") and ``ra_sof_phase`` and computes the time at
  which the first bit of the block that carried the /S/ arrived at the PMA interface, minus
  ``TSU_INGRESS_LAT``; the result is ready 4 core cycles after that word.
* ``rxm_ts_take`` (one cycle), ``rxm_ts_pmac``: the last /S/ started a frame of that MAC (SFD or
  SMD-E for the express MAC, SMD-S0..3 for the preemptable one); no pulse for SMD-C, SMD-V,
  SMD-R or a bad start. rxmac raises it between 4 and 12 core cycles after the ``ra_col_en``
  cycle of the /S/ word.
* ``tsu_rx_ts_exp[79:0]``, ``tsu_rx_ts_pre[79:0]`` (seconds [79:32], nanoseconds [31:0]) and
  ``tsu_rx_ts_en``: registered, loaded in the cycle after a take of that MAC and held until the
  next one. rxmac puts the value of its MAC on ``rxm_ts`` at eof and sets ``TS_VALID`` when
  ``tsu_rx_ts_en`` is high. A preemptable frame carries the time of its SMD-S. Idle insertion
  and deletion in the rate adapter do not move a timestamp (the delay is measured for the
  word itself).

Statistics events
-----------------

Every source drives the same record, one event per cycle at most, ``clk_core``:
``<src>_st_valid``, ``<src>_st_len[13:0]`` (octets, DA to FCS, where the event has a length),
``<src>_st_class[2:0]``, ``<src>_st_flags[15:0]`` and ``<src>_st_vec[7:0]`` (PFC class-enable
vector, where a flag says). Flag bits are in ``vg_sideband.vh``.

==========  =======================  ===================================================
source      prefix                   event
==========  =======================  ===================================================
txq         ``txq_st_``              a frame dropped or cut before the line (``VG_STQ_*``)
txmm        ``txmm_st_``             merge transmit events (``VG_STM_*``)
txfr        ``txfr_st_``             a frame ended on the line (``VG_STF_*``)
tsu         ``tsu_st_``              a completion dropped (``VG_STS_*``)
rxmac       ``rxm_st_``              a frame ended, after reassembly (``VG_STR_*``)
rxmac       ``rxm_mm_st_``           merge receive events at an mPacket end (``VG_SRM_*``)
rxcls       ``rxc_st_``              a frame's fate in the classifier (``VG_STC_*``)
psfp        ``psf_st_``              a stream-filtered frame's fate (``VG_STP_*``; own record)
==========  =======================  ===================================================

The statistics unit counts every event (TX sources into the TX bank, RX sources into the RX
bank) and loses none; the owning units keep only status and counters that are not per frame.

Power and control
-----------------

Clock gating and quiesce are specified on the power page (``doc/uarch/pwr.rst``). Per gated
unit ``u`` in {``txq_host``, ``txq_core``, ``tsel``, ``txmm``, ``txfr``, ``rxmac``,
``rxcls_core``, ``rxcls_host``, ``stats``}:

========================  ====  ========================================================================
signal                    w     meaning
========================  ====  ========================================================================
``clk_<u>``               1     gated clock from the top level's ``vg_clk_gate`` (host clock for
                                ``txq_host`` and ``rxcls_host``)
``<u>_idle``              1     unit level, registered on ``clk_<u>``: nothing in flight, nothing
                                queued to act on, no register access pending, no input presented
``pwr_run_<u>``           1     pwr level in the unit's clock domain: the unit's clock has an edge at
                                the end of this cycle; masks the unit's ready and valid outputs to
                                ungated or other-domain logic
``tsel_tx_wake``          1     tsel level (ungated part): a class could start a frame (queue
                                non-empty, gate open, not paused) or its gate state changed
``txmm_merge_en``         1     txmm level (its ``TXMM_CTRL.MERGE_EN`` register): the RX MAC's verify
                                and respond events enter pwr's merge-event input register only while
                                it is set
``txmm_cfg_hold``         1     txmm level (its ``TXMM_CTRL.HOLD`` register, held while TXMM is
                                closed), to pwr and tsel: with ``tsel_hold_req`` the hold request
                                that ``txmm_hold_active`` follows; pwr's TXMM hold wake compares the
                                two; tsel's guard band and selection follow it
``txfr_fc_auto_en``       1     txfr level (its ``TXFR_FC_CTRL.AUTO_EN`` register, held while TXFR is
                                closed): only while it is set do ``rxc_fc_xoff`` wake TXFR and give the
                                deny reason FC_ACTIVE
``pwr_mm_verify_rx``      1     pwr register, ungated ``clk_core``, to txmm's verify input:
                                ``rxm_verify_rx`` (while ``txmm_merge_en``) held until
                                ``pwr_run_txmm``, so a one-cycle event on the merge's clock; a TXMM
                                wake term (power page, "Clock gating", merge-event input)
``pwr_mm_respond_rx``     1     the same for ``rxm_respond_rx``, to txmm's respond input
``ra_rx_sof_wake``        1     rxra one-cycle pulse in ``clk_core`` (from ``clk_rx_pma`` through
                                ``vg_cdc_pulse``): a /S/ word entered the rate-adapter FIFO
``pwr_q_stop_ingress``    1     pwr level in ``clk_host`` (synchronized): txq takes no new host TX
                                frame after the current one
``txq_ingress_stopped``   1     txq level in ``clk_host``: ingress is stopped at a frame boundary; while
                                it is high host TVALID is no wake of TXQ_HOST
``pwr_q_stop_tx``         1     pwr level in ``clk_core``: tsel grants no new frame (a granted or
                                suspended frame finishes)
``pwr_q_stop_egress``     1     pwr level in ``clk_core``: rxcls starts no new host RX frame
``rxc_egress_stopped``    1     rxcls level in ``clk_core``: no host RX frame is being delivered
``stats_tsu_ev_pending``  1     stats level, ungated ``clk_core``: its tsu input register holds a record
========================  ====  ========================================================================

Quiesce request, accept, deny and wake are the top-level ports ``quiesce_req``,
``quiesce_accept``, ``quiesce_deny`` and ``wake`` (``clk_host``). ``pps_out`` and ``capture_in``
belong to the time-stamp unit.
