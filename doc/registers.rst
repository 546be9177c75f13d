Register map
============

APB4 slave in ``clk_host``, 16-bit byte address, 32-bit registers. Every access crosses to
``clk_core`` through a request/acknowledge handshake and is served by the window of the unit
that owns bits [15:12] of the address; PREADY stays low until the answer returns.

Rules
-----

* An access to an undefined address, to a window of a unit not built in this release, a write
  with PSTRB other than 4'b1111, or a write to a lockable register while ``CFG_LOCK`` is set,
  completes with PSLVERR and changes no state. Reads of such addresses return zero.
* Writes to read-only registers are ignored and complete without error.
* Access types: ``RW`` read/write; ``RO`` read only; ``W1C`` write one to clear; ``W1S`` write one
  to set; ``RC`` 32-bit event counter, saturating at 0xFFFFFFFF, cleared by a write of any value.
* ``L`` in the lock column: the register is static configuration, read-only (PSLVERR on write)
  once ``CFG_LOCK.LOCK`` is set, until the next reset of ``clk_core``.
* Reset values apply at the core register reset (``rst_core_n``); a datapath soft reset
  (``MAC_CTRL.SOFT_RST``) clears the counters of the datapath units but keeps configuration.
* ``NC`` is the number of classes of the configuration; per-class registers above ``NC-1`` are
  undefined (PSLVERR).
* Every per-frame counter (frames, octets, drops, errors, merge and flow-control frames, dropped
  completions) is in the statistics window (``stats``). A unit window keeps its status and the
  counters that are not per frame: PCS block and BER counters, rate-adapter idle and FIFO
  counters, schedule errors, timestamps given up. Offsets that held per-frame counters in
  earlier releases are undefined (PSLVERR).

Windows
-------

==========  ======  =========================================
base        unit    contents
==========  ======  =========================================
0x0000      pwr     identity, MAC control, lengths, lock, interrupt, clock gating, quiesce
0x1000      pcs_tx  test pattern, TX PCS block counters
0x2000      pcs_rx  BER monitor settings, status, RX PCS counters
0x3000      rxra    rate adapter and link-fault status and counters
0x4000      txq     cut-through, queue limits and fill, free pages
0x5000      tsel    class-to-MAC map, gate control list, shapers
0x6000      txmm    merge control
0x7000      txfr    IPG, PAUSE/PFC generator
0x8000      rxmac   station address, PAUSE/PFC mode and status
0x9000      rxcls   filters, VLAN map, class limits and fill, flow-control levels
0xA000      tsu     PTP clock, PPS, capture, timestamp latencies and completions
0xB000      stats   RMON, per-class, merge and drop counters; snapshot
0xC000      psfp    stream identification, stream filters, flow meters (0x000..0x7FF), stream
                    gates and their lists (0x800..0xFFF); unit page ``doc/uarch/psfp.rst``
0xD000      stats   per stream filter counters (pipe ``PSF``); unit page ``doc/uarch/stats.rst``
0xE000+ \-          undefined
==========  ======  =========================================

pwr window (0x0000)
-------------------

=======  =============  ====  =====  ==========  ===================================================
offset   name           acc   lock   reset       fields
=======  =============  ====  =====  ==========  ===================================================
0x000    ID             RO           0x56474D43  "VGMC"
0x004    VERSION        RO           0x00010000  [31:16] major, [15:0] minor
0x008    CONFIG         RO           per config  [7:0] host bus octets, [11:8] classes, [15:12]
                                                 shapers, [16] 25G capable, [23:20] log2(TX
                                                 buffer KB), [27:24] log2(RX buffer KB), [31:28]
                                                 log2(GCL entries)
0x010    MAC_CTRL       RW           0x00000000  [0] TX_EN (clear: no new frame is granted;
                                                 frames already granted and the frame on the
                                                 line are sent whole), [1] RX_EN (clear: a
                                                 frame that starts while it is clear is
                                                 discarded and not counted; a frame already
                                                 started is received to its end), [4]
                                                 SPEED_25G (reads 0
                                                 and ignores writes without 25G), [8] SOFT_RST
                                                 (holds the whole datapath in reset while 1; set
                                                 it while changing SPEED_25G)
0x014    MAX_FRAME_LEN  RW    L      1518        [13:0] longest good frame, octets with FCS;
                                                 a write below 64 or above 16383 gives PSLVERR
                                                 and changes nothing
0x018    JABBER_LEN     RW    L      9728        [13:0] RX frames are cut here; a write below
                                                 64 or above 16383 gives PSLVERR
0x01C    CFG_LOCK       W1S          0           [0] LOCK
0x020    IRQ_CAUSE      W1C          0           one bit per cause, below
0x024    IRQ_MASK       RW           0           1 enables the cause onto ``irq``
0x028    LINK_STATUS    RO           \-          [0] block_lock, [1] hi_ber, [2] local fault
                                                 received, [3] remote fault received, [4] signal
                                                 detect
0x02C    IRQ_PENDING    RO           0           IRQ_CAUSE & IRQ_MASK; ``irq`` = OR of it
0x030    SCRATCH        RW           0           [31:0] free for software
0x040    PWR_CG_EN      RW           0           [8:0] clock gating enabled per gated unit, bit
                                                 = gate number below; 0 keeps that clock
                                                 running (the quiesce sequencer still gates it)
0x044    PWR_CG_HOLD    RW           16          [7:0] idle hold: a gate closes after its unit
                                                 has been idle, with no wake term, for HOLD + 1
                                                 cycles of its own clock
0x048    PWR_CG_STATUS  RO           \-          [8:0] clock running (gate enable as applied,
                                                 ``dft_cg_test_en`` included), [24:16] idle
                                                 flags
0x04C    PWR_Q_STATUS   RO           0           [1:0] sequencer state (0 RUN, 1 DRAIN, 2
                                                 QUIESCED, 3 DENIED), [4] ``wake``; [10:8]
                                                 reason of the last deny: [8] WAKE_PENDING, [9]
                                                 BOUND, [10] FC_ACTIVE (a class in XOFF while
                                                 ``TXFR_FC_CTRL.AUTO_EN`` is set)
0x050    PWR_WAKE       W1S          0           [0] write 1: a wake event (reads 0)
0x054    PWR_Q_BOUND    RO           per speed   [19:0] accept bound at the ports in core
                                                 cycles (``quiesce_req`` rise to
                                                 ``quiesce_accept`` rise): the maximum frame
                                                 time at the active speed plus 100; the drain
                                                 is denied with BOUND 10 cycles earlier, as
                                                 counted from the synchronized request
                                                 (power page, "Quiesce")
0x058    PWR_Q_TIME     RO           0           [19:0] core cycles from the request (as
                                                 synchronized) to accept, of the last accepted
                                                 quiesce
