Statistics ``vg_stats``
=======================

Folder ``rtl/stats`` (file list ``rtl/stats/stats.f``), constants in
``rtl/include/vg_stats_impl.vh``. The unit counts every per-frame event of the block in 64-bit
counters held in SRAM: the RMON etherStats set, the per-class counters, the MAC merge counters
of IEEE 802.3 Clause 30 (aMACMerge...) and the drop counters of the queues. It takes the
statistics event records of ``doc/interfaces.rst`` ("Statistics events"), one TX bank and one
RX bank, and answers the STATS register window (0xB000).

Structure
---------

::

   TX sources (txq, txmm, txfr, tsu) --> source FIFOs --> TX decoder --> mask FIFO A --> emitter A --> RMW pipe A (live, snapshot)
                                                                    |--> mask FIFO B --> emitter B --> RMW pipe B (live, snapshot)
                                                                    \--> mask FIFO C --> emitter C --> RMW pipe C (live, snapshot)
   RX sources (rxm, rxm_mm, rxc)     --> source FIFOs --> RX decoder --> (the same)
   psfp record (psf_st_*)            --> source FIFO  --> PSF decoder --> mask FIFO --> emitter --> RMW pipe PSF0 (filters 0..15)
                                                                    \--> mask FIFO --> emitter --> RMW pipe PSF1 (filters 16..31, gateway)

Each direction (``vg_stats_dir``) has one small FIFO per source (``vg_sync_fifo``), a decoder
that takes one event per cycle and turns it into three update masks, one per counter pipe, and
three independent counter pipes. A counter pipe (``vg_stats_pipe``) is an emitter that walks
its mask FIFO, one counter update per cycle, and a read-modify-write pipeline
(``vg_stats_rmw``) over two 1R1W RAMs through ``vg_ram_1r1w``: the live counters and the
snapshot bank. Three pipes per direction carry three updates per cycle; the counters are
split between them so that every pipe stays below one update per cycle at the worst legal
event rate (sections "Pipes" and "Worst legal event rate per pipe"). The per stream filter
counters have pipes of their own (section "Per stream filter counters": one on the sensor
port, two on the gateway, each with a live and a snapshot RAM).

Pipes
-----

The register window of a direction has two counter ranges, A and B (section "Counter map");
the pipes hold them as follows (``vg_stats_dir``, constants in ``vg_stats_impl.vh``; ``CR`` is
``NUM_CLASSES`` rounded up to 2, 4 or 8). A software access names a window counter; the
direction sends it to the pipe that holds it.

====  ============================================  ===============================================
pipe  window counters (pipe counter numbers)        counter RAMs (live and snapshot bank each)
====  ============================================  ===============================================
TX A  window A 0..9 and 16..23 (txfr, txmm, tsu)    32 counters, one ``fakeregfile_128x64``
TX B  window B 0..6 (size bins) and window A        16 counters, one ``fakeregfile_128x64``
      10..15 (txq drops; numbers 10..15 here, free
      in window B)
TX C  window B 16 + c (``TX_CLASS_FRAMES``, at c)   ``2 CR`` counters in flops: 16 x 64 bits on
      and 32 + c (``TX_PFC_CLASS``, at ``CR`` + c)  the gateway, 4 x 64 on the sensor port
RX A  window A 0..27 (rxm, rxm_mm, classifier       32 counters, one ``fakeregfile_128x64``
      drops)
RX B  window B 0..6, 16 + c, 24 + c, 32 + c (size   64 counters, one ``fakeregfile_128x64``
      bins, stored class frames and octets, tail
      drops)
RX C  window B 40 + c (``RX_PFC_CLASS``, at c)      ``CR`` counters in flops: 8 x 64 bits on the
                                                    gateway, 2 x 64 on the sensor port
====  ============================================  ===============================================

