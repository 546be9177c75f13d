Power and control ``vg_pwr``
============================

The always-on part of power and control: the APB4 slave, the bridge to the core register bus,
the global register window (0x0000), the interrupt, the per-unit clock-gate controls and the
quiesce sequencer. The sections "Clock gating" and "Quiesce" below are the specification of
power management; the unit pages say how each unit forms its idle flag.

Structure
---------

============================  =========  =====================================================
module                        domain     function
============================  =========  =====================================================
``vg_pwr_apb_slave``          clk_host   APB4 protocol; one request per access phase; PREADY
                                         low until the answer; PSTRB check
``vg_cdc_handshake`` (x2)     both       request word {write, address, wdata} host -> core;
                                         answer word {error, rdata} core -> host
``vg_pwr_rb_bridge``          clk_core   window decode (address [15:12]), one-cycle
                                         ``rb_req`` to the window, wait for ``rb_ack`` with a
                                         32-cycle time-out, error for windows not built
``vg_pwr_glb_regs``           clk_core   global registers, interrupt cause/mask/pending
``vg_cdc_sync2``              clk_host   interrupt level to the host
============================  =========  =====================================================

APB access sequence
-------------------

1. Access phase seen (``PSEL && PENABLE``) in state IDLE. A write with ``PSTRB != 4'b1111`` goes
   straight to the answer state with PSLVERR; nothing crosses.
2. The request word is offered to the request handshake until taken.
3. In ``clk_core`` the bridge takes the word, pulses ``rb_req[window]`` and holds ``rb_wr``,
   ``rb_addr`` and ``rb_wdata`` until the window's ``rb_ack``. A window whose bit in
   ``BUILT_WINDOWS`` is low (0xE000 upwards in this release: the top sets bits 0 to 13) is
   answered at
   once with an error, and so is an address whose bits [1:0] are not zero (it never reaches
   ``rb_addr``); a window that does not answer within 32 cycles is answered with an error.
4. The answer word crosses back; PREADY rises for one cycle with PRDATA (zero on an error) and
   PSLVERR.

Only one access is in flight; APB allows no more. Latency is two handshake crossings plus the
window's answer: about 20 to 40 ``clk_host`` cycles.

Reset of the register path
--------------------------

The APB slave, both handshakes and the bridge share one reset: the AND of the ``clk_host`` and
``clk_core`` resets, synchronized into each domain by a ``vg_cdc_rst_sync_sa``
(``u_rst_path_host``, ``u_rst_path_core``). The domain's own register reset asserts its copy at
once; the other domain's reset is asserted and released on this domain's clock, 2 to 3 edges
after it falls or rises. A reset of either domain therefore clears both ends of the path, and
no access can wait for an answer that a reset has discarded. Under ``rst_host_n`` alone the
bridge, ``rb_req`` and the bus signals change only just after a ``clk_core`` edge, so a register
write is taken whole or not at all (the window registers keep the ``clk_core`` reset); under
``rst_core_n`` alone PREADY, PRDATA and PSLVERR change only just after a ``clk_host`` edge. An
access made while either domain is in reset sees PREADY low until both domains run and is then
carried out. The global registers and the interrupt logic keep the ``clk_core`` reset.

Length registers
----------------

A write of ``MAX_FRAME_LEN`` or ``JABBER_LEN`` below the minimum frame (64 octets) or above the
14-bit field is refused with PSLVERR and changes nothing.

Port list
---------

See the module header of ``rtl/pwr/vg_pwr.v``: clocks and register resets of both domains, the
APB4 slave, ``irq``, the core register bus outputs (``rb_req[15:0]``, ``rb_wr``, ``rb_addr``,
``rb_wdata``, ``rb_lock``) and the ORed answers of the other windows, the global configuration
levels of ``interfaces.rst`` and the interrupt sources (``irq_ev[11:0]`` and the link levels).

Interrupt
---------

``IRQ_CAUSE`` bit *n* is set by a one-cycle event on ``irq_ev[n]`` (bits 4 and up) or by any
change of the link level that bits 0..3 name; a W1C write clears it, an event in the same cycle
wins. ``irq_core`` is the registered OR of ``IRQ_CAUSE & IRQ_MASK``; it reaches ``irq`` in
``clk_host`` through a two-flop synchronizer, 3 to 4 cycles later.

Clock gating
------------