=======  =============  ====  =====  ==========  ===================================================

Interrupt causes (IRQ_CAUSE, IRQ_MASK, IRQ_PENDING): [0] BLOCK_LOCK changed, [1] HI_BER
changed, [2] LOCAL_FAULT changed, [3] REMOTE_FAULT changed, [4] PCS_TX_UFLOW (PCS TX FIFO
underflow inside a frame), [5] TX_CT_UNDERRUN, [6] TX_ERR_BLOCK (encoder substituted an error
block), [7] TX_DROP (abort or oversize), [8] RX_DROP (tail drop), [9] RA_ERR (rate-adapter FIFO
overflow or underflow), [10] CPL_OVERFLOW, [11] TSU (capture event or overrun), [12]
MM_VERIFY_OK, [13] MM_VERIFY_FAIL, [14] GCL_CFG_DONE (the operational schedule switched), [15]
GCL_CFG_ERR (ConfigChangeError), [16] STATS_SNAP (snapshot done), [17] STATS_OVF (a statistics
event was lost; never expected), [18] QUIESCE_ACC, [19] QUIESCE_DENY, [20] WAKE, [21]
FEC_LOCK_LOSS (the FEC block lock fell), [22] FEC_UNCORR (an uncorrectable FEC block while FEC
locked), [23] PSFP_FLT_BLOCKED (a stream filter became blocked by an oversize frame), [24]
PSFP_GATE_CLOSED (a stream gate became closed by an invalid RX frame or an exceeded octet
limit). The unit pages
and the unit windows below define when each event fires. ``irq`` is a level in ``clk_host``,
two-flop synchronized from the core.

Gate numbers (``PWR_CG_EN``, ``PWR_CG_STATUS``): [0] TXQ_HOST (TX queue host side,
``clk_host``), [1] TXQ_CORE, [2] TSEL (selection and shapers; the gate control list runs
ungated), [3] TXMM, [4] TXFR, [5] RXMAC (the PAUSE/PFC quanta timers run ungated), [6]
RXCLS_CORE, [7] RXCLS_HOST (``clk_host``), [8] STATS. The PCS, the rate adapter, the time-stamp
unit and the always-on part of pwr are never gated.

pcs_tx window (0x1000)
----------------------

=======  ===================  ====  ====  =====  =============================================
offset   name                 acc   lock  reset  fields
=======  ===================  ====  ====  =====  =============================================
0x000    PTX_CTRL             RW          0      [0] TEST_PATTERN: send scrambled idle blocks;
                                                 [1] FEC_EN: BASE-R FEC (Clause 74) on the
                                                 transmit line (reads 0 and ignores writes
                                                 without FEC); quasi-static: change it only
                                                 while ``MAC_CTRL.SOFT_RST`` is set
0x004    PTX_STATUS           RO          \-     [7:0] block FIFO level, core side
0x010    PTX_ERR_BLOCKS       RC          0      error blocks substituted by the encoder
0x014    PTX_IDLE_INSERTS     RC          0      idle blocks inserted by the PMA side
0x018    PTX_UNDERFLOWS       RC          0      FIFO underflows inside a frame
0x01C    PTX_TS_DROPS         RC          0      TX timestamp records dropped because the
                                                 return path was busy (its staging FIFO
                                                 full); the records after a drop pair with
                                                 the wrong frames, so TX timestamps taken
                                                 since the last read are not valid
=======  ===================  ====  ====  =====  =============================================

pcs_rx window (0x2000)
----------------------

=======  ====================  ====  ====  =====  ==========================================
offset   name                  acc   lock  reset  fields
=======  ====================  ====  ====  =====  ==========================================
0x004    PRX_BER_THRESH        RW    L     16     [15:0] invalid headers per timer period that
                                                  set hi_ber
0x008    PRX_BER_TIMER_10G     RW    L     20142  [23:0] timer period in ``clk_rx_pma`` cycles
                                                  at 10G (125 us at 161.13 MHz)
0x00C    PRX_BER_TIMER_25G     RW    L     50354  [23:0] same at 25G (125 us at 402.83 MHz)
0x010    PRX_STATUS            RO          \-     [0] block_lock, [1] hi_ber, [2] signal detect
0x020    PRX_ERR_BLOCKS        RC          0      blocks decoded to /E/
0x024    PRX_BER_COUNT         RC          0      invalid sync headers while block locked
0x028    PRX_LOCK_LOSSES       RC          0      falls of block_lock
0x02C    PRX_INVALID_SH        RC          0      invalid sync headers, locked or not
0x030    PRX_HI_BER_EVENTS     RC          0      rises of hi_ber
0x040    PRX_FEC_CTRL          RW          0      [0] FEC_EN: BASE-R FEC decoder on (reads 0
                                                  and ignores writes without FEC;
                                                  quasi-static: change only while
                                                  ``MAC_CTRL.SOFT_RST`` is set), [1]
                                                  ERR_IND_EN: uncorrectable FEC blocks set
                                                  invalid sync headers, [2] BYPASS_CORR:
                                                  correctable FEC blocks pass uncorrected
                                                  (still counted)
0x044    PRX_FEC_LOCK          RW          0x804  [7:0] N_GOOD: good FEC blocks to lock
                                                  (reset 4), [15:8] M_BAD: consecutive
                                                  uncorrectable FEC blocks to lose lock (reset
                                                  8); quasi-static (soft reset); a write with
                                                  a zero field gives PSLVERR and changes
                                                  nothing
0x048    PRX_FEC_ABILITY       RO          \-     [0] FEC ability, [1] FEC error indication
                                                  ability (both 1 when the configuration has
                                                  FEC)
0x04C    PRX_FEC_STATUS        RO          \-     [0] FEC block lock (synchronized)
0x050    PRX_FEC_CORRECTED     RC          0      FEC blocks corrected (a burst found; also
                                                  counted with BYPASS_CORR), while FEC locked
0x054    PRX_FEC_UNCORRECTED   RC          0      FEC blocks found uncorrectable, while FEC
                                                  locked
0x058    PRX_FEC_LOCK_LOSSES   RC          0      falls of the FEC block lock
=======  ====================  ====  ====  =====  ==========================================

The BER settings cross to ``clk_rx_pma`` through a handshake; the timer for the active speed is
used. The FEC settings cross as levels through two-flop synchronizers (``FEC_EN``, ``N_GOOD``
and ``M_BAD`` are quasi-static; ``ERR_IND_EN`` and ``BYPASS_CORR`` apply from the next FEC block
that leaves the decoder's buffer). The FEC counters have the meaning of the Clause 45 BASE-R FEC
corrected-blocks and uncorrected-blocks counters and follow this map's ``RC`` rule (cleared by
a write, not on read). BASE-R FEC unit page: ``doc/uarch/fec.rst``.