So the per-class counters of a PFC frame (eight on the gateway) go to pipe C, its other
counters to pipes A and B, and the drop records of the TX queue manager, which can come at the
host bus rate, to TX pipe B, which has one update per frame of the line besides. RAMs of the
unit: the gateway has 12 ``fakeregfile_128x64`` (TX A, TX B, RX A, RX B, PSF0, PSF1, each live
and snapshot) and 3,072 counter bits in flops (TX C and RX C, both banks); the sensor port 10
macros (PSF0 only) and 768 bits in flops.

Counter updates
---------------

The decoder turns an event into a mask of up to 16 update slots per pipe. Each slot has a
fixed counter base, adds either 1 or the event length, and optionally adds the event class to
the base (per-class counters). The emitter picks the lowest set slot of the head mask each
cycle (a 16-bit priority encoder), issues that update and clears the slot; when the mask is
empty it pops the next one in the same cycle, so an event of N updates takes N cycles in its
pipe and the pipes of one direction run independently.

Read-modify-write pipeline
--------------------------

Three stages, one operation per cycle:

* I (issue): the operation register (kind, counter, addend, copy flag); it drives the read port
  of the live RAM.
* A (add): the live RAM word arrives. It is replaced by a forwarded value when the W stage
  holds the same counter (the newest value, not yet written) or when the previous cycle wrote
  it (the RAM returns the old word when a read and a write of one address share a cycle). The
  64-bit sum (or zero, or the software word) is registered.
* W (write): the live RAM write port; for a copy the snapshot RAM is written with the value
  before the update.

So back-to-back updates of one counter in consecutive cycles are exact: each sees the result
of the one before. Arbitration at issue, highest first: a software operation, an event update,
a sweep step. Software operations are rare (one per register access), so an event update
waits at most one cycle for them.

Software access
---------------

A read of a counter's low word is a read operation through the pipeline (so it never races an
update); it returns the low word and latches the high word, which a read of the high word then
returns (the pair is one instant). With ``STATS_CTRL.COR`` set the same operation writes zero
in its W slot (clear on read). With ``STATS_CTRL.SNAP_SEL`` set, counter reads return the
snapshot bank instead (a direct read of the snapshot RAM; no pipeline operation, no clear).
Writes: a write of ``STATS_WR_HI`` holds the high word; a write of a counter's low word writes
the 64-bit value ``{STATS_WR_HI, data}`` through the pipeline; a write of a high word is
ignored. So a driver can restore a counter and a test can preload one near the carry into the
high word.

Snapshot
--------

A write of ``STATS_CMD.SNAPSHOT`` freezes every counter of both directions at one instant: the
snapshot holds, for each counter, exactly the events whose record was valid in the cycle of
that write or earlier. It is copy-on-write with a per-counter epoch bit:

* Every source FIFO entry carries the epoch of its arrival (``arr_epoch``, toggled by the
  command). The decoder of a direction serves only entries of its current epoch; when no
  source head holds an entry of it and the arrival epoch has moved on, it moves on too. Each
  pipe's issue epoch follows when the decoder has moved on and its mask FIFO holds no entry of
  the old epoch. This is the snapshot instant of that pipe: every event before it is issued
  before it, every event after it after it, across all sources.
* Each counter has an epoch bit (flops). An operation on a counter whose bit differs from the
  pipe's issue epoch is a copy: its W stage writes the value before its update into the
  snapshot RAM, and the bit takes the issue epoch at issue, so only the first operation after
  the instant copies.
* A sweep walks every counter of the pipe in idle slots and issues a copy for each counter
  still on the old epoch. When the sweeps of all pipes are done, ``STATS_STATUS.SNAP_DONE``
  is set and ``stats_irq_ev[0]`` (``IRQ_CAUSE.STATS_SNAP``) pulses. A snapshot command while
  one is in progress is ignored (``SNAP_BUSY`` reads 1); software waits for ``SNAP_DONE``.

Counter reset
-------------

A write of ``STATS_CMD.CLEAR`` starts a sweep that writes zero into every counter of every
pipe through the pipeline. An event update that issues after the clear of its counter is
counted on top of the zero; updates before it are cleared. ``CLEAR_BUSY`` reads 1 until the
sweeps of all pipes end. A clear command while a snapshot or clear sweep runs is ignored.

