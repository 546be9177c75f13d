TX queue manager ``vg_txq``
===========================

Folder ``rtl/txq``, file list ``rtl/txq/txq.f``. The unit takes host frames from the TX
AXI4-Stream in ``clk_host``, stores them in a shared single-port SRAM packet buffer in
``clk_core``, keeps one descriptor list per traffic class, and streams granted frames to the
merge through two read contexts (express and preemptable). Implementation constants are in
``rtl/include/vg_txq_impl.vh``.

Parameters
----------

==============  =========  ==============================================================
parameter       default    meaning (checked at elaboration)
==============  =========  ==============================================================
HOST_DW         128        host TDATA width: 128 or 64
NUM_CLASSES     8          classes ``NC``: 2 to 8
TX_BUF_BYTES    65536      packet buffer: 65536 (2048 lines of 256 bits) or 4096 (256
                           lines of 128 bits)
==============  =========  ==============================================================

The line width ``LINE_W`` follows the buffer size, not the host width, so all four
combinations of ``HOST_DW`` and ``TX_BUF_BYTES`` elaborate and no other value does;
``BPL = LINE_W / HOST_DW`` host beats make one line:

============  ===============  ===============  ========================================
HOST_DW       TX_BUF_BYTES     ``BPL``          configuration
============  ===============  ===============  ========================================
128           65536            2                gateway (shipped)
64            65536            4                not shipped (64-bit host bus, 64 KB)
64            4096             2                sensor port (shipped)
128           4096             1                not shipped (128-bit host bus, 4 KB)
============  ===============  ===============  ========================================

Derived values (``LB`` line octets, ``WPL`` 64-bit words per line, ``NP`` pages); they follow
the buffer size:

======================  ==========================  ==========================
value                   TX_BUF_BYTES 65536          TX_BUF_BYTES 4096
======================  ==========================  ==========================
line ``LINE_W``         256 bits, ``LB`` = 32       128 bits, ``LB`` = 16
words per line          4                           2
lines                   2048                        256
page                    8 lines = 256 octets        8 lines = 128 octets
pages ``NP``            256 (page number 8 bits)    32 (page number 5 bits)
packet buffer           ``vg_ram_sp`` 256 x 2048,   ``vg_ram_sp`` 128 x 256,
                        OREG 1: 8 x                 OREG 1: 1 x
                        ``fakeram7_256x256``        ``fakeram_256x128``
descriptor RAM          ``vg_ram_sp`` 64 x 256,     ``vg_ram_sp`` 40 x 32,
                        OREG 1: ``fakeram_256x64``  OREG 1: flops
page-link table         3 x ``vg_ram_1r1w``         3 x ``vg_ram_1r1w``
                        8 x 256 (flops)             5 x 32 (flops)
frame-link table        ``vg_ram_1r1w`` 8 x 256     ``vg_ram_1r1w`` 5 x 32
tail table              ``vg_ram_1r1w`` 8 x 8       ``vg_ram_1r1w`` 5 x 8
                        (flops)                     (flops)
prefetch FIFO           ``vg_sync_fifo`` 4 lines    ``vg_sync_fifo`` 4 lines
                        (16 words) per context      (8 words) per context
store-and-forward hold  2 lines (8 words)           3 lines (6 words)
======================  ==========================  ==========================

The host FIFO (``vg_async_fifo``) follows the host width: 147 bits with ``HOST_DW`` 128, 82
bits with ``HOST_DW`` 64; its depth is set per configuration from the latency budget below
("Host FIFO depth"): 16 entries on the gateway, 8 on the sensor port.

Ports
-----

Names as in the unit-to-unit interfaces page; ``X`` is ``exp`` or ``pre``.

=============================  ===  ============  =============================================
port                           dir  width         meaning
=============================  ===  ============  =============================================
**clocks and resets**
clk_host                       in   1             host clock, 250 MHz (the TXQ_HOST gated clock)
rst_host_n                     in   1             register reset, ``clk_host``: host stream
                                                  position (kept through a datapath reset)
dp_rst_host_n                  in   1             datapath reset, ``clk_host``
clk_core                       in   1             core clock, 390.625 MHz (TXQ_CORE gated)
dp_rst_core_n                  in   1             datapath reset, ``clk_core``: buffer, lists,
                                                  contexts and event records
rst_core_n                     in   1             register reset: configuration registers
clk_host_aon                   in   1             free-running host clock: the synchronizer of
                                                  ``txq_tx_space`` ("Host TX space status")
clk_core_aon                   in   1             free-running core clock: the host FIFO's
                                                  write-pointer synchronizer ("Clock gating")
**power**                                         "Clock gating" below
pwr_run_txq_host               in   1             ``clk_host``: TXQ_HOST has an edge at the end
                                                  of this cycle
pwr_run_txq_core               in   1             ``clk_core``: TXQ_CORE has an edge
pwr_q_stop_ingress             in   1             ``clk_host``: take no new host frame
txq_ingress_stopped            out  1             ``clk_host``: stopped at a frame boundary
txq_host_idle                  out  1             registered on ``clk_host``
txq_core_idle                  out  1             registered on ``clk_core``
**host TX stream**                                AXI4-Stream slave, ``clk_host``
s_axis_tx_tvalid               in   1
s_axis_tx_tready               out  1             low during the datapath reset and its first
                                                  cycle after, while the host FIFO is full,
                                                  while TXQ_HOST is closed and after an
                                                  ingress stop at a frame boundary
s_axis_tx_tdata                in   HOST_DW
s_axis_tx_tkeep                in   HOST_DW/8
s_axis_tx_tlast                in   1
s_axis_tx_tdest                in   3             class; ``NC`` and above select ``NC-1``
s_axis_tx_tuser                in   11            timestamp command, ID, abort
**host TX space status**                          registered, ``clk_host_aon``
txq_tx_space                   out  NC            queue ``c`` can take one more frame of the
                                                  maximum length; 0 in the datapath reset
                                                  (top-level port ``host_tx_space``)
**register bus**                                  ``clk_core``
rb_req_txq                     in   1
rb_wr                          in   1
rb_addr                        in   12
rb_wdata                       in   32
rb_lock                        in   1
txq_rb_ack                     out  1             one cycle after ``rb_req_txq``
txq_rb_rdata                   out  32
txq_rb_err                     out  1
**events and configuration**
txq_irq_ev                     out  2             [0] TX_CT_UNDERRUN, [1] TX_DROP, one-cycle
pwr_max_len                    in   14            maximum frame length with FCS
tsel_pmac_map                  in   NC            class goes to the preemptable MAC
**queue state to tsel**                           registered
txq_q_nonempty                 out  NC            queue holds a frame not yet granted
txq_q_head_len                 out  NC*14         all ones for an open cut-through frame
                                                  or a head not yet loaded
**grants from tsel**
tsel_X_grant                   in   1
tsel_X_class                   in   3
txq_X_busy                     out  1             registered
**read-context streams**                          to txmm
txq_X_valid                    out  1
txmm_X_ready                   in   1
txq_X_data                     out  64
txq_X_nbytes                   out  4
txq_X_sof                      out  1
txq_X_eof                      out  1
txq_X_err                      out  1
txq_X_class                    out  3
txq_X_tscmd                    out  2
txq_X_tsid                     out  8
txq_X_len                      out  14
txmm_X_drop                    in   1
txmm_pre_abort                 in   1             preemptable context only: a link-failure end
                                                  ("Frames the merge ended early")
txmm_X_start                   in   1             one cycle: the merge started the context's
                                                  oldest frame that had not started
txmm_X_ret                     in   1             one cycle: return every frame that has not
                                                  started ("Frames that have not started")