Nine gated clocks, each from one ``vg_clk_gate`` in the top level (``en`` = the gate enable
register in pwr, ``test_en`` = ``dft_cg_test_en``, which forces every gate open):

===  ============  =========  ================================================================
id   gate          clock in   logic on the gated clock
===  ============  =========  ================================================================
0    TXQ_HOST      clk_host   TX queue ingress: AXI4-Stream slave, write side of the host FIFO
1    TXQ_CORE      clk_core   TX queue core side: packing, buffer, descriptors, read contexts,
                              its register window
2    TSEL          clk_core   selection, shapers, guard band, context FIFOs, its registers; the
                              gate control list (list execute, cycle timer, list config, banks)
                              runs on ``clk_core`` ungated, because the schedule must advance
                              every cycle
3    TXMM          clk_core   merge, verify/respond
4    TXFR          clk_core   framer and PAUSE/PFC generator
5    RXMAC         clk_core   RX MAC and reassembly; the quanta timers and the pause vector run
                              ungated, so that a pause keeps its time while the MAC is gated
6    RXCLS_CORE    clk_core   classifier, buffer, write contexts, egress reads, its registers;
                              the stream filtering and policing unit (psfp) beside it; its
                              idle input is ``rxcls_core_idle && psf_idle`` (top level)
7    RXCLS_HOST    clk_host   RX egress AXI4-Stream master, read side of the core-to-host FIFO
8    STATS         clk_core   statistics unit after its input registers (below)
===  ============  =========  ================================================================

Never gated: PCS TX, PCS RX, rate adapter, time-stamp unit, and in pwr the APB slave, the
bridge, the global registers, the interrupt, the gate controls and the sequencer.

Per gated unit ``u`` (names in ``doc/interfaces.rst``, "Power and control"):

* ``<u>_idle``: registered in the unit, on its gated clock. 1 when nothing is in flight,
  nothing is queued that the unit must act on, no register access is pending, and no input is
  being presented to it. It may be conservative (0 when the unit could stop), never the other
  way.
* ``pwr_run_<u>``: the gate enable as applied (``en || dft_cg_test_en``), registered in the
  unit's clock domain: 1 means the unit's clock has a rising edge at the end of this cycle.
  A unit ANDs with it every ready it drives to an ungated or other-domain source and every
  valid it drives to an ungated sink, so that an interface into a closed unit shows not-ready
  and no transfer is ever counted on an edge the unit does not see (for example
  ``s_axis_tx_tready`` and ``m_axis_rx_tvalid``).
* The gate enable register, ``en``, in pwr, in the unit's clock domain:
  ``busy = !PWR_CG_EN[u] || !<u>_idle || wake_<u>``; ``en`` stays 1 while ``busy`` and falls
  when ``busy`` has been 0 for ``PWR_CG_HOLD + 1`` consecutive cycles. Any ``busy`` reopens it
  on the next cycle (``en`` rises one cycle after the wake term, the unit's first edge comes one
  cycle later). While the sequencer is in DRAIN or QUIESCED the hold is skipped and a unit
  closes on its first idle cycle whatever ``PWR_CG_EN`` says (wake terms still open it).

Wake terms (computed from ungated or held signals, so that a closed unit can be reopened):

============  ==================================================================================
gate          wake terms (any)
============  ==================================================================================
TXQ_HOST      ``s_axis_tx_tvalid`` (TREADY stays low until ``pwr_run_txq_host``), except while
              ``txq_ingress_stopped`` (the quiesce ingress stop holds at a frame boundary)
TXQ_CORE      TXQ_HOST enable (synchronized to ``clk_core``; the host FIFO's write side may hold
              words the core side has not read); TSEL enable (grants are one-cycle pulses);
              register access to the txq window
TSEL          TXMM enable (done pulses, word handshakes charged to the shapers);
              ``tsel_tx_wake`` (ungated part of tsel: a class with a non-empty queue whose gate is
              open, not paused, or a gate state change for such a class), except while the
              sequencer stops new frames (DRAIN, QUIESCED); register access to the tsel window