Initialization after reset
--------------------------

The counter RAMs (live and snapshot banks) hold unknown values after power-up. The unit
treats them as zero itself after every datapath reset: any external reset (the register reset
``rst_core_n`` asserts the datapath reset too) and ``MAC_CTRL.SOFT_RST``. So a datapath reset
clears every counter and every snapshot word, and software does not clear them.

* Init bit: each counter has one (flops beside the epoch bits, one per counter of the pipe),
  cleared by the datapath reset and set by the first operation on the counter, at its issue.
  An operation that issues on a counter whose init bit is clear takes zero as the counter's
  value, in place of the RAM word (forwarding cannot hold that counter: no operation on it has
  issued since the reset), and writes both words: the live word gets its result (an update:
  its addend; a read: zero; a write: its value; a clear: zero) and the snapshot word zero. A
  snapshot read of such a counter returns zero and sets nothing. Every later operation on the
  counter sees its RAM words as before.
* No sweep: the init bits are the whole initialization. A counter that no operation has
  reached reads as zero (live and snapshot), and its first operation starts from zero, so
  nothing has to be written after the reset. ``STATS_STATUS.INIT_DONE`` reads 0 while the
  datapath is held in reset and in the first cycle after the release (``init_busy`` of each
  pipe, one flop set by the reset), and 1 from then on; ``CLEAR_BUSY`` reads 1 in the same
  cycles, so no snapshot or clear command starts in them.
* Events after the reset are not held back: each update issues as at any other time and counts
  on the zero its counter's first operation takes, so an event from the first cycle after the
  reset on is counted exactly once and none is lost. Counter reads and writes right after the
  reset are served as at any other time (answered five cycles after the request, PSLVERR only
  as in the register map) and exact: a counter that no operation has reached yet reads as
  zero, one that has had events since the reset as their count.
* So the unit is quiet after a datapath reset as soon as its sources are: it takes no cycle for
  the initialization, and its idle flag rises ``VG_SST_IDLE_CYCLES`` cycles after the last
  record or access (section "Clock gating").