txq_X_requeue                  out  1             registered, one cycle per frame returned to
                                                  its queue (to tsel's context tracking)
**statistics event record**                       registered, ``vg_txq_st``
txq_st_valid                   out  1             an event record
txq_st_len                     out  14            0
txq_st_class                   out  3             class of a writer event, else 0
txq_st_flags                   out  16            ``VG_STQ_*``
txq_st_vec                     out  8             0
=============================  ===  ============  =============================================

Block structure
---------------

Hierarchy: ``vg_txq`` holds ``vg_txq_ingress`` (which holds ``vg_txq_host``, ``vg_txq_wr``
and ``vg_txq_flist``), ``vg_txq_qmgr``, the two ``vg_txq_rdctx``, ``vg_txq_buf`` and
``vg_txq_ctl``; ``vg_txq_wr`` holds ``vg_txq_pack`` and ``vg_txq_wrev``, ``vg_txq_buf`` holds
``vg_txq_arb``, ``vg_txq_ctl`` holds ``vg_txq_space``, ``vg_txq_regs`` and ``vg_txq_st``.

=====================  =====================================================================
module                 function
=====================  =====================================================================
``vg_txq``             top: parameters, instances and their connections
``vg_txq_ingress``     ingress: from the host stream to buffer lines, pages and descriptor
                       events (host side, writer, free list)
``vg_txq_host``        host side (``clk_host``): stream slave, host FIFO word, reset and
                       frame-tail discard, ingress stop, host idle flag; the crossings: host
                       FIFO (``vg_async_fifo``), tail pulse (``vg_cdc_pulse``) and the TX
                       space synchronizer (``vg_cdc_sync2`` on ``clk_host_aon``)
``vg_txq_buf``         packet buffer with its port arbiter and buffer input register
``vg_txq_wr``          core side of the host FIFO: pop decision, frame state, page
                       admission, drops
``vg_txq_pack``        the writer's line register (beat slots, line address, octet count,
                       threshold compare) and write register
``vg_txq_wrev``        the writer's events: descriptor link and done events, open frame,
                       free-list commands, occupancy and statistics events
``vg_txq_flist``       free list, spare page, page-link table (three read replicas)
``vg_txq_qmgr``        per-class descriptor lists, queue status, head descriptors, occupancy
                       counters, descriptor RAM, frame-link and tail tables; limits tsel's
                       class to ``NC-1``
``vg_txq_rdctx``       one read context (instantiated twice): head take, page walk, buffer
                       reads, prefetch FIFO, word output, underrun discard, the frame whose
                       walk is done and that has not started, return of frames to their
                       queues
``vg_txq_arb``         arbiter of the packet-buffer port (writer first)
``vg_txq_ctl``         control and status: maximum length register, register window,
                       interrupt events, statistics record, run masks, core idle flag
``vg_txq_space``       TX space status per class (core side, registered)
``vg_txq_regs``        register window
``vg_txq_st``          statistics event record (``txq_st_*``)
=====================  =====================================================================

Buffer organisation
-------------------

The buffer is ``TX_BUF_BYTES / LB`` lines of ``LB`` octets. A line address is
``{page, line-in-page[2:0]}``. Octet ``k`` of a line is bits ``[8k+7:8k]``; host beat ``b``
of a line (``b`` = 0 to ``BPL - 1``, in host order) fills bits
``[HOST_DW (b + 1) - 1 : HOST_DW b]``, and the last line of a frame may hold fewer beats (its
upper bits are then undefined and never read). A frame starts at line 0 of its first
page; its line ``i`` is line ``i mod 8`` of its ``(i / 8)``-th page (the page of a line is found
by walking the page-link table, never by arithmetic on addresses). Pages are never shared
between frames, so a frame of ``L`` octets uses ``ceil(L / (8 LB))`` pages and at most
``NP`` frames are stored. Lines past the end of a frame in its last page are never read.

Free list
---------

``vg_txq_flist`` holds the free pages as

* a count of never-used pages ``bump`` (page numbers ``bump .. NP-1``), so that no
  initialisation pass over the link table is needed after reset;
* a linked list through the page-link table ``NEXT[page]`` (head, tail, count);
* one spare page register for the writer.

The spare is refilled in the cycle after the writer took it, from ``bump`` (no table access) or
from the list head (read ``NEXT[head]``; the new head is loaded the cycle after, and no second
pop is started in that cycle): the writer gets at most one page per two cycles. Frames of two
host beats or more need at most one page per 3.1 cycles (a page holds at least 8 beats, and
a frame of two beats needs one page); a sustained run of frames of a single beat (16 octets
or less with ``HOST_DW`` 128, 8 with ``HOST_DW`` 64) arrives faster and makes TREADY fall for
that reason alone. Pages return one at a time from each read context (append at the
tail: ``NEXT[tail] = page``), or as a whole chain ``first .. last`` of ``n`` pages from a
dropped frame (``NEXT[tail] = first``); appending to an empty list sets the head instead. The
write port of the link table takes one of: the writer's page link (``NEXT[previous] = new``,
highest priority, executed in the cycle after the writer takes the spare), a chain return, an
express return, a preemptable return. A return in the cycle that pops the list's only page (head
equals tail, so the pop's read of ``NEXT[head]`` is stale) makes the returned chain the whole
list. The link table exists three times (``vg_ram_1r1w`` flops, written together): one read port
for the spare refill and one for each read context.

``TXQ_FREE`` = ``NP - bump`` + list count + spare.

Descriptors and queues
----------------------

A descriptor is stored at the index of its frame's first page (a frame has a unique first
page, so the descriptor store needs no allocation of its own):

==========  =====  ==========================================================================
field       bits   meaning
==========  =====  ==========================================================================
len         13:0   frame octets without FCS; undefined while ``open``
nlines      24:14  lines the frame occupies (``ceil(len / LB)``); undefined while ``open``
tscmd       26:25  timestamp command from the first beat
tsid        34:27  timestamp ID from the first beat
queue       37:35  class (queue) of the frame
open        38     cut-through frame linked before its end: length not yet known
err         39     frame must end with /E/ (cut-through abort or truncation)
first page  (idx)  the RAM index; also held in the head register and the frame-link table
==========  =====  ==========================================================================

``vg_txq_qmgr`` keeps per queue ``q``: the count of linked frames (the list from the head
on), the count of frames not yet granted, and the head descriptor in registers (valid, first
page and the fields above); the first page of the queue's last linked frame is in a tail table
(``vg_ram_1r1w``, flops). ``FNEXT[first]`` (``vg_ram_1r1w``) links the first pages of
consecutive frames of one queue; the descriptor RAM holds all linked descriptors.