TXMM          TXFR generator request (``txfr_fc_valid``); its merge-event input register holding
              a verify or respond event (below); its link-event register holding a change of
              the link status (below); while ``txmm_preempt_active``, the hold request
              ``tsel_hold_req || txmm_cfg_hold`` differing from ``txmm_hold_active``; express or
              preemptable context word valid; register access; TXQ_HOST enable (synchronized
              to ``clk_core`` and stretched, the same term as TXQ_CORE's: a host frame opens
              TXMM, and through TXMM's enable TSEL and TXFR, while its first beat crosses)
TXFR          TXMM enable (lockstep mPacket stream); while ``txfr_fc_auto_en``, ``rxc_fc_xoff``
              differing from its value at the last close, or any bit set (refresh); register
              access. The RS fault reaction needs no TXFR edge (TX framer page, "Fault
              reaction"), so a link fault keeps neither TXFR nor STATS open
RXMAC         ``ra_rx_sof_wake``; the start-of-frame hold after it (below); register access
RXCLS_CORE    RXMAC enable (words have no ready); RXCLS_HOST busy, that is its idle flag low,
              synchronized to ``clk_core`` (egress reads); the fall of
              the quiesce stop (resume: the cycle of the fall and four more; frames held in the
              buffer while egress was stopped are delivered); register access to the rxcls or
              the psfp window; the stream gates' wake ``psf_gate_wake`` (``gt_wake``
              of ``vg_psfp_gates`` through the psfp top: an armed list entry whose start the PTP
              time has reached, or a time step not yet seen while a gate is enabled; psfp page,
              "Stream gates, power"), and ``psf_idle`` low joins the classifier's idle flag
RXCLS_HOST    RXCLS_CORE busy, that is ``rxcls_core_idle`` low, synchronized to ``clk_host`` (the
              core-to-host FIFO's read side sees new words only on its own clock)
STATS         TXQ_CORE, TXMM, TXFR, RXMAC or RXCLS_CORE enable (their events have no ready;
              the psfp record comes from RXCLS_CORE's clock); its time-stamp-unit input
              register holding an event; register access to either of its windows (0xB000,
              0xD000)
============  ==================================================================================

Register access: the bridge raises the window's wake, waits until ``pwr_run`` of every gate of
that window is 1, then pulses ``rb_req``; the wake stays up until ``rb_ack``. The PCS, rate
adapter, time-stamp and pwr windows never wait.

RX start-of-frame wake: the rate adapter's write side (``clk_rx_pma``) sees a /S/ word entering
its FIFO and sends ``ra_rx_sof_wake`` to ``clk_core`` through ``vg_cdc_pulse``. The word leaves
the FIFO at the earliest after the FIFO's centre delay; the rate-adapter page shows that delay
exceeds the wake latency (pulse crossing, enable register, first gated edge) at both speeds, so
that the first word of a frame reaches an RX MAC that runs and no word is lost at line rate.
The pulse is a wake of RXMAC; the start-of-frame hold that follows it keeps RXMAC open for as
long as the word can stay in the rate adapter (Implementation), without restarting its hold.

Merge-event input: the RX MAC's verify and respond events (``rxm_verify_rx``,
``rxm_respond_rx``, one cycle each, never together, at least one mPacket apart) that arrive
while ``txmm_merge_en`` is set enter a one-entry register per event on the ungated clock, which
holds until TXMM runs (``pwr_run_txmm``) and so takes it; the register is a wake term of TXMM
and drives the merge's verify and respond inputs (``pwr_mm_verify_rx``, ``pwr_mm_respond_rx``),
which are therefore one-cycle events in the merge's own clock. An event of the same kind in the
cycle the register is taken keeps it set, so no event is lost. Received frames thus open TXMM
only for a verify or respond event, never for their own length.

Link-event input: ``pwr_link_ok`` (block lock, no hi_ber and the RS link-fault state OK, from
``prx_block_lock``, ``prx_hi_ber`` and ``ra_fault_state``, all in ``clk_core``) is registered
once on the ungated core clock (one cycle after the statuses) and goes to the merge as a level. A register on the ungated clock keeps its value of the previous cycle; a
difference sets a one-entry link-event register, which holds until TXMM runs, like the
merge-event register, and drives ``pwr_mm_link_chg``: the merge restarts verification on it (TX
MAC merge page, "Link failure"), also when the link failed and came back while TXMM was closed.
It is a wake term of TXMM: each change of the link opens TXMM once; a link that stays down
does not keep it open. Like a register access, a change in DRAIN or QUIESCED opens TXMM for
the cycles the merge needs to take it (the hold is skipped there), so the gates are not all
closed in those cycles; it is no wake event of the sequencer.

Statistics input: the records of the units that are never gated (the time-stamp unit) enter a
one-entry register on the ungated clock, which holds until the gated FIFO takes it; it is a wake
term. Every other source is gated, and STATS is open whenever one of them is.

Target: with the reset hold (16) and gating enabled for every unit, every gated clock is off
within 64 core cycles of the block going idle (the last word at the PMA TX interface, the last
beat on either host stream or the completion stream, the last register access, whichever is
latest; the last word of a received frame leaving the rate adapter for the RX MAC; the release
of the quiesce stops, that is the request falling or a deny). Measured by the power tests (test
plan).

A frame the block still holds has its last event still to come, so the block is not idle
while it holds one: a host frame stored in the TX buffer has its last word at the PMA TX
interface later, also one held there by the quiesce TX stop (sent after the request falls); a
received frame has its last host beat later, also one held in the RX buffer by the egress stop,
and a frame still in the receive path (PCS receive, rate-adapter FIFO, RX MAC) keeps the RX
units busy after its last word has crossed the PMA RX interface (longest at 10G, where the
words arrive on 2 cycles in 5). A gated clock that runs for such a frame is not late.

Quiesce
-------

Four-phase handshake with the SoC power controller in ``clk_host``: ``quiesce_req`` is
synchronized into ``clk_core``, where the sequencer runs beside the gate controls;
``quiesce_accept``, ``quiesce_deny`` and ``wake`` are core registers synchronized to
``clk_host`` (two flops each).

States: RUN, DRAIN, QUIESCED, DENIED.

* RUN, request rises: the drain bound counter loads ``PWR_Q_BOUND``; DRAIN.
* DRAIN: ``pwr_q_stop_ingress`` (to txq host side, synchronized) stops accepting host TX frames
  at the next frame boundary (a frame being sent by the host is taken to TLAST);
  ``pwr_q_stop_tx`` (to tsel) grants no new TX frame; ``pwr_q_stop_egress`` (to rxcls) starts no
  new host RX frame (a frame being delivered finishes). The frame on the line finishes; a
  preemptable frame in flight or suspended resumes and finishes as the merge rules allow; a
  frame being received finishes. Gates close on idle without the hold. When every gate is
  closed (and the host ingress has stopped at a boundary): QUIESCED, ``quiesce_accept`` rises.
* DRAIN, deny: a pending wake event (a /S/ seen by the rate adapter after the request, a
  ``PWR_WAKE`` write, host TVALID of a new frame after the ingress stopped) gives reason
  WAKE_PENDING (also one in the cycle in which the request is first seen, state still RUN);
  while ``txfr_fc_auto_en`` (automatic flow control on), any ``rxc_fc_xoff`` bit set (flow
  control must keep running) gives FC_ACTIVE;
  the bound counter reaching zero gives BOUND. Then DENIED: the stops are released,
  ``quiesce_deny`` rises and stays until the request falls, then RUN.
* QUIESCED: the stops stay; gates stay closed except where a wake term opens one (a register
  access is served; an arriving frame is received into the RX buffer and counted, and held
  there for the host). A /S/ seen by the rate adapter or a ``PWR_WAKE`` write raises ``wake``
  (interrupt cause WAKE). Request falls: accept and wake fall, the stops are released, RUN.

Rules for the cases the requirements name:

* Frames queued behind a PFC pause: they stay in the TX buffer and do not stop the drain; the
  quanta timers keep running ungated, so the pause ends at its time; after RUN the frames go
  when their class is released. A pause frame received during DRAIN is a /S/, so a wake:
  deny.
* A jabbering receive: the drain waits for the frame to end; a frame still being received
  when the bound runs out (a jabber, or any frame longer than ``MAX_FRAME_LEN``) gives BOUND.
* A register access in progress: it completes (the bridge answers within its time-out, inside
  the bound); accesses during DRAIN or QUIESCED are served and are neither a wake nor a reason
  to deny.

Bound: ``PWR_Q_BOUND`` = the maximum frame time plus 100 core cycles, where the maximum frame
time is ``MAX_FRAME_LEN`` + 8 (preamble, SFD) + 12 (IPG) octets at the active speed: ``(L + 20)
/ 8`` core cycles at 25G and ``(L + 20) * 5 / 16`` at 10G, rounded up, formed with shifts and
adds. It is the target at the ports: from the rise of ``quiesce_req`` to the rise of
``quiesce_accept``, in core cycles. The sequencer counts from the synchronized request, so its
drain bound is ``PWR_Q_BOUND`` less the synchronizer allowance ``Q_SYNC_CYC`` (10 core cycles,
below). Accept therefore comes within the target at the ports or the request is denied; the
power tests measure the accept time at the ports (METRIC).
Interrupt causes: QUIESCE_ACC on accept, QUIESCE_DENY on deny, WAKE on wake.

Implementation
--------------

Modules added to the structure table above, all in ``clk_core`` unless marked:

============================  =========  =====================================================
module                        domain     function
============================  =========  =====================================================
``vg_pwr_cgctl``              both       the nine gate enable registers, the wake terms, the
                                         crossings of enables, idle flags and configuration,
                                         the RX start-of-frame hold, the merge-event input
                                         register
``vg_pwr_cg`` (x9)            per gate   one gate: busy, hold counter, enable register
``vg_pwr_stretch`` (x3)       per term   a level held for 4 more cycles after it falls: the
                                         two crossing terms and the resume
``vg_pwr_qseq``               clk_core   sequencer, drain bound, accept time, wake level
``vg_cdc_sync2``              both       request, ingress-stopped and new-frame levels in;
                                         accept, deny, wake and the ingress stop out
============================  =========  =====================================================

Measured on commits 0c1ed12 and ad12af5, before the later power RTL commits (the link-failure
level and its register, the FEC and stream-filtering interrupt causes, the stream-filtering
window, the reset crossings, the cut-through wake path):
every gated clock off at most 30 core cycles after the block went idle
with the reset hold, against the 64-cycle target, on both configurations (METRIC
``cg_off_cycles_max``: ``make test-pwr_gate_idle_25g``, 30 on seed 1 and 29 on seed 2; ``make
test-sensor_pwr_gate_idle_10g``, 29 on seed 1); with one short received frame and nothing else
(the start-of-frame hold as a follow term), 30 at 25G and 29 at 10G on the gateway (``make
test-pwr_rev_rx1_25g``, ``make test-pwr_rev_rx1_10g``, seeds 1 and 2) and 30 on the sensor port
(``make test-sensor_pwr_rev_rx1_10g``, seeds 1 and 2); with ``MERGE_EN`` set and received frames,
34 (``make test-pwr_rev_merge_rx_25g``, seeds 1 and 2). Quiesce accepted at most 233 core cycles
after the request at the ports at 25G, against one maximum frame time plus 100 (293) (METRIC
``quiesce_accept_cycles_max``: ``make test-pwr_quiesce_25g``, 194 on seed 1 and 233 on seed 2;
``make test-pwr_quiesce_race_25g``, 206; ``make test-pwr_quiesce_deny_25g``, 21), and at most 514
at 10G on the sensor port, against 581 (``make test-sensor_pwr_quiesce_10g``, seed 1). The
quiesce tests do not print ``cg_off_cycles_max``; their gating monitor fails a gap in which a
gate stays open past the target.

Rules where the sections above leave a choice (they bind the RTL and the power tests):

* Reset: every gate enable resets to 1 (running) and its hold counter to 0, so every unit
  leaves reset with its clock on; with ``PWR_CG_EN`` 0 at reset the gates stay open.
* ``pwr_run_<u>`` is the enable register ORed with ``dft_cg_test_en``, a static DFT level;
  ``PWR_CG_STATUS`` [8:0] is the same in ``clk_core``, the two host gates (0, 7) and their idle
  flags seen through a two-flop synchronizer (2 to 3 core cycles late).
* Follow terms: the wake terms that accompany other gates (the TXQ_HOST enable of TXQ_CORE and
  TXMM, the TSEL, TXMM, RXMAC, RXCLS_CORE and the STATS sources' enables in the table above, RXCLS_HOST busy, RXCLS_CORE busy,
  the resume and the RX start-of-frame hold) keep a gate open while they are high but do not restart
  its hold: the gate closes when its own busy (``!PWR_CG_EN[u]``, ``!<u>_idle``, the other wake
  terms) has been 0 for ``PWR_CG_HOLD + 1`` cycles and no follow term is high. With every term
  restarting the hold, holds add up along a chain of gates (TXMM, then TSEL and TXFR, then TXQ_CORE,
  then STATS: four holds of 17 cycles, 68 cycles after TXMM goes idle), which misses the 64-cycle
  target at the reset hold. A follow term still opens a gate on the next cycle and keeps it open one
  cycle past the source's last edge, which is what the unit needs to take the source's last outputs;
  the hold is hysteresis, not needed for correctness (DRAIN skips it).
* The hold compare is ``count >= PWR_CG_HOLD``: a hold written smaller while a gate counts closes
  it at once. ``PWR_CG_EN`` bits 0 and 7, ``PWR_CG_HOLD`` and the sequencer's skip of the hold
  reach the host gates through a two-flop synchronizer; they are quasi-static, and a hold
  changing while it crosses can move only one close.
* No wake loop: a gate is never woken by the enable of a gate that it wakes, or neither could close.
  The table above has one such pair (RXCLS_CORE and RXCLS_HOST): with both enables as wake terms,
  both gates would stay open for ever once open. Each of the two therefore follows the other being
  busy on its own, never the other's enable: RXCLS_CORE follows RXCLS_HOST's idle flag low
  (synchronized to ``clk_core``), not its ``PWR_CG_EN`` bit (an ungated RXCLS_HOST needs no core
  clock while the egress is idle: RXCLS_CORE's own idle flag covers the egress work); RXCLS_HOST
  follows ``rxcls_core_idle`` low (synchronized to ``clk_host``). Their holds thus run side by side,
  not one after the other: with the RXCLS_CORE enable as its term, RXCLS_HOST closed only after the
  RXCLS_CORE hold, the crossing, the stretch and its own hold. ``rxcls_core_idle`` is low in every
  cycle in which the core side writes the core-to-host FIFO (its egress is part of the flag); it is
  registered on the RXCLS_CORE gated clock and holds 1 while that gate is closed, since the gate
  closes only on it. RXCLS_HOST's own idle flag stays low until the read side has seen the FIFOs
  empty and the core egress quiet (rxcls page), so the host gate, once open, cannot close on words
  still crossing.
* Early TX wake: TXMM follows the same synchronized and stretched TXQ_HOST enable as TXQ_CORE,
  and TSEL and TXFR follow TXMM's enable, so a host frame that wakes TXQ_HOST opens the
  selector, the merge and the framer 4 to 5 core cycles after TXQ_HOST's enable rises, before
  its first line is linked: their own wake terms (a class ready to send, a context word valid)
  would open them one after the other on the cut-through path, 2 cycles each. As a follow term
  it does not restart their holds; they close no earlier than 2 to 3 (synchronizer) plus 4
  (stretch) plus 1 core cycles after TXQ_HOST closes, TSEL and TXFR one cycle after TXMM.
* Crossing terms (TXQ_HOST enable to TXQ_CORE, RXCLS_CORE busy to RXCLS_HOST) are held for 4
  destination cycles after the synchronized level falls, so that a word written on one side
  just before it goes idle reaches the other side's pointer synchronizer while that side still
  runs, also when the hold is skipped. The three stretches of this section (these two and the
  resume) are one cell, ``vg_pwr_stretch``.
* Resume: RXCLS_CORE's idle flag is registered on its gated clock, so a gate that closed under
  the egress stop still shows idle after the stop falls. The fall of the stop is therefore a
  follow term of RXCLS_CORE for the cycle of the fall and four more: the gate's first edge comes
  at the end of the next cycle, and with frames held in the buffer the idle flag is low in the
  cycle after, while the term is still high. TSEL needs no such term: ``tsel_tx_wake`` is a
  level of registers and the stop (tsel page), high again in the first cycle after the stop
  falls when a class can start.
* The RX start-of-frame hold: after ``ra_rx_sof_wake`` (a wake, which opens RXMAC) a follow
  term of RXMAC stays high for as many core cycles as a word can stay in the rate-adapter FIFO,
  plus the 2 output registers, plus 2 cycles (the cycle in which the /S/ word is presented, on
  whose edge the RX MAC's registered idle flag falls, and one of margin). The word was written
  before the pulse reaches ``clk_core``, so at most the FIFO's words are read before it:

  =============================  ===========  ============================  ==============
  configuration, speed           FIFO words   word time (core cycles)       hold (cycles)
  =============================  ===========  ============================  ==============
  25G capable, 25G               32           32 (one word per cycle)       36
  25G capable, 10G               32           80 (2 words in 5 cycles)      84
  10G only (sensor port), 10G    16           40 (2 words in 5 cycles)      44
  =============================  ===========  ============================  ==============

  Measured against the start words' real wait (core edges from the edge that raises
  ``ra_rx_sof_wake`` to the edge at which the RX MAC takes the /S/ word), with the
  rate-adapter FIFO at its highest level (partner +100 ppm, core -100 ppm) and at 0 and
  -100/+100 ppm: at most 21 of 36 (gateway at 25G), 53 of 84 (gateway at 10G) and 28 of 44
  (sensor port) cycles (``make test-pwr_sof_hold_25g``, ``make test-pwr_sof_hold_10g``,
  ``make test-sensor_pwr_sof_hold_10g``, seed 1, on the RTL of ed9f045).

  The first word of the frame thus reaches a running RX MAC whatever ``PWR_CG_HOLD`` is, and in
  DRAIN and QUIESCED, where the hold is skipped; from then on the RX MAC's idle flag keeps it
  open. Being a follow term, the hold does not restart RXMAC's idle hold: RXMAC closes at the
  later of the end of the start-of-frame hold and ``PWR_CG_HOLD + 1`` cycles after its idle flag
  rose, so a short received frame costs no more than its own RX MAC time plus one idle hold.
  The speed is ``pwr_speed_25g`` (changed only under soft reset); the configuration is the top
  level's ``HAS_25G``.
* Wake latency designed for: from the rate adapter's ``vg_cdc_pulse`` source register to the
  first RXMAC gated edge, 5 core edges (3 in the pulse synchronizer, the enable register, the
  gated edge), 6 when the pulse crossing takes its extra edge.
* Verify and respond events reach TXMM only through the merge-event input register ("Clock
  gating"), and only while ``txmm_merge_en``: without ``MERGE_EN`` the merge drops them (TX MAC
  merge page), so they need no TXMM edge. RXMAC running does not open TXMM.
* TXMM's hold term compares ``txmm_hold_active`` with the hold request it follows, ``tsel_hold_req
  || txmm_cfg_hold`` (``TXMM_CTRL.HOLD``, a register level held while TXMM is closed), so a hold
  set by software, once taken effect, is no wake.
* TXFR's flow-control term compares ``rxc_fc_xoff`` with its value in the last cycle TXFR ran,
  and acts only while ``txfr_fc_auto_en`` (``TXFR_FC_CTRL.AUTO_EN``, a register level held
  while TXFR is closed); the deny reason FC_ACTIVE likewise. With automatic flow control off,
  the framer sends no PAUSE or PFC frame whatever ``rxc_fc_xoff`` is (TX framer page), so a class
  above its XOFF threshold neither keeps TXFR and STATS open nor denies a quiesce.
* The RS fault reaction runs in the framer's ungated fault stage, so ``ra_rs_tx`` is no wake
  term: a port in link fault (no link partner, no block lock, hi_ber) closes TXFR and STATS and
  can be quiesced.
* Register access: the bridge decodes the window, and for a gated window (txq, tsel, txmm, txfr,
  rxmac, rxcls, stats, psfp) raises that window's wake register first; it pulses ``rb_req`` only
  when the window's gates run in a cycle where the wake was already up, so the gates stay open
  from ``rb_req`` to ``rb_ack``. That adds 1 core cycle to an access of a gated window, 2 when its
  gate was closed. The txq window wakes TXQ_CORE (its registers), the rxcls and psfp windows
  RXCLS_CORE.
* Ready masking: besides the rule in "Clock gating", a unit also masks with its ``pwr_run``
  every ready and valid it drives to another gated unit whose gate can be open while its own is
  closed (for example TXMM's readies to TXQ_CORE and TXFR, whose gates open on their own wake
  terms). A closed unit's held ready would otherwise let the open side count a transfer on an
  edge the closed unit does not see.
* Accept needs every gate enable low (``dft_cg_test_en`` is not looked at: in DFT mode the
  sequencer runs on the enables), ``txq_ingress_stopped`` (synchronized) and
  ``rxc_egress_stopped``, and at least ``Q_RTT_CYC`` (10) DRAIN cycles before the deciding one:
  the round trip of the stop to the host side and of ``txq_ingress_stopped`` (and the host-side
  new-frame register) back, at most 3 host cycles (4.7 core cycles), one host register (1.6)
  and 3 core cycles, 9.3 rounded up. Without it, a controller that lifts the request and
  raises it again within that time would meet a DRAIN in which the echo of the previous stop
  still reads stopped while TXQ_HOST may have started a frame in the gap (its enable also
  reaches ``clk_core`` 2 to 3 cycles late).
* Host TVALID and the accept decision: the host TVALID deny term (the host-side new-frame
  register and its two-flop synchronizer) reaches the sequencer 3 to 5 core cycles after
  TVALID, and TVALID is no wake of TXQ_HOST while the ingress stop holds at a boundary. A TVALID
  that rises within those cycles before the deciding cycle therefore meets an accept; the host
  then sees TREADY low in QUIESCED, as the QUIESCED rule below allows. This is the one source for
  which the rule that a wake event in the deciding cycle counts as pending does not hold; the
  events /S/ and ``PWR_WAKE`` are seen in the cycle they happen.
* In DRAIN a deny reason wins over accept in the same cycle, and a wake event in the deciding
  cycle itself counts as pending, so no event falls between the drain and QUIESCED. A /S/ or
  ``PWR_WAKE`` write in the cycle in which the synchronized request is first high (state still
  RUN) is recorded in a one-cycle register and gives WAKE_PENDING in the first DRAIN cycle; a
  wake event in any DRAIN cycle leaves DRAIN in that cycle, so no other state is kept. All reasons
  true in the deny cycle are recorded in ``PWR_Q_STATUS`` [10:8], which keeps the last deny's
  reasons until the next deny. A host TVALID after the ingress stopped is a WAKE_PENDING reason
  for as long as it is high.
* Synchronizer allowance ``Q_SYNC_CYC`` = 10 core cycles, at the stated clocks (core 2.56 ns,
  host 4 ns): the request synchronizer (two ``clk_core`` flops) takes up to 3 core cycles from
  the ``quiesce_req`` edge to the first cycle the sequencer sees it; the accept synchronizer
  (two ``clk_host`` flops) takes up to 3 host cycles, 12 ns or 4.7 core cycles, from the accept
  register to ``quiesce_accept``; one more host cycle (1.6 core cycles) covers a power
  controller that samples the accept on ``clk_host``. 9.3, rounded up to 10. A slower
  ``clk_host`` than the stated 250 MHz needs a larger allowance.
* The bound counter loads ``PWR_Q_BOUND - Q_SYNC_CYC - 1`` in RUN (a register formed beside
  ``PWR_Q_BOUND``) and reaches zero in the ``(PWR_Q_BOUND - Q_SYNC_CYC)``-th DRAIN cycle, which
  denies with BOUND; accept therefore rises at most ``PWR_Q_BOUND - Q_SYNC_CYC`` core cycles after
  the first cycle the synchronized request is high (3 + 4.7 cycles of synchronizers around it: at
  the ports within ``PWR_Q_BOUND - 2.3`` core cycles of the request). A deny with BOUND reaches
  the ports between ``PWR_Q_BOUND - 6.4`` and ``PWR_Q_BOUND - 1.3`` core cycles after the request.
  ``PWR_Q_TIME`` counts the sequencer's cycles to the first cycle of the accept register
  (saturating at 2^20 - 1).
* ``PWR_Q_BOUND`` is formed in three registered stages (L + 20; the rounded-up shift, or times 5
  by a shift and an add, then the shift; plus 100) and follows a ``MAX_FRAME_LEN`` or speed
  change 3 cycles later. With the reset ``MAX_FRAME_LEN`` (1518): at 25G (1538 + 7) / 8 = 193,
  plus 100 = 293; at 10G (1538 * 5 + 15) / 16 = 481, plus 100 = 581.
* A request that falls in DRAIN (withdrawn before an answer) returns to RUN without accept or
  deny; the stops are released.
* QUIESCED: only a /S/ seen by the rate adapter or a ``PWR_WAKE`` write raises ``wake``. A host
  TVALID does not open TXQ_HOST while the ingress stop holds at a boundary (TREADY stays low)
  and does not raise ``wake``: the host and the power controller are one SoC, and the controller
  lifts the request before the host sends. The request falling releases the stop, and TVALID
  then opens TXQ_HOST. TXQ_HOST's idle flag must leave out TVALID on the same condition, or a
  TVALID that was high when the stop took hold keeps TXQ_HOST (and TXQ_CORE, TXMM, TSEL, TXFR,
  STATS) open.
  ``wake`` falls with the request, with accept.