rxra window (0x3000)
--------------------

=======  ==============  ====  ====  =====  ===================================================
offset   name            acc   lock  reset  fields
=======  ==============  ====  ====  =====  ===================================================
0x000    RA_CTRL         RW          1      [0] FAULT_REACT: the TX side reacts to received
                                            local/remote fault
0x004    RA_STATUS       RO          \-     [1:0] fault state (0 OK, 1 local, 2 remote), [15:8]
                                            FIFO level, core side
0x010    RA_IDLE_DEL     RC          0      idle columns deleted
0x014    RA_IDLE_INS     RC          0      idle columns inserted
0x018    RA_SEQ_DEL      RC          0      repeated sequence ordered sets deleted
0x01C    RA_OVERFLOW     RC          0      FIFO overflows (words lost)
0x020    RA_UNDERFLOW    RC          0      FIFO underflows inside a frame
=======  ==============  ====  ====  =====  ===================================================

txq window (0x4000)
-------------------

=============  ==================  ====  ====  ==========  ========================================
offset         name                acc   lock  reset       fields
=============  ==================  ====  ====  ==========  ========================================
0x000          TXQ_CT_EN           RW    L     0           [NC-1:0] cut-through per class (only for
                                                           classes mapped to the express MAC, and
                                                           only for a frame that starts while at
                                                           least three pages are free; otherwise
                                                           store-and-forward)
0x004          TXQ_CT_THRESH       RW    L     line        [13:0] octets buffered before a
                                                           cut-through frame may start; reset
                                                           one buffer line (32 with the 64 KB
                                                           buffer, 16 with the 4 KB one)
0x008          TXQ_FREE            RO          pages       [15:0] free pages
0x00C          TXQ_PAGE_INFO       RO          per config  [15:0] page octets, [31:16] pages
0x010 + 4c     TXQ_LIMIT[c]        RW    L     pages       [15:0] most pages queue c may hold
0x030 + 4c     TXQ_FILL[c]         RO          0           [15:0] pages queue c holds
0x070          TXQ_TX_SPACE        RO          \-          [NC-1:0] bit c: queue c can take one
                                                           more frame of ``MAX_FRAME_LEN``
                                                           within ``TXQ_LIMIT[c]`` and the free
                                                           pages (the core side of the
                                                           ``host_tx_space`` port)
=============  ==================  ====  ====  ==========  ========================================

``TXQ_CT_THRESH`` resets to one buffer line, so that the first line written links a
cut-through frame: the cut-through latency target (at most 32 core cycles from the first
AXI4-Stream beat to the first 66-bit block) is met at the reset settings. Each further line of
threshold delays the frame start by the host beats of that line (about 3.1 core cycles on the
gateway) and only helps against a host that pauses inside a frame, which ends the frame by
underrun (``TXQ_CT_UNDERRUNS``). A value below one line acts as one line.

``TXQ_TX_SPACE[c]`` is ``TXQ_FILL[c] + P <= TXQ_LIMIT[c]`` and ``TXQ_FREE >= P``, with ``P =
ceil((MAX_FRAME_LEN - 4) / page octets)``, registered in ``clk_core`` and 0 while the datapath
is in reset. The top-level port ``host_tx_space`` is this register synchronized to
``clk_host`` (integration guide, "Host TX space status", for the rule a host follows). The
offsets 0x050 to 0x068 stay undefined.

A frame is oversize when its length plus the four FCS octets exceeds ``MAX_FRAME_LEN``.
A store-and-forward frame that needs more pages than ``min(TXQ_LIMIT[c], pages)`` can never
be stored; it is dropped and counted in ``TXQ_LIMIT_DROPS`` only (not in
``TXQ_OVERSIZE_DROPS``). Both events raise ``TX_DROP``; a discarded frame tail
(``TXQ_TAIL_DROPS``) raises no interrupt.

tsel window (0x5000)
--------------------

Transmission selector (unit page ``doc/uarch/tsel.rst``). Times are PTP times (seconds and
nanoseconds); durations are integer nanoseconds. ``GE`` is ``GCL_ENTRIES`` of the
configuration (``CONFIG[31:28]`` = log2), ``AW`` = log2(GE), ``NS`` = ``NUM_CBS``. ``WO``: a
write-only command register, reads 0.

=======  ======================  ====  ====  =========  ================================================
offset   name                    acc   lock  reset      fields
=======  ======================  ====  ====  =========  ================================================
0x000    TSEL_PMAC_MAP           RW    L     0          [NC-1:0] 1: class is sent by the preemptable MAC
0x004    TSEL_STATUS             RO          \-         [7:0] eligible classes, [15:8] non-empty queues,
                                                        [23:16] gate states in effect
0x010    GCL_CTRL                RW          0          [0] GATE_ENABLE; [1] CONFIG_CHANGE: a write
                                                        with [1] and [0] set requests a config change
                                                        (ignored while CONFIG_PENDING); reads 0.
                                                        Writing [0] = 0 stops the schedule and
                                                        cancels a pending change
0x014    GCL_STATUS              RO          0          [0] CONFIG_PENDING, [1] CCT_VALID
                                                        (ConfigChangeTime computed), [2] RUNNING
                                                        (operational list executing), [3] OPER_VALID,
                                                        [4] HOLD_REQ, [23:16] current entry index
0x018    GCL_ADMIN_GATES         RW          all ones   [NC-1:0] AdminGateStates: gate states while
                                                        the schedule is not running
0x01C    GCL_ADMIN_LIST_LEN      RW          1          [8:0] AdminControlListLength, 1 to GE
                                                        (other values: PSLVERR)
0x020    GCL_ADMIN_BASE_NS       RW          0          [29:0] AdminBaseTime ns, below 10^9
0x024    GCL_ADMIN_BASE_SEC_LO   RW          0          [31:0] AdminBaseTime seconds [31:0]
0x028    GCL_ADMIN_BASE_SEC_HI   RW          0          [15:0] AdminBaseTime seconds [47:32]
0x02C    GCL_ADMIN_CYCLE         RW          1000000    [29:0] AdminCycleTime ns, 128 to 999999999
0x030    GCL_ADMIN_CYCLE_EXT     RW          0          [29:0] AdminCycleTimeExtension ns, below 10^9
0x034    GCL_HOLD_ADV            RW          0          [15:0] hold advance, ns
0x038    GCL_REL_ADV             RW          0          [15:0] release advance, ns
0x03C    GCL_GB_MARGIN           RW          256        [15:0] ns added to every guard-band frame time
0x040    GCL_OPER_LIST_LEN       RO          0          [8:0] OperControlListLength, [24:16] entries
                                                        executed per cycle (cut at the cycle time)