* Link (from the writer, in the cycle of the line's buffer grant): the descriptor is written to
  the descriptor RAM (this port has priority over reloads). If the list is empty after this
  cycle's take, the descriptor goes straight into the head register; otherwise
  ``FNEXT[tail] = first``. Then ``tail = first``. Both counts rise. The tail table is read every
  cycle at the queue of the line being released (the queue of the next cycle's link), and a
  link of the cycle before to the same queue is forwarded, since the table returns the old word
  for an address written at the read edge.
* Grant (from tsel): the count of frames not granted falls in the grant cycle.
* Take: the context copies the head register, in the grant cycle if the head is valid, else in
  the first cycle it is (the context waits, busy, while the head is reloaded). The head valid
  clears and the linked count falls. If the list still holds a frame, a reload is queued:
  ``FNEXT[head first]`` (cycle 1), descriptor RAM read (cycle 2), RAM output register
  (cycle 3), head register loaded (edge of cycle 4). One reload runs at a time; queued reloads
  are served lowest class first.
* Done (end of an open cut-through frame): the writer rewrites the descriptor with ``len``,
  ``nlines``, ``err`` and ``open = 0``, and broadcasts ``{first page, len, nlines, err}``. Every
  holder of an open descriptor (head registers, both contexts, a reload being captured)
  compares the first page and takes the values. A reload whose RAM read was issued before the
  rewrite also compares against the last done broadcast, which is kept in a register: two open
  frames cannot end within the three cycles of a reload (each needs at least two line writes).

* Return (from a read context, "Frames that have not started"): the frame ``X`` (queue ``q``,
  first page and descriptor from the context) goes back to the front of its queue. It waits
  until the queue's head is settled (no reload of ``q`` queued or running, no take of ``q``)
  and the writer makes no event in that cycle (the frame-link table's write port and the head
  register are the writer's then); the express context's request first. Then, in one cycle:
  if the list holds a frame, ``FNEXT[X first] = head first``; the head register takes ``X``
  (a done broadcast later completes it if it is open); both counts rise, so
  ``txq_q_nonempty[q]`` is high from the next edge and ``txq_q_head_len[q]`` shows ``X``. The
  tail needs no write: a frame returned onto an empty list is the queue's last linked frame
  (the context returns the newest frame first, and frames of a class are held by one context
  at a time), so the tail table already names it. The descriptor RAM still holds ``X``'s
  descriptor (its first page is still owned), so a later reload through ``FNEXT`` finds it.

``txq_q_nonempty[q]`` is a register, high exactly while queue ``q`` holds a linked frame that
has not been granted: it rises at the edge of the link cycle and falls at the edge of the grant
cycle of its last frame, so a reload never hides a waiting frame from tsel (strict priority
holds across a pop), and tsel, which grants only a non-empty queue, never grants a frame twice.
A grant that finds the head not yet loaded is taken when it is, by the same context, so no
queue's head is read by two grants. ``txq_q_head_len[q]`` is a register loaded with the head
length (all ones while the head is open or not loaded). Occupancy: ``fill[q]`` counts pages of
queue ``q``, incremented when the writer takes a page for a frame of ``q``, decremented when a
context returns a page or by ``n`` when a frame of ``q`` is dropped. The writer's take and drop
events reach the counters through a register, and the room flags for the writer
(``fill[q] < TXQ_LIMIT[q]``, and the cut-through variant) are registered from the counters, so
they lag a take by two cycles; the writer treats a queue it took a page for in the last two
cycles as having no room (returns only ever add room, so the lag is on the safe side).

Writer and admission
--------------------

Host side (``vg_txq_host``): ``s_axis_tx_tready = en && !wr_full && pwr_run_txq_host &&
!stop`` (power: "Clock gating" below) of the host FIFO (``vg_async_fifo``, entries of ``{tdata, octets - 1, tlast, abort, class, tscmd, tsid}``, class already limited to
``NC-1``, octet count from TKEEP). ``en`` is a register reset by ``dp_rst_host_n`` and set at
the first edge after its release, so TREADY is low through a datapath reset (soft reset or any
external reset) and in the first cycle after it.

Frame tail after a reset: a register ``mid``, reset only by the host register reset
``rst_host_n`` (so kept through a soft reset and through external resets of the other
domains), is set by a transfer without TLAST and cleared by a transfer with TLAST. At the
first edge after the datapath reset releases, ``tail = mid``: if the host was in the middle of
a frame, the beats it sends next are that frame's tail. While ``tail`` is set, transferred
beats are accepted (TREADY as above) and not written into the host FIFO; the beat with TLAST
clears it and is counted in the statistics unit's ``TX_TAIL_DROPS`` (one event, crossed to ``clk_core`` by a
``vg_cdc_pulse``; no interrupt). A frame tail therefore never becomes a frame. A host that is
itself reset (``rst_host_n``) restarts at a frame boundary and discards nothing.

Core side (``vg_txq_wr``), one beat per cycle at most:

* Packing (``vg_txq_pack``): a line register collects the ``BPL`` beats of a line, each into its
  slot (a beat counter names the next slot); a line is complete at its ``BPL``-th beat or at the
  frame's last beat. A complete line that is not the frame's last is released to the write register
  only when the next beat of the frame is visible at the FIFO head (not yet popped): if that beat
  carries abort or would make the frame oversize, and the frame has started cut-through, the line is
  released as the frame's last line with ``err``. This one-beat look-ahead is why a started
  cut-through frame always ends with a written last line, even when the abort falls on a line
  boundary. A partial line of a started cut-through frame whose next beat aborts or is oversize is
  released at once as the frame's last line with ``err``.
* Write spacing with ``BPL`` 1 (128-bit host bus, 4096-octet buffer): a line is released into
  the write register only if no line was released in the cycle before, so the writer asks for
  the buffer in at most every other cycle and takes at most one beat per two cycles in the long
  run (25 Gb/s; see "Packet-buffer arbitration"). With ``BPL`` 2 or 4 no spacing is added.
* Page admission, at the beat that starts a frame's first line or the first line of a page:
  the writer needs the spare page and ``fill[q] < TXQ_LIMIT[q]`` (for a started cut-through
  frame ``fill[q] < max(TXQ_LIMIT[q], 2)``). If either is missing, the beat waits in the FIFO:
  the host FIFO fills and TREADY falls. Nothing is lost or overwritten. The host stream is one
  FIFO, so frames of other classes behind a waiting frame wait with it; a host that presents
  frames by the TX space status ("Host TX space status") presents no frame that waits for
  room.
* Frames that can never fit: a frame that has not started cut-through and already owns
  ``min(TXQ_LIMIT[q], NP)`` pages when it needs one more (also a limit of 0 at the first page)
  is dropped and counted (``VG_STQ_LIMIT``, ``TX_LIMIT_DROPS``; ``TX_DROP`` interrupt): its pages return as one
  chain and the rest of its beats are discarded up to TLAST. A started cut-through frame needs
  only two pages at a time (the reader returns each page when it moves to the next), so it can
  be larger than the buffer or the limit; it waits only if tsel does not grant it.
* Abort: a frame that has not started cut-through is dropped (``VG_STQ_ABORT``,
  ``TX_DROP``). A started cut-through frame ends before the aborting beat with ``err``
  (``VG_STQ_CT_UNDERRUN``, ``TX_DROP``). The beats from the abort to TLAST are
  discarded.
* Maximum length: ``octets + 4 > pwr_max_len`` at a beat. Not started: dropped
  (``VG_STQ_OVERSIZE``, ``TX_DROP``). Started cut-through: truncated before that beat, ended
  with ``err`` (``VG_STQ_CT_TRUNC``, ``TX_DROP``); the rest is discarded.
* Cut-through: a frame is a cut-through frame if, at its first beat,
  ``TXQ_CT_EN[q] && !tsel_pmac_map[q]`` and the free list holds at least three pages
  (``VG_TXQ_CT_MIN_FREE``: the spare, the frame's second page, and one for the page count,
  which lags the takes; the compare is registered); otherwise it is stored store-and-forward.
  From its third page on a started cut-through frame lives on the pages its own reader returns
  (the reader returns a page when it crosses into the next, which the second page makes
  possible), and the writer is the only taker of pages, one host frame at a time; so a started
  cut-through frame never waits for a page that only another frame could free. Without the
  rule a buffer full of queued store-and-forward frames and a preemptable frame suspended by
  the merge (which returns no page until it resumes) left the express frame without its
  second page until it ran dry (underrun). It starts (is linked ``open``) at the write of the first
  line after which its octet count is at least ``TXQ_CT_THRESH``, unless that line is its last
  (then it is linked complete). While open, the writer exports the first page and the number
  of lines written; all of these are non-final lines, because the last line's write is the
  done event.
* Store-and-forward frames are linked at the write of their last line.
* Events: the write register is granted in the cycle after it is loaded, always (the writer has
  priority on the buffer port). The link and done events are made from the write register in
  that grant cycle (combinational into ``vg_txq_qmgr`` and the contexts), and the open frame's
  line count is registered at it. The SRAM write itself happens one edge later (buffer input
  register); every reader of the events reaches the SRAM at least one edge after that (see
  "Packet-buffer arbitration").

Page link order: when the writer takes the spare for the next page of a frame, it registers
``NEXT[previous] = new``; the link table is written in the next cycle, before the first line of
the new page can be written (at least one cycle later), so a reader that sees that line
written finds the link.

Packet-buffer arbitration
-------------------------

One access (read or write of one line) per core cycle. The arbiter (``vg_txq_arb``) is
combinational; its grant, address and write data are registered in ``vg_txq`` (the buffer input
register: ``ce``, ``we`` and ``addr`` with the write data), and the SRAM wrapper is driven only
from these registers. An access granted in cycle ``n`` is made at the edge that ends ``n+1``.
Writes and reads are made in grant order, so the input register changes no ordering.

* The writer wins every cycle it requests. Its request is the write register's valid flag, a
  register; it is always granted in the cycle after the line was released, which is what lets
  the descriptor events be made from the write register in that cycle. Lines come no faster
  than host beats from the host FIFO (at most one beat per cycle, at most one new page per two
  cycles). With ``BPL`` 2 or 4 a line that is not a frame's last takes at least two beats, so
  the writer asks in at most three consecutive cycles; with ``BPL`` 1 the write spacing keeps
  it from asking in two consecutive cycles. In the long run it asks at most at the host rate
  (0.64 beats per core cycle, ``0.64 / BPL`` lines per cycle), and with ``BPL`` 1 at most in
  every other cycle.
* The cycles the writer leaves go to the contexts, ordered by

  1. the first line of a frame (a context with no line stored in or in flight to its prefetch
     FIFO and its output outside a frame) before a context whose output is inside a frame and
     that holds at least three lines (``lvl >= 3``). That context has at least 9 words then
     (a partly used line and two more; 5 with 16-octet lines, which only the 10G
     configurations use, at 0.4 words per cycle): the one cycle it loses per frame of the
     other context, three writer cycles and the 3-cycle read come before they are used up.
     An express frame granted while a preemptable frame streams thus gets its first line
     without waiting for the preemptable context's next read;
  2. a context whose output is inside a frame (the merge has taken its first word and not yet
     its last) before a context that only prefetches;
  3. then the context with fewer lines stored in or in flight to its prefetch FIFO;
  4. then the express context. Of two frames granted in one cycle (one per MAC) the express
     one thus gets the first line and is presented first; the fewer-lines rule gives the
     other context the next cycle, so neither starves.

Read after write: a reader learns of a line from an event made in the line's write grant cycle
``w`` (a link, a done, or the open frame's line count, registered at ``w``). The earliest read
that can follow is requested in ``w+1`` (a done or line count) and made at the edge ending
``w+2``, one edge after the write (edge ending ``w+1``); a read requested in ``w`` itself is
not possible, because the writer wins that cycle.

Rates, in lines per core cycle (the port moves one line per cycle). Host beats at 250 MHz are
0.64 per core cycle: the host carries 32 Gb/s with ``HOST_DW`` 128 and 16 Gb/s with ``HOST_DW``
64. A context that the merge reads needs one 64-bit word per core cycle at 25G and 0.4 at 10G
while a frame is sent (``1 / WPL`` and ``0.4 / WPL`` lines), and its page walk spends one cycle
without an issue per page of 8 lines, so it needs 9/8 of that in free cycles:

================  =======  ========  ============  =================  =======================
HOST_DW, buffer   ``BPL``  host      writer, at    context read by    left to that context
                           rate      most (long    the merge needs,   (long run / in a burst
                                     run)          25G / 10G          of writes)
================  =======  ========  ============  =================  =======================
128, 65536        2        32 Gb/s   0.32          0.28 / 0.11        0.68 / 1/3
64, 65536         4        16 Gb/s   0.16          0.28 / 0.11        0.84 / 1/3
64, 4096          2        16 Gb/s   0.32          0.56 / 0.23        0.68 / 1/3
128, 4096         1        32 Gb/s   0.5 (spaced)  0.56 / 0.23        0.5 / 0.5
================  =======  ========  ============  =================  =======================

The merge takes words from one context at a time, so the context it reads gets every cycle the
writer leaves. With ``BPL`` 2 or 4 that is at least 0.68 lines per cycle in the long run, and
in a burst of writes from a full host FIFO at least 1/3 line per cycle,
which its prefetch FIFO (4 lines) covers: the buffer port carries 25G line rate on either
buffer size. With ``HOST_DW`` 64 the host itself carries only 16 Gb/s: the buffer port is not
the limit then, but at 25G the average TX rate is at most 16 Gb/s, and a cut-through frame of
``L`` octets sent by the host at its full rate underruns unless ``TXQ_CT_THRESH`` is at least
about ``0.36 L`` (the part that the line sends faster than the host delivers); at 10G the host
carries 1.6 times the line rate. With ``BPL`` 1 the spaced writer leaves every other cycle,
0.5 lines per cycle, enough for 10G (0.23). 25G line rate is not reached with ``BPL`` 1: with
the buffer full the writer writes at the line's rate ``r``, and with the page walk's cycle
``2 r + r / 8 <= 1`` gives ``r <= 8/17`` = 0.47 lines per cycle, 23.5 Gb/s of frame data, less
than long frames need; between short store-and-forward frames the held lines (3) are read at
half the port rate while the writer is busy, which the gap between frames does not always
cover. That combination is not shipped; the shipped configurations with a 4096-octet buffer
run at 10G only.

A context whose frame is suspended or not yet started only prefetches and fills its FIFO from
the cycles left over. Two contexts both inside a frame at their outputs (a preemptable frame
suspended while an express frame runs, whose FIFO is then full) share those cycles: the one
with fewer lines goes first, so neither falls behind the other. The merge never reads both at
the line rate at once: a suspended preemptable frame ended after a link failure is not read to
its end (``txmm_pre_abort``, "Frames the merge ended early"). Two contexts at 25G would need
0.56 lines per cycle by the table, and with short host frames the writer leaves less than that
(below).

Frames with an odd number of beats write their last line after one beat, so short frames raise
the writer's rate above ``0.64 / BPL``: with one- or three-beat frames on queues that alternate
(one queue alone waits for its room flags) about 0.5 to 0.55 lines per cycle with ``BPL`` 2,
limited by the spare page refill (one page per two cycles) and the host rate. A single context
at 25G (0.28) still has at least 0.45 left in the long run and 1/3 in a burst. A burst from a
full host FIFO (16 entries on the gateway, 8 on the sensor port) lasts about the FIFO's depth
divided by 0.36 cycles while the host keeps sending. These figures are reasoned from the
pipeline, not measured by a make target.

Read contexts
-------------

Grant in cycle ``g``: if the head register of ``tsel_X_class`` is valid, the context takes it
in ``g`` (also taking a done broadcast of that cycle); otherwise that head is being reloaded
after the previous take of the queue, and the context waits (busy) and takes it in the first
cycle it is valid. ``txq_X_busy`` (a register) is high from ``g+1`` until the context has
issued the last buffer read of the frame and queued its last page return or parked the frame
(below; for a frame being discarded after an underrun, until the walk over its pages is
finished), and while the context returns frames to their queues.

Issue (one line per granted request): the context requests the buffer when it holds a free
FIFO credit (4 lines less lines stored or in flight), its next line exists (``line < nlines``,
or ``line < writer lines`` for an open frame) and its current page is known. The first request
is made in the take cycle, from the head register's fields. Page walk: when the frame's
available lines reach beyond the current page, ``NEXT[page]`` is read from the context's
replica; after the line at line-in-page 7 is issued the context moves to that page and returns
the old page to the free list (one pending return register; the walk waits while it is full).
After the last line it returns the last page and goes idle.

Read pipeline: request granted in ``n``, buffer input register at the edge ending ``n``, SRAM
access at the edge ending ``n+1``, SRAM macro output in ``n+2``, output register (OREG) at the
edge ending ``n+2``, line on the OREG in ``n+3``, pushed into the prefetch FIFO at the end of
``n+3``. Per line the FIFO holds the line and ``{sof, eof, words - 1, octets of last word, err,
class, tscmd, tsid, len, frame tag}``. The head line is the FIFO's oldest line or, while the
FIFO is empty, the line on the OREG in ``n+3`` (bypass): it is presented in ``n+3`` and
pushed unless it is used up (or discarded) in that cycle, so a presented word that is not
taken is presented unchanged from the FIFO in the next cycle. A line that carries a hold count
(below) is never presented from the bypass. The output selects the 64-bit word of the head
line (first word fall through) and pops the line after its last word; a line's credit returns
when it is popped or used up from the bypass.

Store-and-forward start: the first line of a store-and-forward frame carries a hold count,
``min(nlines, HOLD)`` with ``HOLD`` = 2 lines with 256-bit lines (8 words) and 3 with 128-bit
lines (6 words); ``txq_X_valid`` stays low on it until that many lines are in the FIFO. The held
words cover the read latency and the cycles lost before the merge starts to pull the frame;
from its first word on the context has priority for the buffer, so ``txq_X_valid`` stays high
to the frame's end while the merge takes one word per cycle. Open cut-through frames are
presented as soon as their first line arrives. So is a frame that was linked open when the
context took it and whose done came with the take or before its first line was read (a
cut-through frame of two lines, such as a 64-octet express frame with 32-octet lines, whose
last line is written in the take cycle): its lines are all in the buffer then, so its words
follow at least as early as those of a frame still open, and holding it as a
store-and-forward frame would cost two cycles (its second line, and the FIFO instead of the
bypass). The context keeps the open flag of the take for this (``d_ct_q``); the done still
gives the frame its length and line count.

Stall through a preemption cut: when the merge suspends a preemptable frame it stops taking
words (``txmm_pre_ready`` low once its lane buffer holds two); the context's output simply
waits, its prefetch FIFO fills and the credits stop the buffer reads. No word is lost or
repeated: the presented word stays until taken, and the next words follow from the FIFO when
the merge resumes the frame. The context has no timer: a stall of any length is neither an
underrun nor an error; only the merge declares an underrun (``txmm_X_drop``), and it never does
so for a suspended frame (it resumes a frame only when the successor rule holds; TX MAC merge
page). Because the FIFO is full at the resume, the frame continues at one word per cycle.
Cut-through is honoured only for classes mapped to the express MAC (``tsel_pmac_map`` at the
frame's first beat), so the preemptable context carries store-and-forward frames; a frame
that was linked cut-through and reaches the preemptable context after a map change is never
cut by the merge (its length is unknown).

Frames that have not started
----------------------------

A frame has started when the merge has loaded its first word into its output register
(``txmm_X_start``); from then on it is on the line and is never taken back. Until then it can
be returned to its queue, because the merge starts no frame of a paused class (TX MAC merge
page, "Pause at the frame start"). The context keeps what a return needs:

* At most two frames that have not started: the frame being walked (the walk registers), and
  one frame whose walk is done (the parked frame: first page, descriptor, a started flag).
  When the walk of a frame that has not started is done, the frame moves to the parked slot if
  it is free, else the walk waits there (busy stays high, so no grant comes). A frame that has
  started by the end of its walk returns its last page at once, as before.
* Pages: a frame that has not started has issued at most ``PF`` lines beyond those its lane
  buffer in the merge took (its words are not taken out of the lane before it starts): at
  most 5 lines, less than a page of 8, so it has never crossed a page and returned one. The
  only page return it could make before starting is the one at the end of its walk, and for a
  parked frame that return waits until it starts: the parked frame's page goes to the return
  register when its start arrives (after a return the walk made in that cycle). Its pages, and
  the descriptor RAM word at its first page, therefore stay valid until it starts.
* ``txmm_X_start`` names the oldest frame that has not started: the parked frame if it has not
  started, else the frame being walked (a start in the cycle the walk moves a frame to the
  parked slot is that frame's).

Throughput with two frames: a 64-octet frame takes about 10.5 core cycles on the 25G line (8
words, IPG, preamble). When frame A starts, B (walked) is already in the prefetch FIFO and C is
granted within about 4 cycles (the parked slot frees, B moves to it, busy falls, tsel's grant)
and is presented about 5 cycles later, so C is ready about 10 cycles before B ends. The prefetch
FIFO (4 lines of 32 octets) held about two such frames before this limit, so the limit removes
no read-ahead the buffer could give. Measured by ``make test-tx_linerate_25g`` (README, results
table).

Return (``txmm_X_ret``). The merge pulses it when the frame at the head of this context's lane
is of a paused class and no frame of the context is in progress at the merge, after it has
discarded the lane's words. Then every frame of the context that has not started is in the
context (or in its prefetch FIFO and read pipeline), and every line there belongs to one of
them. The context:

1. stops presenting words (``txq_X_valid`` low from the cycle of the pulse), makes no further
   buffer read, and discards every line in its prefetch FIFO and read pipeline as it arrives
   (each returns its credit); ``txq_X_busy`` is high from the next edge;
2. takes a grant that comes in the cycle of the pulse into the walk registers, and does not
   walk it (tsel decided it the cycle before; it decides none for this context in the cycle of
   the pulse, so none comes after it, interface page, "txq and tsel"), and waits for a take of
   a head being reloaded; the returns start no earlier than the second cycle after the pulse,
   in a cycle with no grant and no take waiting;
3. returns the frames that have not started, newest first: the frame in the walk registers,
   then the parked frame, each by a request to the queue manager (class, first page,
   descriptor; an open cut-through frame returns open and is completed by the writer's done
   broadcast at the head) held until it is taken; returned in this order to the front of
   their queues they stand there in their old order;
4. after the last return, pulses ``txq_X_requeue`` once per returned frame (one a cycle),
   which pops the frame's record from tsel's context FIFO (tsel's done input is
   ``txmm_X_done || txq_X_requeue``, top level);
5. ends the return when its read pipeline and prefetch FIFO are empty, at least four cycles
   after the pulse; ``txq_X_busy`` falls and tsel grants again, the paused class once its
   pause has ended.

Why the selector's tracking stays right. tsel's context FIFO pops its oldest record per pulse.
The records of the context are, oldest first, those of frames the merge has finished (their
done pulses come at most one cycle after the merge took their eof word, before the return
pulses) and those of the returned frames; the returned frames are therefore exactly the oldest
remaining records, and popping as many as were returned removes exactly theirs. The pops come
after every frame is back in its queue: until then the classes stay present in the context's
FIFO, so the other context cannot be granted them (the selector's cross-context hold), and
this context is busy, so no frame of those classes can be granted from the queue out of order.
A class keeps its order because the returned frames were its oldest frames not started and go
back in front of the newer ones, none lost (descriptor and pages intact, above).

Cost: a return re-reads the returned frames from the buffer later; the words the merge had
taken into its lane were charged to the class's shaper once already (a few words per return;
transmission selector page). Returns happen only when a frame of a paused class reaches the
head of a lane.

Frames the merge ended early
----------------------------

Underrun (``txmm_X_drop``): it is an event (``VG_STQ_CT_UNDERRUN``, ``TX_CT_UNDERRUN``); the context
drops the FIFO lines of that frame (frame tag) and, if still walking that frame, stops reading
the buffer and only follows the writer's progress, returning each page as above, until the
frame's end.

Link-failure end (``txmm_pre_abort``, preemptable context only): the merge ended a suspended
frame after a link failure (TX MAC merge page, "Link failure"). The context discards the rest
of the frame exactly as after an underrun (its FIFO lines dropped, the walk continued without
reads, every page returned) but counts nothing and raises no interrupt: the merge counts the
end (``MM_LINK_ABORT``). The merge cuts only a frame whose length is known at its first word,
so every page of it has been written and the walk follows pages already linked.

Latencies
---------

All in ``clk_core`` cycles; host beats at 250 MHz arrive every 1.5625 core cycles. Design
figures from the pipeline above.

==========================================  ===========================================
path                                        cycles
==========================================  ===========================================
host FIFO push to beat visible              3 (+1 depending on clock phase)
beat visible to line in write register      1 (each further beat of the line, up to
                                            ``BPL - 1``: +1.6; a non-final line also
                                            waits for the next beat, the look-ahead;
                                            with ``BPL`` 1 a line waits one cycle more
                                            if a line was released in the cycle before)
write register to its buffer grant          the next cycle, always (SRAM write one edge
                                            later, from the buffer input register)
buffer grant to ``txq_q_nonempty``          1 edge (event from the write register, status
                                            and head registers)
grant to first buffer request               0 when the head is valid (the request is made
                                            in the take cycle); +1 when the writer writes
                                            in that cycle; +1 or more while the other
                                            context's output is inside a frame with
                                            fewer than three lines (first-line rule)
granted request to word at ``txq_X_valid``  3 (input register, SRAM, OREG; prefetch FIFO
                                            bypassed while empty), 4 through the FIFO
                                            (store-and-forward: after the held lines)
take to the next head of the same queue     5 (reload); ``txq_q_nonempty`` stays high
                                            meanwhile if the queue holds another frame,
                                            and a grant is taken when the head is loaded
grant to ``txq_q_nonempty`` low (last       1 edge
frame of the queue)
==========================================  ===========================================

Cut-through express latency budget, from the first AXI4-Stream beat to the first word at
``txq_exp_valid`` (queue empty, contexts idle, host sending without gaps, ``TXQ_CT_THRESH`` at
most one line so that the first line links the frame). Design figures from the pipeline
above, in cycles:

=============================================  ==========  ==========  ==========
step                                           ``BPL`` 2   ``BPL`` 4   ``BPL`` 1
=============================================  ==========  ==========  ==========
host FIFO crossing of the first beat           3 to 4      3 to 4      3 to 4
further beats of the line (``BPL - 1``)        1.6         4.7         0
look-ahead: next beat visible                  1.6         1.6         1.6
line register to write register                1           1           1
write grant: link event, head and status       1           1           1
register
tsel decision (tsel's grant register)          1           1           1
take and first request (writer conflict)       0 to 1      0 to 1      0 to 1
granted request to word at ``txq_exp_valid``   3           3           3
**total, tsel's cycle included**               12 to 14    15 to 17    11 to 13
=============================================  ==========  ==========  ==========

``BPL`` 2 is the gateway and the sensor port, ``BPL`` 4 a 64-bit host bus with the
65536-octet buffer, ``BPL`` 1 a 128-bit host bus with the 4096-octet buffer.

The requirement is at most 32 core cycles from the first AXI4-Stream beat to the first 66-bit
block, for the whole chip. The chip figure is measured by ``make test-tx_ct_latency`` (host
edge of the first beat to the PMA edge of the block with /S/, 48 frames at every clock phase,
``TXQ_CT_THRESH`` one line), gateway: on seed 2, 27.39 to 29.17 cycles (average 28.20), within
the target on that run (seeds 1 and 3: README, results table). The rest of the path
(merge, framer, PCS transmit FIFO, which held 8 to 9 blocks in that run) is outside this unit.
With a threshold of 64 octets (30.48 to 32.30 cycles, average 31.39, in the same run) the link
waits for ``64 / LB - 1`` more lines: one more with 32-octet lines (``BPL`` beats: about 3.1
cycles on the gateway, 6.3 with a 64-bit host bus) and three more with 16-octet lines (about
9.4 cycles on the sensor port, 4.7 to 6 with a 128-bit host bus). ``TXQ_CT_THRESH`` therefore
resets to one line (``LB``: 32 octets with the 65536-octet buffer, 16 with the 4096-octet
one), so that the target holds at the reset settings; a larger threshold only protects against
a host that pauses inside a frame (register map, txq window).

Register window (0x4000)
------------------------

As in the register map: ``TXQ_CT_EN`` [NC-1:0], ``TXQ_CT_THRESH`` [13:0] (reset ``LB``),
``TXQ_FREE``, ``TXQ_PAGE_INFO`` (page octets, pages), ``TXQ_LIMIT[c]`` [15:0] (reset ``NP``),
``TXQ_FILL[c]``, ``TXQ_TX_SPACE`` [NC-1:0] (offset 0x070: the core-side register of the TX space
status, "Host TX space status"). The window has no per-frame counter: the events of the table below
are counted by the statistics unit from the event records (statistics page, ``TX_ABORT_DROPS`` ..
``TX_TAIL_DROPS``), and the offsets 0x050 to 0x068 that held counters in earlier releases are
undefined (error). ``TXQ_CT_EN``, ``TXQ_CT_THRESH`` and ``TXQ_LIMIT`` are lockable, reset by
``rst_core_n`` and kept through a soft reset. ``TXQ_LIMIT[c]`` and ``TXQ_FILL[c]`` for ``c >= NC``
are undefined (error). Every access is answered one cycle after the request. Configuration is
sampled by the writer at each frame's first beat (``TXQ_CT_EN``, ``tsel_pmac_map``) or used as a
level (limits, threshold, ``pwr_max_len``, the last registered once as ``pwr_max_len - 4``).

Errors and events
-----------------

==========================================  ===========================================  =============
event                                       behaviour                                    ``VG_STQ_*``
==========================================  ===========================================  =============
abort, not started cut-through              dropped, rest discarded                      ABORT
abort, started cut-through                  ended before the abort beat, ``err``         CT_UNDERRUN
over ``pwr_max_len``, not started           dropped, rest discarded                      OVERSIZE
over ``pwr_max_len``, started cut-through   truncated before that beat, ``err``          CT_TRUNC
needs more than ``min(limit, NP)`` pages,   dropped, rest discarded                      LIMIT
not started
underrun (``txmm_X_drop``)                  rest of the frame discarded by the context   CT_UNDERRUN
link-failure end (``txmm_pre_abort``)       rest of the frame discarded by the context   (none)
datapath reset released in the middle of a  beats up to and including the next TLAST     TAIL
host frame                                  discarded on the host side
==========================================  ===========================================  =============

``txq_irq_ev[1]`` (``TX_DROP``) pulses for every abort, oversize, limit and truncation event,
``txq_irq_ev[0]`` (``TX_CT_UNDERRUN``) for every underrun; a TAIL event raises no interrupt.

Statistics event record (``vg_txq_st``): ``txq_st_valid`` with ``txq_st_flags`` (registered,
one cycle after the event): ``VG_STQ_ABORT`` (a frame dropped by abort before it started),
``VG_STQ_OVERSIZE``, ``VG_STQ_LIMIT``, ``VG_STQ_CT_TRUNC``, ``VG_STQ_TAIL``, and
``VG_STQ_CT_UNDERRUN`` for an underrun of either context and for an abort of a started
cut-through frame (ended with /E/; the record counts it as a cut-through underrun, as the
statistics unit's ``TX_CT_UNDERRUNS`` defines it). Events of
different kinds in one cycle share one record; a second or third cut-through underrun of the
same cycle (the two contexts and a cut-through abort) waits in a 2-bit pending count and goes
in the next records. Underruns of one context are several cycles apart (a new frame is granted
and read in between), so the count never reaches its saturation at 3. ``txq_st_class`` is the
frame's class for a writer event (abort, oversize, limit, truncation), else 0; ``txq_st_len``
and ``txq_st_vec`` are 0 (a frame dropped before the line has no length on the line).

Host TX space status
--------------------

The host stream is one FIFO: a frame of a class that is at its ``TXQ_LIMIT`` (a class paused
by PFC keeps its frames in the buffer) waits in it, and every frame behind it waits too.
``txq_tx_space[c]`` (top-level port ``host_tx_space[c]``) tells the host which classes can
take a frame at once, so that it presents only those and keeps the others in its own memory.

Derivation (``vg_txq_space``, ``clk_core``, registered): with ``P = ceil((MAX_FRAME_LEN - 4) /
page octets)``, the pages of a frame of the maximum length (the FCS is not stored; the page
octets are a power of two, so the division is a shift of the registered ``pwr_max_len - 4``,
``P`` itself registered),

``space[c] = (TXQ_FILL[c] + P <= TXQ_LIMIT[c]) && (TXQ_FREE >= P)``,

one add and two compares per class in parallel. ``TXQ_TX_SPACE`` reads this register. It is
reset by the core datapath reset and rises within about four core cycles of its release
(``P``, then the compare). Crossing (``vg_txq_host``): one ``vg_cdc_sync2`` of ``NC`` bits,
two flops per bit, on the free-running host clock ``clk_host_aon`` and reset by the host
datapath reset, so ``txq_tx_space`` is 0 during any datapath reset (any external reset or
``MAC_CTRL.SOFT_RST``) and keeps following the core while TXQ_HOST is closed. It is the output
of the second flop (registered). While TXQ_CORE is closed its inputs do not change (the state
kept is a fixed point, "Clock gating"), so the register needs no run mask.

The bits are independent levels: no bit is decoded together with another, so a bit-wise
synchronizer is enough, and a bit that changes one host cycle before or after another changes
only the decision for its own class.

**Why a stale bit is only conservative.** The core bit falls only when the room shrinks: a
page taken for the class (``TXQ_FILL`` rises), a page taken for any class (``TXQ_FREE``
falls), or a change of ``TXQ_LIMIT[c]`` or ``MAX_FRAME_LEN``; it rises when pages return. A
bit that rises late only delays the host. A bit that falls late shows a room that has since
shrunk, and it can have shrunk only by the pages of frames that the host has already presented
and whose pages the host port does not yet show: those are the frames that the presenting rule
below counts. The limits and ``MAX_FRAME_LEN`` are static configuration (lockable); the rule
assumes that they do not change while frames are presented.

**Worst-case lag** ``W``: from the host cycle in which the TLAST beat of a frame is transferred
to the first host cycle from which ``txq_tx_space`` includes every page of that frame. Design
figures from the pipeline, by reasoning (no make target measures them):

=============================================================  ==============================
step                                                           at most
=============================================================  ==============================
beats ahead of the TLAST beat in the host FIFO (at most        ``3 (D - 1)`` core cycles
``D - 1``), each popped within 3 core cycles (a beat that
needs a page waits for the spare refill, 2 cycles, or for the
writer's take lag of its class, 3 cycles from the previous
take of that class; every other beat pops in its cycle; with
``BPL`` 1 one beat per 2 cycles)
the TLAST beat itself: visible 3 core edges after its write    7 core cycles
(4 when close), then popped within 3 cycles
TXQ_CORE opening after TXQ_HOST woke (the TXQ_HOST enable      4 core cycles
synchronized to ``clk_core``, the gate enable register, the
gate), when TXQ_CORE was closed at the frame's first beat
take to ``TXQ_FILL`` (take event register, counter) and to     3 core edges
the space register; the spare take reaches ``TXQ_FREE``
by the same edge
``vg_cdc_sync2``: 2 host edges, 3 when the change is close to  3 host cycles
an edge
=============================================================  ==============================

``W = ceil((3 D + 11) x 2.56 ns / 4 ns) + 3`` host cycles, with ``D`` the host FIFO depth: 16
on the gateway (``W`` = 38 + 3 = **41** host cycles), 8 on the sensor port (23 + 3 = **26**).
The 3 cycles a beat are the worst case of a FIFO full of single-beat frames of one class; with
frames of four beats or more and a FIFO that is not backed up the lag is about 7 core cycles
plus the crossing, 8 host cycles, but the rule below uses ``W``.

**Presenting rule** (for the host; the design does not enforce it). A frame of class ``c`` is
*uncounted* from the host cycle in which its first beat is presented until ``W`` host cycles
after the cycle in which its TLAST beat is transferred; this covers the frames still being
sent, those waiting in the host FIFO behind other frames, and those whose pages are on their
way to the counters and across the crossing. The host presents the first beat of a frame of
class ``c`` of ``L`` octets (without FCS) only in a cycle in which

* ``host_tx_space[c]`` is 1, and
* the pages of the uncounted frames of class ``c`` plus ``ceil(L / page octets)`` are at most
  ``P``.

The decision is made in the cycle in which TVALID rises with the first beat (AXI4-Stream then
holds the beat until it is taken). The simplest host that follows the rule keeps at most one
uncounted frame per class (no frame has more than ``P`` pages). The rule needs
``TXQ_LIMIT[c] >= P`` (else the bit of ``c`` is never 1) and limits whose sum is at most the
TX pages (integration guide, "Paused classes and the TX buffer"): the free pages then always
hold the room of every class (``TXQ_FREE`` is at least the sum of ``TXQ_LIMIT[c] -
TXQ_FILL[c]``), and the free-page term only matters at limits that overbook the buffer, such
as the reset values. With overbooked limits the second condition counts the uncounted frames
of every class, not only of ``c``.

**Guarantee.** The bit seen in cycle ``t`` includes every frame whose TLAST was transferred by
``t - W``; the frames it may not include are the uncounted ones. Under the rule the frame
presented in ``t`` and every uncounted frame of its class together need at most ``P`` pages,
and the room was at least ``P`` when the bit was computed, so every page the frame needs is
admitted on its first try, apart from the writer's own pace (one page take every 2 core cycles,
every 3 for one class, and the two-cycle lag of the room flags, "Writer and admission"). No
frame behind it in the host FIFO waits for a paused class. A frame that is presented against
the rule is still stored whole when room appears, as before: the rule only removes the
head-of-line wait.

**Cost.** A class on its own gets at most ``P`` pages per ``W`` host cycles beyond its frames'
own transfer time. Gateway, ``MAX_FRAME_LEN`` 1518 (``P`` = 6): frames of 1518 octets go one at
a time, one per 95 + 41 = 136 host cycles (544 ns) against 492 ns of line time at 25G, so one
class alone fills about 90% of the line and two classes fill it; frames of 64 octets (one page)
go six per 41 host cycles, 98% of the line. Design figures by reasoning; no make target
measures them.

Host FIFO depth
---------------

The host FIFO decouples the host stream from the writer; its depth only has to cover the
round trip of its own flow control, since the writer takes beats faster than the host sends
them (one per core cycle against one per host cycle) except at a page it must wait for. Round
trip, from a write to the write that reuses the slot (cell latencies of ``vg_async_fifo``, two
synchronizer stages): the beat is visible to the writer 3 core edges after the write (4 when
the edges are close), the writer pops it at the next edge, the freed slot reaches ``wr_full``
3 host edges after the pop (4), and the next write uses it one edge later. That is 4 to 5 core
cycles (1.6 to 2.0 host cycles) plus 4 to 5 host cycles: ``R`` = 7 host cycles, 9 at the
worst phase. A FIFO of ``D`` entries lets the host send ``D`` beats per ``R`` cycles.

==============  ===========  ==============  ====================  ============  ======
configuration   host bus     line            host rate needed      ``D`` needed  ``D``
==============  ===========  ==============  ====================  ============  ======
gateway         128 bits     25G and 10G     the full bus rate     9 or more     16
                (32 Gb/s)                    (bursts into the
                                             buffer, cut-through
                                             ahead of the line)
sensor port     64 bits      10G only        the line rate: 10/16  5.6 or more   8
                (16 Gb/s)                    of the beats
==============  ===========  ==============  ====================  ============  ======

``D`` is a power of two (Gray pointers). The gateway keeps the host at its full rate, so that
a cut-through express frame stays ahead of the 25G line and a burst fills the buffer at
32 Gb/s; 8 entries would give 8/9 of it. The sensor port needs only the 10G line rate from
its 16 Gb/s bus: 8 entries give 8/9 of the bus, 14 Gb/s; 4 entries would give 7 Gb/s, below
the line. The depth is ``VG_GW_TXQ_HFIFO_AW`` / ``VG_SP_TXQ_HFIFO_AW`` in the configuration
includes; ``vg_txq`` takes the sensor port's value with a 64-bit host bus and the gateway's
otherwise (the not-shipped 64-bit host bus with the 64 KB buffer gets 8 entries and 14 Gb/s,
which its 16 Gb/s bus bounds anyway). Design figures from the cell latencies; no make target
measures the host FIFO alone (the line-rate tests measure the whole path: ``make
test-tx_linerate_25g``, ``make test-tx_sensor_10g``).

Clock gating
------------

Two gates (power page, "Clock gating"): TXQ_HOST (``clk_host``: ``vg_txq_host`` and the write
side of the host FIFO and of the tail pulse synchronizer) and TXQ_CORE (``clk_core``:
everything else, the register window and the TX space register included). The TX space
synchronizer is not gated: it runs on the free-running ``clk_host_aon``, so that a status bit
that falls while TXQ_HOST is closed still reaches the port before the host presents a frame
that would wake it. The host FIFO's write-pointer synchronizer (the read side's two flops per
pointer bit, ``rd_sync_clk`` of ``vg_async_fifo``) is not gated either: it runs on the
free-running ``clk_core_aon``, so that the first beat of a frame, taken while TXQ_CORE is still
opening (its wake term crosses from ``clk_host`` as well), has crossed by TXQ_CORE's first edges
instead of starting its crossing there; the rest of the read side is on the TXQ_CORE clock.

* ``txq_host_idle`` (registered): no TVALID (or TVALID held under the ingress stop, which
  takes nothing), ``en`` set (out of the datapath reset), the host
  FIFO empty as its write side sees it (every beat taken by the core side) and no tail pulse in
  flight. So TXQ_HOST never closes on beats the core side has not read; the core side's wake
  term (TXQ_HOST open) covers the synchronizer delay of the last beat.
* ``txq_core_idle`` (registered): the host FIFO shows no beat; the writer has no frame in
  progress (a host that pauses inside a frame keeps the unit open), no line, page link, chain
  return, take or drop event pending; the free list has its spare or nothing to load and no head
  load; the queue manager has no reload running or queued; both contexts hold no frame (walked
  or parked), no line in the prefetch FIFO or in flight, no page return and no return to a
  queue; no grant, underrun drop, link-failure end, start or return pulse or register access arrives, no interrupt event, statistics record or pending underrun record, no tail
  pulse; the registered maximum length has settled; all of it for 3 cycles in a row
  (``CORE_QUIET``: the flag input is 1 in the third of them), so that the registers that follow
  others (occupancy and room flags, free count, cut-through admission compare, the pages of
  a frame of the maximum length and the TX space register) have settled.
  The state kept while the clock stops is then a fixed point. Frames
  queued for a grant do not keep the unit open: ``txq_q_nonempty`` and ``txq_q_head_len`` are
  registers and hold; a grant comes only from an open selector, and TSEL open keeps TXQ_CORE
  open (wake table).
* Why 3 quiet cycles cover every stage. A register that follows others is at most the third of a
  chain whose first register loads at the edge that ends the last cycle that is not quiet (cycle L);
  every event that starts a chain is itself a term of the quiet condition. The chains: a page return
  (pending in a read context), a chain return or a spare refill (free list not idle) loads the list
  count or the never-used count at the end of L, the free count at the end of L + 1 and the
  cut-through admission compare (``ct_room_q``) and the TX space register at the end of L + 2; a
  take (pending in the writer's event block for two cycles), a return or a drop loads the occupancy
  at the end of L and the room flags and the TX space register at the end of L + 1; a register write
  of a queue limit (a register access) loads the limit at the end of L and the room flags, the
  owned-pages compare and the TX space register at the end of L + 1; a change of the maximum length
  loads the registered length at the end of L (its settling is a term of the quiet condition), the
  pages of a maximum-length frame at the end of L + 1 and the TX space register at the end of L + 2.
  The rule for the count: every stage has loaded by the edge that ends the cycle in which the flag
  input is first 1 (the edges after it, while the flag is seen and the hold runs, are not counted
  on). The quiet cycles are L + 1 to L + 3, the flag input is 1 in L + 3 and ``txq_core_idle`` reads
  1 in L + 4 (with a hold of 0 the gate has its last edge at the end of L + 4); the last load of a
  chain is at the end of L + 2. Two quiet cycles would meet the rule exactly; the third is margin,
  and a fourth would cover no further stage. This is by reading the logic only; no test measures the
  count.
* Run masks: ``s_axis_tx_tready`` with ``pwr_run_txq_host``; ``txq_X_valid`` (to the merge,
  another gate), ``txq_X_requeue`` (to tsel, another gate; tsel is open while the context is
  busy), ``txq_irq_ev`` (to pwr, ungated) and ``txq_rb_ack`` with ``pwr_run_txq_core``.
  ``txq_X_busy``, ``txq_q_nonempty`` and ``txq_q_head_len`` are levels and need none.
* Ingress stop (quiesce): ``stop = pwr_q_stop_ingress && !mid``, both registers, so TREADY
  falls only at a frame boundary (a frame being sent is taken to its TLAST, its tail discard
  included) and ``txq_ingress_stopped`` is ``stop``. It is formed from registers rather than
  registered itself, so that it reads 1 also when the stop arrives while TXQ_HOST is closed at
  a boundary. A stopped host with TVALID high is idle (nothing can be taken) and does not
  wake TXQ_HOST (the power unit masks its TVALID wake with ``txq_ingress_stopped``); in DRAIN
  the sequencer still denies on a new frame's TVALID, from its own host-side register.
* Crossings: the host FIFO and the tail pulse synchronizer have their write side on TXQ_HOST
  and their read side on TXQ_CORE; a closed side only delays the other side's view of its
  pointer or toggle (``wr_full`` stays high, ``rd_empty`` stays set), which is safe in both
  directions.

Timing and checks
-----------------

``make synth CFG=sensor`` (slow corner before placement, commit ``3cbc70b``, with the returns
of frames not started): worst ``clk_core`` path ending in this unit +915.6 ps
(``tsel_pre_class`` into the express context's line index); the gateway was not synthesized
on that RTL, and the later TX queue commits (the writer and top splits, the host TX space
status, the short cut-through frame, the cut-through wake path) are not in the run; the later
runs of both configurations are in "Synthesis and layout", "Results".
Longest logic paths by construction: the writer's line octet count (a
14-bit add of the beat's octets, then the 14-bit compare with ``TXQ_CT_THRESH``); the writer's
pop decision (FIFO head fields, the compare against the remaining length budget, page
admission) feeding the host FIFO read enable; the context's first request in the take cycle
(tsel's class register, the head multiplexer, the line and credit compares) through the
arbiter and the address multiplexer into the buffer input register; and the word output of
each context, the prefetch FIFO head or the bypass (the SRAM output register) through a word
multiplexer without an output register (the merge registers it). The packet-buffer SRAM is
driven only from the buffer input register. The descriptor events are made from the write
register; paths from the pop decision into the free list and the occupancy counters are cut
by registers, and the writer's request does not depend on the contexts' requests. The outputs
to tsel (``txq_q_nonempty``, ``txq_q_head_len``, ``txq_X_busy``) are registers, and so is
``txq_tx_space`` (the synchronizer's second flop, fed by the core-side register). The TX
space compare is one 17-bit add and two 17-bit compares per class, from registers into a
register. Verilator ``-Wall`` and slang lint, and Yosys elaboration with ``check -assert``,
were run on both shipped configurations (``make lint``, ``make elab``); the unit alone
(``vg_txq``, RTL of commit 225e692, before the later TX queue commits) was linted the same way
(Verilator ``-Wall`` and slang) with all four
combinations of ``HOST_DW`` and ``TX_BUF_BYTES`` (with 8, 4, 2 and 3 classes), and slang stops
on other values; the Yosys elaboration of the two combinations that are not shipped was not
run. File lengths: ``vg_txq.v`` 595 lines (ports, declarations and instance
connections), ``vg_txq_rdctx.v`` 652, ``vg_txq_wr.v`` 578, every other file of the unit less;
each module header has
at most 20 lines. The unit is
exercised through the top level by the TX-path and loopback tests (``dv/tests/txpath``,
``dv/tests/top``), ``BPL`` 4 by ``dw64_loopback_10g``; no registered test runs ``BPL`` 1, no
test yet checks ``txq_tx_space`` or the presenting rule, and the unit has no unit test of its
own.

Differences from the unit-to-unit interfaces page
-------------------------------------------------

* ``txq_X_busy`` also stays high while a context walks the rest of a frame after an underrun
  (it makes no buffer reads then), so that no new grant arrives before the frame's pages are
  returned, and while a context waits for a granted queue's head to be reloaded.
* ``s_axis_tx_tready`` is also low during the datapath reset and in its first cycle after;
  after a datapath reset released in the middle of a host frame, the beats up to and including
  the next TLAST are accepted and discarded (``VG_STQ_TAIL``). With ``BPL`` 1 (128-bit host
  bus, 4096-octet buffer) it also falls while the host sends faster than the spaced writer
  takes beats (more than 25 Gb/s for longer than the host FIFO absorbs).
* ``txq_q_nonempty`` counts frames not yet granted: a queue whose head is being reloaded after
  a grant still shows non-empty when it holds another frame.
* ``txq_X_len`` is all ones on the words of a cut-through frame read while it is still open;
  later words of the same frame carry the final length.