* Timing: the init bit is read at issue and registered with the operation, so in the add
  stage the RAM word reaches the adder through one AND-OR level whose selects (init bit,
  forwarding compares) are registers. The timing figures of this bullet were measured on
  earlier RTL of the unit, before pipe C and before the init sweep was removed, except the
  gateway figures here: the flow of ``make synth`` run on the RTL of commit 8fe245f (the
  present statistics RTL; later whole-design runs: "Synthesis and layout", "Results") in a copy
  with ``rtl/psfp/psfp.f`` flattened, as that commit's flow read one level of ``-f`` lists (gateway,
  2026-12-20 14:43 to 15:36 UTC, slow corner before placement; the run ends with the script's
  unit-table count, 14 rows against 13 expected, after writing the timing report): ``clk_core``
  has +469.8 ps over the whole design (a tsel path), so every path of the statistics unit has
  at least that, and none of the statistics unit's endpoints is among the report's 20,000 worst;
  the unit has 62,837 cells, 11,756 flops, 12 ``fakeregfile_128x64`` (98,304 macro bits),
  6,792 bits of flop arrays and 12,199.0 um2. ``CFG=sensor`` was not run. On that earlier
  RTL (commit 77fa9b8) the worst path that ends in the statistics unit in ``make synth
  CFG=sensor`` (slow corner
  before placement) had +663.4 ps: the add stage of RX pipe A, from the W-stage index through
  the forwarding compare to the sum. The gateway configuration was not synthesized on it.
  Pipe C adds no stage (by reading the RTL; timed only in the gateway run above): its flop
  banks are read at the I stage
  like a macro, and the software routing in ``vg_stats_dir`` decodes registered request fields
  before the issue select. With the PSF pipe (``make synth CFG=sensor`` on the RTL of commit
  e81ff25, before ``vg_stats_pipe`` gathered the same
  emitter, epoch and pipeline instances; run 2026-12-19 21:09 to 22:05 UTC): the statistics unit
  has 32,830 cells (ten ``fakeregfile_128x64``: the eight of the four pipes and the live and
  snapshot RAMs of PSF0), 6,072 flops, 7,418.6 um2, and the worst path that ends in it has
  +1,501.2 ps (PSF0's mask FIFO read pointer into the epoch bits of its pipe); ``clk_core`` has
  +529.9 ps over the whole design. The gateway (two PSF pipes) was not synthesized on it. The cost
  of the PSF part on the sensor port, from the flow's synthesis step of the unit alone
  (``syn/config_unit.mk`` with ``VG_BLOCK=stats``, the block configuration of ``make pnr``,
  synthesis only, not a make target of its own): 27,981 cells and 6,193.4 um2 on commit ed9f045
  against 32,714 cells and 7,446.8 um2 on commit 63299ea, so about 4,700 cells and 1,250 um2
  (with the two macros of PSF0).

Event rates and FIFO sizes
--------------------------

At 25G a minimum frame with minimum IPG occupies 84 octets, 10.5 core cycles (a slot). Updates
per event in pipes A / B / C of its direction (section "Pipes"; counter numbers in "Counter
map"):

* TX frame (txfr): 5 / 1 / 1 (the size bin in B, the class frames in C); a frame ended with /E/
  3 / 1 / 1; a PAUSE frame 6 / 1 / 1; a PFC frame 6 / 1 / 1 + n, with n the classes of its
  enable vector (up to ``NUM_CLASSES``).
* TX queue manager record (txq): 0 / k / 0, k its flags (one per event kind of that cycle).
* Merge record (txmm) and TSU record: one update per flag, in A.
* RX frame (rxm): 5 or 6 / 1 / 0 for a good frame (a frame of legal length with an FCS or code
  error: 5 / 1 / 0); a PFC frame 6 / 1 / n with n as above; each further error kind of the
  same frame (SFD, code, link error) adds one in A.
* RX merge record (rxm_mm): one update per flag, in A.
* Classifier record (rxc): a filter, bad or discard drop 1 / 0 / 0; a stored frame 0 / 2 / 0
  (class frames and octets); a tail drop 0 / 1 / 0.

Source FIFOs: 8 entries each; mask FIFOs: 4 entries per pipe. The decoder takes one record
per cycle and pushes the three masks of a record together (it waits while a mask FIFO it needs
is full). A source FIFO that is full when an event arrives loses it: ``STATS_OVF_COUNT``
counts it, ``STATUS.OVERFLOW`` is set and ``stats_irq_ev[1]`` (``IRQ_CAUSE.STATS_OVF``)
pulses. It is never expected at the rates below; a bound checker asserts it.

Worst legal event rate per pipe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Worst legal load of each pipe of this design at 25G on the gateway (eight classes), every
source at its maximum at once, in updates per core cycle. Rates of the sources: one frame per
slot on the line and on the receive side, each with its records of txfr, rxm and rxc; back to
back PFC frames with every class enabled are legal on both sides. One merge record per slot
on each side (an mPacket end; a continuation fragment is at least 64 octets) with at most two
flags, and one TSU record per slot (a completion belongs to a transmitted frame). Records of the
TX queue manager at up to one per host beat (host frames of one beat dropped at the host bus
rate, 250 / 390.625 = 0.64 per core cycle), plus one cut-through underrun per slot; these do not
use the line, so they add to a full line of frames sent from the buffer. Software operations:
a counter low-word access is one pipeline operation of the pipe that holds the counter, at most
one per 12 core cycles over both windows (one APB access at a time, at least 12 core cycles
each; 0.083 per cycle) even when software reads without pause. Snapshot and clear sweep steps
take only slots that no update or software operation wants: they add nothing to the load and
progress in the free slots. These figures come from the rules above by reasoning; no make
target measures them.

========  ================================================================  ========  ==========
pipe      worst load                                                        updates   with
                                                                            per       software
                                                                            cycle
========  ================================================================  ========  ==========
TX A      a frame every slot (at most 6: a PFC or PAUSE frame, or a data    0.857     0.940
          frame's 5 with its last fragment), two merge flags and one TSU
          drop per slot: 9 / 10.5
TX B      a size bin per slot (1 / 10.5 = 0.095), txq drops at the host     0.831     0.914
          bus rate (0.640) and a cut-through underrun per slot (0.095)
TX C      PFC frames of every class back to back: class frames and eight    0.857     0.940
          ``TX_PFC_CLASS`` per slot, 9 / 10.5
RX A      a frame every slot (6), a merge record (up to 2) and a            0.857     0.940
          classifier drop per slot: 9 / 10.5
RX B      a size bin and a stored frame (2) per slot: 3 / 10.5              0.286     0.369
RX C      PFC frames of every class back to back, stored or not: eight      0.762     0.845
          ``RX_PFC_CLASS`` per slot, 8 / 10.5
PSF0/1    one record per frame context end, 4 per 10.5 cycles sustained     0.381     0.464
          (section "Per stream filter counters")
========  ================================================================  ========  ==========

So every pipe stays below one update per cycle with continuous software access, and has at
least 6 % of its cycles free for the sweeps: a sweep over ``S`` counters needs ``S`` free slots
at most, about ``S / (1 - load)`` cycles (TX A and RX A, 32 counters: about 530 cycles; TX C,
16: about 270; the others less than 300). The decoder of the TX direction takes at most
0.64 + 0.095 (underruns) + 3 x 0.095 (txfr, txmm, tsu) = 0.93 records per cycle, the RX
decoder 3 x 0.095 = 0.29. With fewer classes the C loads are lower (sensor port, two classes:
TX C 3 / 10.5, RX C 2 / 10.5), and at 10G every line rate is 2.5 times lower.

What the figures assume, and where a load could exceed them: hold and verification merge
events are counted as one extra flag per slot, but they come from the gate control list and the
verify timer, far less often; an RX frame with several error kinds at once (SFD, code and link
error with an FCS error) has up to 8 updates in RX A, and a run of such frames in every slot with
merge and classifier records would reach 11 / 10.5 + 0.083 = 1.13 in RX A. Such frames are not
legal traffic (a link error ends the link for much longer than a slot), and the design does not
cover them; the loss would be counted (``STATS_OVF_COUNT``).

Latency: an event is counted 5 to 7 cycles after its record (FIFO, decode, mask FIFO, emitter,
issue, add, write) when its pipe is idle. A software read is acknowledged 5 cycles after its
request (decode, issue, add, return, ack).

Counter map
-----------

Byte offsets in the STATS window: TX window A counters at ``0x400 + 8 * n`` (n = 0..31), TX
window B at ``0x500 + 8 * n`` (n = 0..63), RX window A at ``0x800 + 8 * n``, RX window B at
``0x900 + 8 * n`` (the pipe that holds each: section "Pipes");
the low word at the offset, the high word at offset + 4. An offset in these ranges that names
no counter below answers PSLVERR. Per-class counters exist for classes ``0..NUM_CLASSES-1``.

TX window A (``TXA``, offset 0x400):

==  ===================  ==========================================================================
n   name                 counts
==  ===================  ==========================================================================
0   TX_FRAMES            frames ended on the line (txfr), good and ended with /E/
1   TX_OCTETS            their octets, DA to FCS
2   TX_FRAMES_OK         frames without /E/
3   TX_OCTETS_OK         their octets
4   TX_FRAMES_ERR        frames ended with /E/
5   TX_BCAST             good broadcast frames
6   TX_MCAST             good multicast frames
7   TX_UCAST             good unicast frames
8   TX_PAUSE             PAUSE frames sent
9   TX_PFC               PFC frames sent
10  TX_ABORT_DROPS       store-and-forward frames aborted by the host (txq)
11  TX_OVERSIZE_DROPS    store-and-forward frames over the maximum length (txq)
12  TX_LIMIT_DROPS       frames dropped at a queue limit (txq)
13  TX_CT_UNDERRUNS      cut-through frames ended with /E/ by underrun or abort (txq)
14  TX_CT_TRUNC          cut-through frames truncated at the maximum length (txq)
15  TX_TAIL_DROPS        host frame tails discarded after a datapath reset (txq)
16  MM_FRAG_TX           aMACMergeFragCountTx: mPackets after the first of a frame (txmm)
17  MM_HOLD              aMACMergeHoldCount: holds that took effect (txmm)
18  MM_VERIFY_TX         verify mPackets sent
19  MM_RESPOND_TX        respond mPackets sent
20  MM_VERIFY_OK         verifications that succeeded
21  MM_VERIFY_FAIL       verifications that failed
22  TS_CPL_DROPS         timestamp completions dropped, FIFO full (tsu)
23  MM_LINK_ABORT        suspended preemptable frames ended with /E/ after a link failure (txmm)
==  ===================  ==========================================================================

TX window B (``TXB``, offset 0x500): n = 0..6 size bins of all frames sent: 64, 65-127, 128-255,
256-511, 512-1023, 1024-1518, 1519 and longer (``TX_BIN_64`` .. ``TX_BIN_1519_MAX``); n =
16 + c frames of class c (``TX_CLASS_FRAMES``); n = 32 + c PFC frames sent with the enable bit
of class c set (``TX_PFC_CLASS``).

RX window A (``RXA``, offset 0x800):

==  ===================  ==========================================================================
n   name                 counts
==  ===================  ==========================================================================
0   RX_PKTS              etherStatsPkts: every frame received (rxm), good and bad
1   RX_OCTETS            etherStatsOctets: their octets, DA to FCS
2   RX_FRAMES_OK         frames with no bad status bit
3   RX_OCTETS_OK         their octets
4   RX_OCTETS_BAD        octets of frames with a bad status bit
5   RX_BCAST             etherStatsBroadcastPkts (good)
6   RX_MCAST             etherStatsMulticastPkts (good)
7   RX_UCAST             good unicast frames
8   RX_CRC_ALIGN         etherStatsCRCAlignErrors: FCS error, 64 octets to the maximum length
9   RX_UNDERSIZE         etherStatsUndersizePkts: under 64 octets, good FCS
10  RX_OVERSIZE          etherStatsOversizePkts: over the maximum length, good FCS, not a jabber
11  RX_FRAGMENTS         etherStatsFragments: under 64 octets, FCS error
12  RX_JABBERS           etherStatsJabbers: over the jabber limit, or over the maximum with an
                         FCS error
13  RX_CODE_ERR          frames with /E/ or an unexpected control character
14  RX_SFD_ERR           frames with a bad preamble or SFD
15  RX_LINK_ERR          frames ended by a loss of the link
16  RX_PAUSE             good PAUSE frames
17  RX_PFC               good PFC frames
18  RX_FC_UNSUP          MAC control frames with another opcode
19  MM_ASM_OK            aMACMergeFrameAssOkCount
20  MM_ASM_ERR           aMACMergeFrameAssErrorCount
21  MM_SMD_ERR           aMACMergeFrameSmdErrorCount
22  MM_FRAG_RX           aMACMergeFragCountRx
23  MM_VERIFY_RX         verify mPackets received
24  MM_RESPOND_RX        respond mPackets received
25  RX_FILTER_DROPS      frames with no address match (rxc)
26  RX_BAD_DROPS         bad frames dropped (rxc)
27  RX_DISCARDS          reassemblies discarded in the classifier (rxc)
==  ===================  ==========================================================================

RX window B (``RXB``, offset 0x900): n = 0..6 size bins of every frame received, 64 .. 1519 and
longer (frames under 64 octets are in ``RX_UNDERSIZE``/``RX_FRAGMENTS``); n = 16 + c frames
stored in class c, n = 24 + c their octets, n = 32 + c frames of class c tail-dropped (rxc); n
= 40 + c good PFC frames received with the enable bit of class c set.

Per stream filter counters (pipe ``PSF``)
-----------------------------------------

The psfp unit's record (``psf_st_valid``, ``psf_st_filter[4:0]``, ``psf_st_flags[7:0]``,
``VG_STP_*``; interface page, "Stream filtering and policing") feeds a part of its own,
``vg_stats_psf``: one source FIFO (``VG_SST_SRC_DEPTH`` words, each with its arrival epoch), a
decoder, and one counter pipe per 16 stream filters (``PSF0`` for filters 0..15, ``PSF1`` for
16..31; the gateway has both, the sensor port ``PSF0`` only). Each pipe is an emitter
(``vg_stats_emit``, 8-slot masks) and a read-modify-write pipeline (``vg_stats_rmw``, 128
counters: filter ``f mod 16`` at counters ``8 (f mod 16)`` to ``8 (f mod 16) + 5``) over its
live and snapshot RAMs (``fakeregfile_128x64`` each). The emitter's mask entry carries the
counter base of the filter (``8 (f mod 16)``), ORed with the slot number at issue.

Decoder: counter 0 (MatchingFramesCount) when MATCH, 1 (PassingFramesCount) when PASS, 2
(NotPassingFramesCount) when GATE_DROP, 3 (PassingSDUCount) when SDU_PASS, 4
(NotPassingSDUCount) when SDU_DROP, 5 (REDFramesCount) when RED; each adds 1. A record has at
most four of them (MATCH, SDU_PASS, PASS, RED: a frame that passed the size check and the gate
and was then discarded red).

Worst rate. Records come one per cycle at most. Each frame context (express, preemptable) ends
at most one frame per minimum frame on the line (84 octets, 10.5 core cycles at 25G), and the
two contexts' end decisions may fall in consecutive cycles, so a burst is two records in two
cycles and at most ``n + 1`` records arrive in any ``n x 10.5`` cycles: up to 8 updates in two
cycles, 4 updates per 10.5 cycles sustained, even when every record names filters of one
pipe. A pipe issues one update per cycle (a software access takes at most one cycle in 12), so
it is busy less than half the time, and the two records of a burst wait in the source FIFO and
the mask FIFO (4 entries) for at most 8 cycles. No record is lost at this rate; a record that
finds the source FIFO full is counted as lost (``STATS_OVF_COUNT``, ``STATUS.OVERFLOW``) like
any other source's. These are design values from the rules above; no make target measures them.

Snapshot, clear and init: as for the other pipes. The PSF source FIFO tags records with the
same arrival epoch, the PSF decoder and each PSF pipe move epochs by the rule of "Snapshot",
and ``SNAP_DONE`` waits for the PSF sweeps too; ``STATS_CMD.CLEAR`` clears the PSF counters
(128 per pipe), and after a datapath reset they read zero by their init bits as every other
counter.
``stats_idle`` includes the PSF part (FIFO, masks, pipes). The register window 0xD000 is a
second window of ``vg_stats_regs``, with its own request and answer (``rb_req_stats_psf``,
``stats_psf_rb_*``) and the controls of window 0xB000 (``STATS_CTRL``, ``STATS_WR_HI``).

Clock gating
------------

The unit runs on the STATS gated clock (``clk_core`` port, power page, "Clock gating"), except
the input register of the time-stamp unit's record, on the free-running core clock
(``clk_core_aon`` port). Power ports: ``pwr_run_stats`` (in), ``stats_idle`` (out, registered),
``stats_tsu_ev_pending`` (out, the input register holds a record; a wake term of STATS).

* tsu input register: the time-stamp unit is never gated and its record has no ready. While
  STATS runs (``pwr_run_stats``) and the register is empty, the record is written into its
  source FIFO in its own cycle, as every other source's, so the snapshot rule holds for it. A
  record that arrives while the gate is closed enters a one-entry register on
  ``clk_core_aon``; the source FIFO takes it in the first cycle with ``pwr_run_stats``, which
  empties the register. A snapshot command comes from a register access, which the bridge
  makes only once the gate runs, so the waiting record is always in the FIFO before it. The
  wake opens the gate within a few cycles, and tsu records (completion drops) are at least a
  frame apart, so no second record arrives while one waits; if one did, it replaces the
  waiting one and one lost event is counted (``STATS_OVF_COUNT``, ``STATS_OVF`` interrupt)
  when the record is taken, and a record that arrives in the cycle a waiting one is taken
  waits one cycle. Every other source is a gated unit whose gate keeps STATS open (wake
  table), so its records arrive on STATS edges.
* ``stats_idle`` (registered): no record presented by any source and none waiting in the
  input register, source and mask FIFOs of both directions empty, no update issued, no snapshot
  or clear in progress or commanded, no counter access pending and no register request or ack,
  for ``VG_SST_IDLE_CYCLES`` (4) cycles in a row (the flag input is 1 in the fourth of them;
  the three-stage read-modify-write pipes have then written their last update).
* Why 4 quiet cycles cover every stage. The decoder and the emitters are covered by the quiet
  condition itself (source and mask FIFOs empty, no update presented); what follows a cycle
  that is not quiet is the pipe behind the issue. The last operation issues in the last cycle
  that is not quiet (cycle L: an update presented, a software operation pending, a sweep
  running). Its I stage loads at the end of L, its A stage at the end of L + 1, its W stage at
  the end of L + 2, the RAM write and the write-forwarding register at the end of L + 3, and the
  forwarding register's valid clears at the end of L + 4. The rule for the count: every stage
  has loaded by the edge that ends the cycle in which the flag input is first 1 (the edges
  after it, while the flag is seen and the hold runs, are not counted on). The quiet cycles are
  L + 1 to L + 4, the flag input is 1 in L + 4 and ``stats_idle`` reads 1 in L + 5, so every
  stage has loaded by the edge that ends the fourth quiet cycle and the state kept while the
  clock stops is a fixed point. Three would leave the forwarding valid to the edge after the
  rule's; a fifth would cover no further stage. A software operation keeps the window busy
  until its answer (after its W stage), so its stages end no later than an update's. This is
  by reading the logic only; no test measures the count.
* Run masks (``pwr_run_stats``): ``stats_irq_ev`` (to pwr, ungated) and ``stats_rb_ack``.

Registers
---------

See ``doc/registers.rst``, "stats window": ``STATS_CTRL`` (COR, SNAP_SEL), ``STATS_CMD``
(SNAPSHOT, CLEAR; self-clearing), ``STATS_STATUS`` (SNAP_DONE, SNAP_BUSY, CLEAR_BUSY, OVERFLOW,
INIT_DONE), ``STATS_OVF_COUNT``, ``STATS_WR_HI`` and the counters. The register reset clears
the control registers; the datapath reset clears the FIFOs, the pipelines, the epoch bits and
the init bits, by which every counter reads zero until its first operation (section
"Initialization after reset"; the RAMs themselves have no reset). The driver
(``sw/vg_drv.c``) waits in its init for ``INIT_DONE``.

Hazards and ordering
--------------------

* The epoch bits and the issue epoch change only at issue, so an operation and the one after
  it see the copy decision in order; the copy value is the forwarded value before the update,
  so a copy of a counter that is being updated in the W stage is exact.
* A sweep step issues only in a slot no software or event operation wants; it cannot starve
  events, and events cannot starve it for long because each pipe runs below one update per
  cycle (above).
* The init bits change only at issue, like the epoch bits: the first operation on a counter
  after the reset takes zero and every later one sees its result through forwarding or the
  RAM, in issue order; a clear or copy sweep step and an update of the same counter in one
  cycle cannot both issue (one issue slot per cycle).
* A software read that issues in the same cycle as nothing else in the pipe still goes
  through forwarding; its value is the count at its issue cycle.