0x044    GCL_OPER_BASE_NS        RO          0          OperBaseTime ns
0x048    GCL_OPER_BASE_SEC_LO    RO          0          OperBaseTime seconds [31:0]
0x04C    GCL_OPER_BASE_SEC_HI    RO          0          OperBaseTime seconds [47:32]
0x050    GCL_OPER_CYCLE          RO          0          OperCycleTime ns
0x054    GCL_OPER_CYCLE_EXT      RO          0          OperCycleTimeExtension ns
0x058    GCL_CCT_NS              RO          0          ConfigChangeTime ns (valid with CCT_VALID)
0x05C    GCL_CCT_SEC_LO          RO          0          ConfigChangeTime seconds [31:0]
0x060    GCL_CCT_SEC_HI          RO          0          ConfigChangeTime seconds [47:32]
0x064    GCL_CFG_CHANGE_ERR      RC          0          ConfigChangeError: base time in the past while
                                                        the schedule was running
0x068    GCL_LATE                RC          0          entries or cycle starts that began late because
                                                        their entry was not prefetched in time (an
                                                        error counter: 0 for every list whose entries
                                                        are at least one core cycle, 2.56 ns)
0x070    GCL_ACC_ADDR            RW          0          [AW-1:0] entry, [16] BANK (0 administrative,
                                                        1 operational)
0x074    GCL_ACC_GATES           RW          0          [NC-1:0] gate states, [9:8] operation (0 set,
                                                        1 set-and-hold, 2 set-and-release, 3 as 0)
0x078    GCL_ACC_INTERVAL        RW          0          [29:0] time interval ns, below 10^9
0x07C    GCL_ACC_CMD             WO          0          write [0] WRITE = 1: GCL_ACC_GATES and
                                                        GCL_ACC_INTERVAL are written to the
                                                        administrative entry GCL_ACC_ADDR, whose entry
                                                        field then advances by one (wraps); PSLVERR
                                                        with BANK = 1 or while CONFIG_PENDING; reads 0
0x080    GCL_RD_GATES            RO          0          read buffer: entry GCL_ACC_ADDR of bank BANK as
                                                        read after the last write of GCL_ACC_ADDR or
                                                        GCL_ACC_CMD: [7:0] gate states, [9:8] operation
0x084    GCL_RD_INTERVAL         RO          0          [29:0] its time interval
0x088    GCL_RD_END              RO          0          [29:0] its end offset in the cycle, written by
                                                        the last config change (saturated)
0x100    CBS_CTRL0               RW          0          shaper s at 0x100 + 0x20 * s, s < NS: [8]
                                                        ENABLE, [2:0] CLASS (bits above log2(NC) read
                                                        0)
0x104    CBS_IDLE_SLOPE0         RW          0          [22:0] idleSlope, bits per core cycle x 2^16
0x108    CBS_SEND_SLOPE0         RW          0          [22:0] sendSlope magnitude, bits per word
                                                        sent to the framer x 2^16 (64 - idleSlope per
                                                        cycle; the overhead octets of each mPacket
                                                        are charged at its end, see CBS_LINE_OVH)
0x10C    CBS_HI_CREDIT0          RW          0          [22:0] hiCredit, bits
0x110    CBS_LO_CREDIT0          RW          0          [22:0] loCredit magnitude, bits (credit >= -lo)
0x114    CBS_CREDIT0             RO          0          [31:0] credit, signed, bits x 2^8
0x180    CBS_LINE_OVH            RW          24         [7:0] line octets charged to the shaper of
                                                        its class for every mPacket beyond its data
                                                        and padding (preamble and SFD/SMD 8, FCS or
                                                        mCRC 4, IPG 12), all shapers
=======  ======================  ====  ====  =========  ================================================

Writes of a duration or ns field at or above its limit, of ``GCL_ADMIN_LIST_LEN`` outside 1 to
GE and of ``GCL_ADMIN_CYCLE`` below 128 complete with PSLVERR and change nothing. A
ConfigChange captures the administrative parameters (gates excepted) at the request; writes
to them while ``CONFIG_PENDING`` apply to the next ConfigChange. ``GCL_CFG_DONE`` (interrupt cause 14)
fires at each switch of the operational schedule, ``GCL_CFG_ERR`` (15) with each count of
``GCL_CFG_CHANGE_ERR``. Every access of the window answers in one core cycle: a list write is
posted and done within 7 core cycles, and the read buffer is refreshed within 7 core cycles of
the write that addressed it (the register bus spaces accesses further apart); after a schedule
switch the buffer shows the entry as it was read, until ``GCL_ACC_ADDR`` is written again. The
datapath soft reset stops the schedule and clears the RC counters, the operational values
(``GCL_OPER_*``), ``GCL_CCT_*`` and ``GCL_STATUS``; it keeps the configuration registers, both
list banks and which of them is administrative: BANK 0 reads the administrative list as
software wrote it, and the next config change starts that list; BANK 1 reads the list that was
operational before the reset (selector page, "Reset").

txmm window (0x6000)
--------------------

Terms of IEEE 802.3 Clause 99 (MAC merge sublayer) and Clause 30 (MAC merge managed objects):
``pEnable`` is ``MERGE_EN``, ``disableVerify`` is ``VERIFY_DIS``, ``addFragSize``,
``verifyTime`` and the verify limit have the registers below. Preemption is active while
``MERGE_EN`` is set and the verify state is SUCCEEDED or DISABLED (``TXMM_STATUS.PREEMPT_ACTIVE``).
No register of this window is lockable. Counters are reset by the datapath reset and cleared
by a write.

=======  =================  ====  ====  ==========  ===============================================
offset   name               acc   lock  reset       fields
=======  =================  ====  ====  ==========  ===============================================
0x000    TXMM_CTRL          RW          0           [0] MERGE_EN: preemptable frames start with
                                                    SMD-S (otherwise SFD, never cut), verification
                                                    runs; [1] VERIFY_DIS: no verification,
                                                    preemption active with MERGE_EN alone; [2]
                                                    HOLD: hold preemptable transmission (ORed with
                                                    the selector's hold request); [5:4]
                                                    ADD_FRAG_SIZE: minimum non-final fragment
                                                    (1 + ADD_FRAG_SIZE) x 64 octets including the
                                                    mCRC. Other bits read 0.
0x004    TXMM_STATUS        RO          \-          [0] express mPacket in progress, [1]
                                                    preemptable mPacket in progress, [3:2] next
                                                    SMD-S frame count, [6:4] verify state (0
                                                    DISABLED, 1 INITIAL, 2 VERIFYING, 3 SUCCEEDED,
                                                    4 FAILED), [7] PREEMPT_ACTIVE, [8]
                                                    HOLD_ACTIVE, [9] a preemptable frame is
                                                    suspended (cut, not yet resumed), [11:10]
                                                    frag_count of its next continuation, [14:12]
                                                    verify mPackets sent since verification
                                                    started
0x008    TXMM_VERIFY_TIME   RW          10          [7:0] verifyTime, milliseconds (1 to 128) from
                                                    a verify mPacket to the next one or to FAILED;
                                                    a write of another value gives PSLVERR and
                                                    changes nothing
0x00C    TXMM_VERIFY_LIMIT  RW          3           [2:0] verify mPackets sent without a respond
                                                    before FAILED (1 to 7); a write of another
                                                    value gives PSLVERR and changes nothing
0x010    TXMM_MS_CYCLES     RW          390625      [19:0] ``clk_core`` cycles per millisecond of
                                                    the verify timer (1 to 1048575; the reset
                                                    value is 1 ms at 390.625 MHz); a write of
                                                    another value gives PSLVERR and changes
                                                    nothing
=======  =================  ====  ====  ==========  ===============================================

Verify state: DISABLED while ``VERIFY_DIS``; otherwise INITIAL while ``MERGE_EN`` is clear or
the link is down (no block lock, hi_ber, or a local or remote fault), and after every link
failure. Setting ``MERGE_EN`` (or clearing ``VERIFY_DIS`` with ``MERGE_EN`` set, or the link
coming up with ``MERGE_EN`` set) enters VERIFYING: a verify mPacket goes at the next mPacket
boundary with no express frame waiting, then one every ``TXMM_VERIFY_TIME`` ms until
a respond mPacket is received (SUCCEEDED, interrupt cause ``MM_VERIFY_OK``) or the
``TXMM_VERIFY_LIMIT``-th verify has waited its ``TXMM_VERIFY_TIME`` without one (FAILED,
``MM_VERIFY_FAIL``). SUCCEEDED and FAILED are kept until ``MERGE_EN`` or ``VERIFY_DIS``
changes, the link fails or a datapath reset; clearing and setting ``MERGE_EN`` restarts the
verification. A preemptable frame suspended when the link fails is ended with /E/ and counted
in the statistics counter ``MM_LINK_ABORT`` (stats window, TXA counter 23, offset 0x4B8). A
received verify mPacket is answered by one respond mPacket while ``MERGE_EN`` is set, in every
verify state. Changes of ``ADD_FRAG_SIZE`` apply from the next fragment on.

txfr window (0x7000)
--------------------

=======  ===================  ====  ====  =======  ===============================================
offset   name                 acc   lock  reset    fields
=======  ===================  ====  ====  =======  ===============================================
0x000    TXFR_CTRL            RW          0x0c01   [0] DIC_EN (deficit idle count), [15:8] IPG
                                                   octets (values below 12 act as 12)
0x004    TXFR_FC_CTRL         RW          0        [0] PFC_MODE (0: PAUSE frames, 1: PFC frames),
                                                   [1] AUTO_EN (automatic flow control from the
                                                   RX class queue levels)
0x008    TXFR_FC_STATUS       RO          0        [7:0] classes announced XOFF (PAUSE mode: bit
                                                   0), [8] SEND pending, [9] BUSY (control frame
                                                   being presented to the merge)
0x00C    TXFR_FC_SEND         RW          0        [0] SEND: write 1 to send one PAUSE/PFC frame
                                                   (self-clearing, reads 0; the request waits in
                                                   FC_STATUS [8] until taken); [15:8]
                                                   VECTOR (PFC class-enable vector), [31:16]
                                                   QUANTA (pause_time, or the time of every
                                                   enabled class)
0x030    TXFR_FC_SA_LO        RW          0        source address octets 0..3 of the control
                                                   frames (octet 0 in [7:0])
0x034    TXFR_FC_SA_HI        RW          0        [15:0] source address octets 4..5
0x038    TXFR_FC_XOFF_QUANTA  RW          0xFFFF   [15:0] pause quanta (512 bit times) sent for
                                                   a class that rises to XOFF
0x03C    TXFR_FC_REFRESH      RW          0x7FFF   [15:0] quanta after which an XOFF still in
                                                   force is sent again; 0: never
=======  ===================  ====  ====  =======  ===============================================

The control frames go to DA 01-80-C2-00-00-01 with Ethertype 0x8808, 60 octets before the FCS.
``TXFR_FC_STATUS``, a pending ``SEND`` request and the counters are cleared by the datapath reset;
the other registers keep their values through a soft reset. Automatic frames go before a
waiting register request. The rules are on the TX framer page, "PAUSE/PFC generator".

rxmac window (0x8000)
---------------------

No register of this window is lockable. Counters are reset by the datapath reset and cleared
by a write of any value.

=======  =================  ====  ==========  ===================================================
offset   name               acc   reset       fields
=======  =================  ====  ==========  ===================================================
0x000    RXM_CTRL           RW    0x00000001  [0] FC_EN: received PAUSE/PFC frames load the
                                              quanta timers; [1] PFC_MODE: 0 PAUSE mode (PAUSE
                                              frames act, one timer pauses every class), 1 PFC
                                              mode (PFC frames act, one timer per class). Other
                                              bits read 0
0x004    RXM_STATION_LO     RW    0           station address octets 0..3 (octet 0 in [7:0]): a
                                              MAC control frame to this DA acts as one to
                                              01-80-C2-00-00-01
0x008    RXM_STATION_HI     RW    0           [15:0] station address octets 4..5
0x00C    RXM_FC_STATUS      RO    0           [NC-1:0] ``rxm_pause``: the class is paused;
                                              cleared, with the quanta timers, by the
                                              datapath reset
=======  =================  ====  ==========  ===================================================

A good PAUSE or PFC frame is a frame of either MAC (an express frame, or a preemptable frame
after reassembly) with Ethertype 0x8808 at octets 12..13,
DA 01-80-C2-00-00-01 or the station address, length 64 octets with FCS and no bad status bit;
its opcode is 0x0001 (PAUSE) or 0x0101 (PFC). A pause quanta is 512 bit times, eight words of
the RX line section, so no setting depends on the speed. In PAUSE mode a good PAUSE frame loads
one timer with its pause_time (octets 16..17) and ``rxm_pause`` is all ones while it runs. In
PFC mode a good PFC frame loads, for each bit ``i`` set in its class-enable vector (octet 17),
the timer of class ``i`` with its pause_time ``i`` (octets 18 + 2i .. 19 + 2i); bits ``i`` at or
above ``NC`` are ignored. A load replaces the running value, and zero releases at once. Clearing
``FC_EN`` stops loads and lets running timers expire; a change of ``PFC_MODE`` clears every
timer. Every MAC control frame (Ethertype 0x8808) is dropped by the classifier unless
``RXC_CTRL.FWD_MAC_CTRL`` is set (rxcls window).

rxcls window (0x9000)
---------------------

==============  ================  ====  ====  ==========  ==========================================
offset          name              acc   lock  reset       fields
==============  ================  ====  ====  ==========  ==========================================
0x000           RXC_CTRL          RW          0x00000004  [0] PROMISC, [1] FWD_BAD (forward bad
                                                          frames with status instead of dropping),
                                                          [2] BCAST_EN, [3] MCAST_ALL, [4]
                                                          FWD_MAC_CTRL (pass MAC control frames,
                                                          Ethertype 0x8808, to the host), [10:8]
                                                          DEFAULT_CLASS (untagged frames)
0x004           RXC_PCP_MAP       RW    L     0x00FAC688  [3p+2:3p] class of PCP value p (identity)
0x010 + 4c      RXC_LIMIT[c]      RW    L     pages       [15:0] most pages class c may hold
0x030 + 4c      RXC_FILL[c]       RO          0           [15:0] pages class c holds
0x074           RXC_FREE          RO          pages - 2   [15:0] free pages (each of the two write
                                                          contexts holds one spare page)
0x07C           RXC_PAGE_INFO     RO          per config  [15:0] page octets, [31:16] pages
0x080 + 4c      RXC_XOFF[c]       RW    L     0xFFFF      [15:0] pages: ``rxc_fc_xoff[c]`` rises
                                                          when ``RXC_FILL[c]`` reaches this value
0x0A0 + 4c      RXC_XON[c]        RW    L     0           [15:0] pages: ``rxc_fc_xoff[c]`` falls
                                                          when ``RXC_FILL[c]`` is below this value
0x0C0           RXC_FC_STATUS     RO          0           [NC-1:0] ``rxc_fc_xoff``
0x100 + 8i      RXC_UC_LO[i]      RW          0           DA octets 0..3 of entry i (octet 0 in [7:0])
0x104 + 8i      RXC_UC_HI[i]      RW          0           [15:0] DA octets 4..5, [31] VALID
0x200 + 4j      RXC_MC_HASH[j]    RW          0           bins 32j .. 32j+31
==============  ================  ====  ====  ==========  ==========================================

Address filter: a frame is accepted when its DA is broadcast (all ones) and ``BCAST_EN``; or a
unicast DA (octet 0 bit 0 clear) matches a valid entry of the 16-entry table; or a multicast DA
(octet 0 bit 0 set, not broadcast) has its hash bin set, or ``MCAST_ALL``; or ``PROMISC``. The
hash bin is the low eight bits of the CRC-32 of the six DA octets computed as the FCS is (the
value Python's ``zlib.crc32`` returns for those octets); bin ``b`` is bit ``b[4:0]`` of
``RXC_MC_HASH[b[7:5]]``. The match kind goes into the RX status [9:8]: 0 unicast table hit, 1
multicast (hash or ``MCAST_ALL``), 2 broadcast, 3 promiscuous.

Class: a frame whose Ethertype at octets 12..13 is 0x8100, or 0x88A8 (outer tag; the PCP is
taken from the outer tag), gets the class ``RXC_PCP_MAP[PCP]``; an untagged frame gets
``DEFAULT_CLASS``. A class at or above ``NC`` is taken as ``NC-1``.

Flow-control levels: ``rxc_fc_xoff[c]`` is a registered level per class, set while
``RXC_FILL[c] >= RXC_XOFF[c]`` and cleared when ``RXC_FILL[c] < RXC_XON[c]``; in between it
keeps its value (set wins when both hold, so an ``XON`` above ``XOFF`` gives a level that
follows ``fill >= XOFF``). The fill counts pages of the class's queued frames and of its frames
being received (``RXC_FILL``). The reset values never set it. The framer sends PAUSE or PFC
frames from these levels (txfr window).

Frames that never reach the host and are not tail drops: a MAC control frame (Ethertype 0x8808
at octets 12..13) is dropped at its first buffer line and takes no page unless
``FWD_MAC_CTRL``; its statistics record has FILTER, so the statistics window counts it in
``RX_FILTER_DROPS`` together with the address-filter drops (RX classifier page, "Command FIFO
bound", says how to read the MAC control figure). A preemptable frame whose reassembly the RX
MAC discards returns every page it took and counts in ``RX_DISCARDS`` whatever ``FWD_BAD``
says (RX classifier page, "Reassembly discard").

tsu window (0xA000)
-------------------

The PTP clock and its registers are reset by the core register reset only: a soft reset
(``MAC_CTRL.SOFT_RST``) keeps the time running; it clears the counters, the TX and RX
timestamp state and the completion FIFO. Time-stamp unit page (``doc/uarch/tsu.rst``) for the
timing of each operation.

=======  ===============  ====  ====  ==========  ==================================================
offset   name             acc   lock  reset       fields
=======  ===============  ====  ====  ==========  ==================================================
0x000    TSU_CTRL         RW          0           [0] RX_TS_EN: RX timestamps valid (TS_VALID),
                                                  [1] PPS_EN, [5:4] CAP_EDGE: capture on 0 no
                                                  edge, 1 rising, 2 falling, 3 both edges
0x004    TSU_STATUS       W1C         0           [0] CPL_OVERFLOW: a completion was dropped
                                                  (sticky), [1] CAP_VALID: TSU_CAP_* hold a
                                                  capture (write 1 to free them), [2] CAP_OVERRUN:
                                                  a capture came while CAP_VALID was set and was
                                                  not stored
0x008    TSU_CMD          W1S         0           [0] SET: load the time from TSU_SET_*, [1] STEP:
                                                  add the offset TSU_OFS_*; both self-clearing,
                                                  read 0; SET wins over STEP in one write
0x010    TSU_TIME_NS      RO          \-          [29:0] nanoseconds now; the read latches the
                                                  seconds and the fraction of the same cycle
0x014    TSU_TIME_SEC_LO  RO          0           [31:0] seconds latched by the TSU_TIME_NS read
0x018    TSU_TIME_SEC_HI  RO          0           [15:0] seconds [47:32] latched likewise
0x01C    TSU_TIME_FRAC    RO          0           [31:0] fraction in 2^-32 ns latched likewise
0x020    TSU_INCR         RW          0x028F5C29  increment per core cycle: [31:24] nanoseconds,
                                                  [23:0] fraction in 2^-24 ns (reset: 2.56 ns);
                                                  the frequency trim
0x030    TSU_SET_NS       RW          0           [29:0] nanoseconds for SET; a value of 10^9 or
                                                  more gives PSLVERR
0x034    TSU_SET_SEC_LO   RW          0           [31:0] seconds for SET
0x038    TSU_SET_SEC_HI   RW          0           [15:0] seconds [47:32] for SET
0x040    TSU_OFS_NS       RW          0           [29:0] offset nanoseconds (magnitude); 10^9 or
                                                  more gives PSLVERR
0x044    TSU_OFS_SEC_LO   RW          0           [31:0] offset seconds
0x048    TSU_OFS_SEC_HI   RW          0           [15:0] offset seconds [47:32], [31] NEG: the
                                                  whole offset (seconds and nanoseconds) is
                                                  subtracted
0x050    TSU_PPS_WIDTH    RW          39062500    [31:0] PPS pulse width in core cycles (reset
                                                  100 ms); 0 acts as 1
0x060    TSU_CAP_NS       RO          0           [29:0] captured nanoseconds
0x064    TSU_CAP_SEC_LO   RO          0           [31:0] captured seconds
0x068    TSU_CAP_SEC_HI   RO          0           [15:0] captured seconds [47:32]
0x070    TSU_EGRESS_LAT   RW    L     0           [23:0] added to TX timestamps, in 2^-8 ns
0x074    TSU_INGRESS_LAT  RW    L     0           [23:0] subtracted from RX timestamps, in 2^-8 ns
0x084    TSU_NO_RECORD    RC          0           TX timestamps given up without a phase record
                                                  (completion without VALID, status NO_RECORD)
=======  ===============  ====  ====  ==========  ==================================================

Order of a time read: ``TSU_TIME_NS`` first, then ``TSU_TIME_SEC_LO``, ``TSU_TIME_SEC_HI`` and
``TSU_TIME_FRAC`` in any order; all four describe the cycle of the ``TSU_TIME_NS`` read. A set
or step takes effect in the third core cycle after the request of the ``TSU_CMD`` write, with
``tsu_time_step`` high in that cycle; write ``TSU_SET_*`` or ``TSU_OFS_*`` first. A step
adds the signed offset on top of that cycle's increment, with the carry or borrow of the
nanoseconds into the seconds in the same cycle. A ``TSU_INCR`` write is used from the second
cycle after its request. The completion status byte (``m_axis_cpl_tdata[95:88]``, all six
bits ``VG_CPL_ST_*`` in ``vg_sideband.vh``): [0] VALID, [1] ONESTEP (a one-step or origin
command, frame updated), [2] LOST, [3] ABORTED (the frame ended with /E/), [4] NOT_PTP (a
one-step or origin command on a frame that the framer does not update: TX framer page,
"One-step"), [5] NO_RECORD.

stats window (0xB000)
---------------------

The counters and their numbers are listed in the statistics unit page (``doc/uarch/stats.rst``,
"Counter map"). Counter reads and writes go through the unit's update pipeline and are answered
five core cycles after the request; a counter offset that names no counter, or a counter
access while the datapath is held in reset, answers PSLVERR.

=============  ===============  ====  =====  =====  ===============================================
offset         name             acc   lock   reset  fields
=============  ===============  ====  =====  =====  ===============================================
0x000          STATS_CTRL       RW           0      [0] COR: a counter low-word read also clears
                                                    the counter; [1] SNAP_SEL: counter reads
                                                    return the snapshot bank (never cleared)
0x004          STATS_CMD        W            0      [0] SNAPSHOT, [1] CLEAR (all counters);
                                                    ignored while a snapshot or clear runs; reads
                                                    0
0x008          STATS_STATUS     RO           0x10   [0] SNAP_DONE (the last snapshot is complete;
                                                    clears at the next SNAPSHOT), [1] SNAP_BUSY,
                                                    [2] CLEAR_BUSY (a clear runs, or INIT_DONE
                                                    is 0), [3] OVERFLOW (sticky, W1C: an event
                                                    was lost), [4] INIT_DONE (0 while the
                                                    datapath is held in reset and in the first
                                                    core cycle after its release, then 1;
                                                    the reset column is the value after it)
0x00C          STATS_OVF_COUNT  RC           0      [31:0] events lost
0x010          STATS_WR_HI      RW           0      [31:0] high word written with the next counter
                                                    low-word write
0x400 + 8n     TXA counter n    RW           \-     n = 0..23: low word; a read latches the high
                                                    word; a write stores {STATS_WR_HI, data}
0x404 + 8n     TXA counter n    RO           \-     high word latched by the last low-word read
0x500 + 8n     TXB counter n    RW           \-     n = 0..6, 16..23, 32..39 (classes present)
0x800 + 8n     RXA counter n    RW           \-     n = 0..27
0x900 + 8n     RXB counter n    RW           \-     n = 0..6, 16..47 (classes present)
=============  ===============  ====  =====  =====  ===============================================

The counter RAMs have no reset; after every datapath reset each counter and snapshot word reads
zero until its first operation, which starts from zero (statistics unit page, "Initialization
after reset"). Events are counted from the first cycle after the reset; counter reads and
writes right after it are answered as at any time and exact; ``STATS_CMD`` writes are ignored
until ``INIT_DONE`` reads 1. A snapshot is read with ``SNAP_SEL`` set once ``SNAP_DONE`` is set;
every snapshot counter is the count of exactly the events whose record reached the unit in the
cycle of the SNAPSHOT write or earlier.

psfp window (0xC000)
--------------------

Offsets 0x000..0x7FF (identification entries, stream filters, flow meters, their staging,
write-command and read-back registers, the blocked and MarkAllFramesRed states): the register
table of the unit page ``doc/uarch/psfp.rst``, section "Register map (window 0xC000, offsets
0x000..0x7FF)". Offsets 0x800..0xFFF (stream gates and their lists): below. Offsets in the map
are ``VG_PSFP_*`` in ``rtl/include/vg_regmap.vh``.

psfp window, stream gates (0xC800..0xCFFF)
------------------------------------------

Stream gates of per-stream filtering and policing (unit page ``doc/uarch/psfp.rst``, "Stream
gates"). ``GT`` is ``PSFP_GATES``, ``GE`` is ``PSFP_GCL_ENTRIES``. Gate ``g`` (below ``GT``)
has its block at ``0xC800 + 0x80 g`` (the table gives the offsets of gate 0 within the window);
offsets of a gate at or above ``GT``, and offsets in the range that the table does not name,
answer PSLVERR. Times are PTP times, durations integer nanoseconds. ``WO``: write-only command,
reads 0.

=======  ===================  =======  ====  =====  ================================================
offset   name                 acc      lock  reset  fields
=======  ===================  =======  ====  =====  ================================================
0x800    PSG_CTRL             RW       L     0x10   [0] GATE_ENABLE; [1] CONFIG_CHANGE: a write with
                                                    [1] and [0] set requests a config change
                                                    (ignored while CONFIG_PENDING), reads 0;
                                                    [4] ADMIN_STATE (PSFPAdminGateStates, 1 open);
                                                    [5] ADMIN_IPV_VALID, [10:8] ADMIN_IPV
                                                    (PSFPAdminIPV); [12] INV_RX_EN
                                                    (GateClosedDueToInvalidRxEnable); [13]
                                                    OCT_EX_EN (GateClosedDueToOctetsExceededEnable)
0x804    PSG_STATUS           RO/W1C         0x3    [0] STATE (gate state in effect, list or
                                                    admin), [1] OPEN (what a query answers now),
                                                    [2] IPV_VALID, [6:4] IPV (in effect), [16]
                                                    CLOSED_INV_RX (W1C), [17] CLOSED_OCT (W1C),
                                                    [20] CONFIG_PENDING, [21] CCT_VALID, [22]
                                                    RUNNING, [23] OPER_VALID, [24] CFG_CHANGE_ERR
                                                    (W1C), [31:28] current entry index
0x808    PSG_ADMIN_LEN        RW       L     1      [4:0] AdminControlListLength, 1 to GE
0x80C    PSG_ADMIN_BASE_NS    RW       L     0      [29:0] AdminBaseTime ns, below 10^9
0x810    PSG_ADMIN_BASE_S_LO  RW       L     0      [31:0] AdminBaseTime seconds [31:0]
0x814    PSG_ADMIN_BASE_S_HI  RW       L     0      [15:0] AdminBaseTime seconds [47:32]
0x818    PSG_ADMIN_CYCLE      RW       L     1000   [29:0] AdminCycleTime ns, 256 to 999999999
0x81C    PSG_ADMIN_CYC_EXT    RW       L     0      [29:0] AdminCycleTimeExtension ns, below 10^9
0x820    PSG_OPER_LEN         RO             0      [4:0] OperControlListLength
0x824    PSG_OPER_BASE_NS     RO             0      OperBaseTime ns
0x828    PSG_OPER_BASE_S_LO   RO             0      OperBaseTime seconds [31:0]
0x82C    PSG_OPER_BASE_S_HI   RO             0      OperBaseTime seconds [47:32]
0x830    PSG_OPER_CYCLE       RO             0      OperCycleTime ns
0x834    PSG_OPER_CYC_EXT     RO             0      OperCycleTimeExtension ns
0x838    PSG_CCT_NS           RO             0      ConfigChangeTime ns (valid with CCT_VALID)
0x83C    PSG_CCT_S_LO         RO             0      ConfigChangeTime seconds [31:0]
0x840    PSG_CCT_S_HI         RO             0      ConfigChangeTime seconds [47:32]
0xC00    PSG_INFO             RO             \-     [3:0] GT, [12:8] GE
0xC04    PSG_ENT_CTRL         RW             0      staging entry: [0] STATE, [1] IPV_VALID, [4:2]
                                                    IPV, [5] OCT_VALID
0xC08    PSG_ENT_INTERVAL     RW             256    [29:0] TimeInterval ns, 256 to 999999999
0xC0C    PSG_ENT_OCTMAX       RW             0      [27:0] IntervalOctetMax, octets
0xC10    PSG_ENT_WR           WO       L     0      write [3:0] entry, [10:8] gate: the staging
                                                    entry is written whole into that entry of the
                                                    gate's administrative list; PSLVERR for an
                                                    entry or gate out of range or while the gate is
                                                    CONFIG_PENDING
0xC14    PSG_ENT_RD           WO             0      write [3:0] entry, [10:8] gate, [16] BANK (0
                                                    administrative, 1 operational): the entry is
                                                    read into PSG_RD_*; PSLVERR out of range
0xC18    PSG_RD_CTRL          RO             0      [5:0] as PSG_ENT_CTRL, of the entry read
0xC1C    PSG_RD_INTERVAL      RO             0      [29:0] its TimeInterval
0xC20    PSG_RD_OCTMAX        RO             0      [27:0] its IntervalOctetMax
=======  ===================  =======  ====  =====  ================================================

Writes of a duration or ns field at or above its limit, of ``PSG_ADMIN_LEN`` outside 1 to GE,
of ``PSG_ADMIN_CYCLE`` or ``PSG_ENT_INTERVAL`` below 256, and of any administrative register of
a gate (``PSG_ADMIN_*``) while it is CONFIG_PENDING complete with PSLVERR and change nothing.
``PSG_CTRL`` may be written while CONFIG_PENDING (stop, state, IPV, enables); a second
CONFIG_CHANGE is ignored then. ``PSG_ENT_WR`` and ``PSG_ENT_RD`` are answered once the list RAM
has been written or read (at most 8 core cycles). ``PSFP_GATE_CLOSED`` (interrupt cause 24)
fires when CLOSED_INV_RX or CLOSED_OCT of any gate is set. The datapath reset stops every list
and clears the status, the operational values and the closed states; the register reset clears
the configuration.

stats window, per stream filter counters (0xD000)
-------------------------------------------------

Counters of pipe ``PSF`` (statistics unit page, "Per stream filter counters"). Counter ``k`` of
stream filter ``f`` (below ``PSFP_FILTERS``) has its low word at ``0x40 f + 8 k`` and its high
word at ``0x40 f + 8 k + 4``; they follow the rules of the stats window (0xB000): reads and
writes through the update pipeline, answered five core cycles after the request, the high word
latched by the low-word read, writes of ``{STATS_WR_HI, data}``, clear on read with
``STATS_CTRL.COR``, snapshot reads with ``STATS_CTRL.SNAP_SEL``, and ``STATS_CMD`` snapshot and
clear acting on these counters together with all others. ``k`` = 6 and 7, filters at or above
``PSFP_FILTERS`` and offsets from ``0x40 x PSFP_FILTERS`` on answer PSLVERR.

==  ============  ===  ===================================================================
k   name          acc  counts (IEEE 802.1Q stream filter counters)
==  ============  ===  ===================================================================
0   PSF_MATCH     RW   MatchingFramesCount: frames that matched the filter
1   PSF_PASS      RW   PassingFramesCount: frames that passed the filter's stream gate
2   PSF_NOT_PASS  RW   NotPassingFramesCount: frames discarded by the stream gate
3   PSF_SDU_PASS  RW   PassingSDUCount: frames that passed the maximum SDU size check
4   PSF_SDU_DROP  RW   NotPassingSDUCount: frames over the maximum SDU size
5   PSF_RED       RW   REDFramesCount: frames discarded red by the flow meter
==  ============  ===  ===================================================================
