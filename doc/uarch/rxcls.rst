RX classifier and buffer ``vg_rxcls``
=====================================

Folder ``rtl/rxcls`` (file list ``rtl/rxcls/rxcls.f``). The unit takes the RX MAC word stream,
filters each frame on its destination address, picks its class from the VLAN tag, stores it in
per-class queues in the shared single-port packet buffer and sends complete frames to the host
on the RX AXI4-Stream master, highest class first. Implementation constants are in
``rtl/include/vg_rxcls_impl.vh``.

Parameters
----------

==============  =========  ===========================================================
parameter       default    meaning (checked at elaboration)
==============  =========  ===========================================================
HOST_DW         128        host RX TDATA width: 64 or 128
NUM_CLASSES     8          classes: 2 to 8
RX_BUF_BYTES    65536      packet buffer: 65536 (2048 lines of 256 bits, eight
                           ``fakeram7_256x256``) or 4096 (256 lines of 128 bits, one
                           ``fakeram_256x128``)
HAS_25G         1          0 or 1: the line runs at 25G (sizes the command FIFOs,
                           section "FIFO sizing")
==============  =========  ===========================================================

The line width follows the buffer size, not the host width, so all four combinations of
``HOST_DW`` and ``RX_BUF_BYTES`` elaborate; ``BPL = LINE_W / HOST_DW`` (1, 2 or 4) host beats
make one line. Shipped: gateway 128 / 8 / 65536 (BPL 2), sensor port 64 / 2 / 4096 (BPL 2).

Ports
-----

Names as in the interface page (``RX MAC to classifier``, ``Host RX stream``, ``Core register
bus``).

=====================  ===  ==========  =======================================================
port                   dir  width       meaning
=====================  ===  ==========  =======================================================
**clocks and resets**
clk_core               in   1           RXCLS_CORE gated core clock (``clk_rxcls_core``)
dp_rst_core_n          in   1           datapath reset, core: buffer, queues, power state
rst_core_n             in   1           register reset, core: configuration (kept through soft
                                        reset)
clk_host               in   1           RXCLS_HOST gated host clock (``clk_rxcls_host``)
dp_rst_host_n          in   1           datapath reset, host: read side of the egress FIFOs
**power**                               section "Power"
pwr_run_rxcls_core     in   1           ``clk_core``: the RXCLS_CORE clock has an edge at the
                                        end of this cycle
pwr_run_rxcls_host     in   1           ``clk_host``: the same for RXCLS_HOST
rxcls_core_idle        out  1           registered on the RXCLS_CORE clock
rxcls_host_idle        out  1           registered on the RXCLS_HOST clock
pwr_q_stop_egress      in   1           ``clk_core``: start no new host RX frame
rxc_egress_stopped     out  1           ``clk_core``: no host RX frame is being read out of the
                                        buffer
**RX MAC stream**                       ``clk_core``, no back-pressure
rxm_valid              in   1
rxm_data               in   64
rxm_nbytes             in   4
rxm_sof                in   1
rxm_eof                in   1
rxm_pmac               in   1           selects the write context
rxm_status             in   16          with eof
rxm_len                in   14          with eof; not used (see deviations)
rxm_ts                 in   80          with eof
**psfp results**                        ``clk_core``, registered in psfp, per context (index 0
                                        express, 1 preemptable); psfp page, "Classifier
                                        interface"
psf_hdr_drop           in   2           start discard
psf_hdr_ipv_valid      in   2           start result has an IPV
psf_hdr_ipv            in   6           IPV, 3 bits per context
psf_eof_drop           in   2           end discard
psf_eof_yellow         in   2           passed yellow: DEI set towards the host
**host RX stream**                      AXI4-Stream master, ``clk_host``
m_axis_rx_tvalid       out  1
m_axis_rx_tready       in   1
m_axis_rx_tdata        out  HOST_DW
m_axis_rx_tkeep        out  HOST_DW/8   all ones except the last beat
m_axis_rx_tlast        out  1
m_axis_rx_tdest        out  3           class, stable through the frame
m_axis_rx_tuser        out  96          status [15:0], timestamp [95:16]; valid on the last beat
                                        (held through the frame)
**register bus**                        ``clk_core``
rb_req_rxcls           in   1
rb_wr                  in   1
rb_addr                in   12
rb_wdata               in   32
rb_lock                in   1
rxc_rb_ack             out  1           two cycles after the request
rxc_rb_rdata           out  32
rxc_rb_err             out  1
**interrupt event**
rxc_irq_ev             out  1           [0] RX_DROP: a frame was tail-dropped (one-cycle pulse)
**flow control**                        ``clk_core``
rxc_fc_xoff            out  NC          registered level per class (section "Flow-control
                                        levels")
**statistics events**                   ``clk_core``, interface page "Statistics events"
rxc_st_valid           out  1           one record per cycle at most
rxc_st_len             out  14          stored octets (ACCEPT), else octets seen so far
rxc_st_class           out  3           class of the frame (0 for FILTER)
rxc_st_flags           out  16          ``VG_STC_*``
rxc_st_vec             out  8           zero
=====================  ===  ==========  =======================================================

Buffer organisation
-------------------

==========================  ====================  ====================
figure                      gateway (64 KB)       sensor port (4 KB)
==========================  ====================  ====================
line                        256 bits, 32 octets   128 bits, 16 octets
lines                       2048                  256
core words per line (LPW)   4                     2
page                        8 lines, 256 octets   8 lines, 128 octets
pages                       256                   32
==========================  ====================  ====================

A frame starts on a page boundary. Line 0 of its first page is the frame's header line; data
lines follow from line 1 on and continue on line 0 of each following page. The header line is
written when the frame ends and holds the host status in bits [15:0] and the timestamp in
[95:16] (the ``m_axis_rx_tuser`` value), and in bit 96 the psfp DEI mark; the rest is zero. A frame of ``L`` octets takes
``ceil(L / line octets) + 1`` lines. A 64-octet frame takes one page (3 of 8 lines on the
gateway, 5 of 8 on the sensor port), so the gateway holds at most 256 frames.

Control tables (next to the buffer; indexed by page):

* ``next_page[p]``: next page of the same frame. Two ``vg_ram_1r1w`` copies in
  ``vg_rxcls_pgmgr`` (flops at 256 x 8 and 32 x 5 bits each), written together by their one
  write port: the chain link of the write context that takes a page (one context has a word in
  a cycle, so at most one take, and one link, per cycle). One copy is read by the free list
  (the link of its head), the other by the egress page walk; both reads are registered and
  address pages that no context owns, so a read never meets a write of its entry in its cycle.
  No entry has a reset value: the pages of the reset free list link to ``p + 1`` by a flag (see
  the free list below), and a free page's entry is read only inside a chain that a frame wrote.
* ``next_frame[p]`` (``p`` a frame's first page): first page of the next frame of the same
  class queue. A ``vg_ram_1r1w`` (one write at a link, one read at a pop; flops at 256 x 8 and
  32 x 5 bits).
* ``frame_len[p]``: stored octets of the frame whose first page is ``p`` (with FCS). A
  ``vg_ram_1r1w`` (one write at a link, one read at a pop; flops at 256 x 14 and 32 x 14 bits).
* Per class queue registers (head, tail, frame count) and per class fill counters: registers,
  since every count is read in parallel (egress priority encoder, admission compare).

Free list: a queue of page chains with a count: the head chain (its head page and its last
page) and a FIFO of returned chains (first and last page each, ``vg_sync_fifo`` of ``pages``
entries: each chain in it holds a page and the head chain at least one, so it never fills).
After reset the head chain is every page in order (``0 .. pages - 1``) and a flag stands for
its links (page ``p`` is followed by ``p + 1``) until the head leaves its last page. A whole
chain of pages (a dropped frame, or a frame the egress has read) returns in one cycle: it is
pushed into the FIFO, and no ``next_page`` entry is written. One page leaves per cycle: within
the head chain ``head <= next_page[head]``, the word that the free-list copy read at the head
in the cycle before (the read address is the next cycle's head, so the link of every new head
is there one edge later); at the head chain's last page the next chain leaves the FIFO and its
first page is the head. With one page left a pop and a return in the same cycle make the
returned chain the list (the chain goes to the head, not into the FIFO). Pages leave in the
order of a list linked through the chains' last pages (reset list, then the chains in return
order).

Class queues: per class a head (first page of the oldest frame), a tail (first page of the
newest frame) and a frame count. A frame is linked at its end (store-and-forward):
``next_frame[tail] <= first`` or, on an empty queue, ``head <= first``. A pop runs over two
cycles, since the tables have a registered read: in the request cycle ``next_frame`` and
``frame_len`` are read at the head of the class; in the next cycle the pop takes effect
(``head <= next_frame[head]``, count less one) and the head and length go to the egress. A
link and the pop of the same class in that cycle are combined. A link behind the tail in the
request cycle, on a queue of one frame, writes the very entry being read, and the RAM returns
the old word for it: the linked page is forwarded into the pop. A frame's ``frame_len`` entry
is written at its link, before the frame can be a head, and a frame being linked is never the
head of a pop in progress (the queue holds at least the frame being popped).

Fill and limits: ``RXC_FILL[c]`` counts the pages charged to class ``c``: pages of its queued
frames and of its frames being received. Each write context also holds one spare page taken
from the free list ahead of need; spare pages are in neither ``RXC_FREE`` nor any fill, so an
idle unit reads ``RXC_FREE`` = pages - 2 and a single context can fill pages - 1.

Ingress pipeline and classification
-----------------------------------

Six registers ahead of ``s0`` (``p1``..``p6``, ``VG_RXC_PSFP_STAGES``) delay the RX MAC word
stream, so that the stream filtering and policing unit's decisions on the undelayed stream are
ready when the classifier needs them (psfp page, "Classifier interface"). Stage ``s0`` registers
every word from ``p6``. A per-context word counter marks word 0 (octets 0..7: DA and two SA
octets) and word 1 (octets 8..15: Ethertype at octets 12..13, TCI at 14..15).

========  =================================================================================
stage     work (in the cycle that holds the word in the stage register)
========  =================================================================================
s0        16 parallel 48-bit compares of the DA against the valid unicast entries; two
          partial CRC-32 values over DA octets 0..2 (initial value all ones) and 3..5
          (initial value zero); broadcast and multicast bits; Ethertype compare with 0x8100
          and 0x88A8, PCP
s1        OR of the unicast hits; hash bin = low 8 bits of NOT(partial A XOR partial B),
          the value ``zlib.crc32`` gives for the six DA octets; PCP to class map or
          ``DEFAULT_CLASS``, clamp to ``NC-1``
s2        hash bit lookup (256 to 1 multiplexer); accept decision and match kind; word 1:
          the psfp start result of the word's context (``psf_hdr_*``): with an IPV the
          class is ``RXC_PCP_MAP[ipv]`` clamped to ``NC-1``, and the start discard flag
(result)  written into the context's result registers at the end of s2
========  =================================================================================

The CRC is linear: the state after 48 bits from the initial value ``I`` is ``A I + B d``, so
the two halves are computed separately (each an XOR tree over 24 data bits) and combined one
stage later.

A delay line of three registers after ``s0`` (``d1``..``d3``) feeds the words to the write
contexts; an ``eof`` word takes the psfp end result of its context (``psf_eof_drop``,
``psf_eof_yellow``) as it moves from ``d2`` into ``d3``. A word reaches its context ten cycles
after it was on ``rxm_*`` (six of them for psfp) and the filter
result of word 0 and the class of word 1 are in the result registers when those words reach
the context, at any word cadence. A context latches the filter result at its start of frame
and the class at its first line write; a following frame overwrites the result registers only
after the last word of the previous frame has passed the delay line.

Address filter (register map, rxcls window): accept when broadcast and ``BCAST_EN``; unicast and
a valid table hit; multicast (not broadcast) and its hash bin set or ``MCAST_ALL``; or
``PROMISC``. Match kind into status [9:8], in this order of precedence: broadcast (code 2), unicast
table hit (0), multicast, by hash or ``MCAST_ALL`` (1), else promiscuous (3).
VLAN bit (status [6]) is set for a tagged frame. The other status bits pass unchanged.

Write contexts
--------------

Two contexts, express (``rxm_pmac`` = 0) and preemptable (1); words of the two may interleave.
Each context packs its words into a line register (``LPW`` words per line) and, when a line is
complete or at ``eof``, pushes one command into its four-entry command FIFO:

==========  ======================================================================
command     action when served
==========  ======================================================================
LINE        write a data line
EOF         write the last data line (first grant), then the header line and link the
            frame onto its class queue with its stored length (second grant)
RET         return the frame's page chain (first, last, count, class) to the free list
==========  ======================================================================

At most one command per context per cycle: an ``eof`` pushes EOF for a frame that is kept, or
RET for a frame that is dropped and holds pages. The command FIFO keeps the ordering: a page is
returned only after every write queued before the return has been made, so a returned page is
never written by its old frame after another frame has taken it.

Command FIFO bound
~~~~~~~~~~~~~~~~~~

The RX MAC stream has no back-pressure, so a command push cannot wait; the FIFO depth is
chosen so that a push never finds its FIFO full. Count the grants owed to the commands in both
FIFOs: one for LINE and RET, two for EOF (one after its first grant). The arbiter serves one
grant in every cycle that starts with a command in either FIFO, and every grant is served in
its cycle (the free-list return and the queue link never stall).

* A context pushes at most one command per word, and a LINE needs ``LPW`` (2 or 4) words of
  its frame.
* A frame of ``W`` words causes at most ``W`` grants: ``ceil(W / LPW)`` line commands, one more
  grant for its EOF, and one RET that its ``sof`` word may push for the open frame it ends.
  An EOF belongs to a kept frame, which has at least 8 words: shorter frames are runts (status
  ``RUNT``) and are always dropped. A dropped frame pushes RET in place of its last line, and
  only when it holds pages, which takes a line and one more word.
* Over the first ``k`` words of a frame the grants are at most ``k``; over its last ``m`` words
  at most ``m + 1`` (the EOF's second grant). So over any run of cycles a context pushes at most
  one grant more than it receives words.

With at most one RX MAC word per cycle, take a cycle ``s`` that starts with no command owed
and a later cycle ``t``, with commands owed in every cycle between: the words of cycles ``s``
to ``t - 1`` push at most ``(t - s) + 2`` grants, and ``t - s - 1`` of them are served, so at
most three grants, hence at most three commands, are owed at the start of any cycle. Bound:
the two command FIFOs hold at most 3 commands together, below the 4 entries of each on the
gateway (``VG_GW_RXC_CMD_DEPTH``; the sensor port's 10G bound is 2, below its 3 entries, section
"FIFO sizing"). The bound holds at any word cadence, for any interleaving of
express and preemptable words and for any page availability (a failed take turns a LINE or EOF
into RET and discards the rest of the frame). The checker ``dv/sva/vg_rxcls_sva.sv`` asserts
it on every cycle and covers the fill levels two and three.

Page use: the first line of a frame and each line that starts a new page take the context's
spare page. The take is allowed when the spare is valid and the class is below its limit,
``fill[c] + (express context takes a page of class c in this cycle) < RXC_LIMIT[c]`` (the
express context decides first, so no loop joins the two). The chain link
``next_page[current] <= spare`` is written in the same cycle (only one context can take in a
cycle: a take needs a word of that context). The page manager refills an empty
or taken spare from the free list, one pop per cycle, express first.

Admission rule (progressive): a frame is admitted page by page. When a page cannot be taken
(class at its limit, or no spare page because the buffer is full) the whole frame is
tail-dropped: its pages return by RET, the rest of its words are discarded, its statistics
record has TAIL_DROP (statistics ``RXB`` n = 32 + c) and ``rxc_irq_ev[0]`` pulses. A frame linked to its queue is always complete: a frame
is never cut, and pages of a dropped frame are returned only after its own queued writes. The
alternative, a start-of-frame decision for the worst case (a maximum-length frame), would need
the 9728-octet jabber limit in free pages (39 gateway pages, more than the whole sensor-port
buffer) and is not used. A long frame that is later dropped holds its pages until the drop and
can cause drops of other frames meanwhile.

MAC control frames: word 1 also gives the flag Ethertype 0x8808 (s0), carried to the
context's result registers with the class. A frame with it is dropped at its first line (the
line that holds word 1) unless ``FWD_MAC_CTRL``: it takes no page, the rest of its words are
discarded and its statistics record has FILTER. The RX MAC has already acted on a PAUSE or PFC
frame (of either MAC); the host does not need it.

Where the count of dropped MAC control frames is now: the window counter ``RXC_CTL_DROPS`` is
gone with the per-frame counters, and the statistics unit has no counter of its own for it:
the drop is a FILTER record, so ``RX_FILTER_DROPS`` of the statistics window counts address
filter drops and MAC control drops together. While ``FWD_MAC_CTRL`` is clear, every MAC
control frame that passed the address filter was dropped here; of those with a good status,
``RX_PAUSE + RX_PFC + RX_FC_UNSUP`` of the statistics window (the RX MAC's records, both MACs)
count the good PAUSE and PFC frames and the other opcodes, and a frame with the PAUSE or PFC
opcode but another length or DA is in none of the three. MAC control frames with a bad status
are also dropped as MAC control (not as BAD_DROP) and are in the RX MAC's error counters
(``RX_CRC_ALIGN`` and the others), not separable by Ethertype. So the figure is a lower bound
from the statistics window, exact when the link partner sends only well-formed control frames.
A MAC control frame that the address filter rejects counts as a filter drop; with the reset
filter settings a PAUSE/PFC frame to 01-80-C2-00-00-01 passes only with ``MCAST_ALL``, its
hash bin or ``PROMISC``.

Reassembly discard
~~~~~~~~~~~~~~~~~~

The RX MAC passes a preemptable frame through the preemptable context as its fragments arrive
and ends a frame whose reassembly it discards with an ``eof`` word whose status has FRAG_ERR
(RX MAC page, "Reassembly discard"); a ``sof`` on a context whose frame is still open also ends
that frame. Either way the context returns every page of the frame by RET (after its queued
line writes, as for any drop), writes no more of its lines, and makes a record with DISCARD
(statistics ``RX_DISCARDS``); FRAG_ERR drops the frame whatever ``FWD_BAD`` says. An express
frame's context treats an open frame ended by a ``sof`` as a bad drop, as before.

Frame end: a frame dropped by the address filter is discarded from its first word, takes no
page and makes a FILTER record. A runt (status ``RUNT``) is always dropped, and a frame
with any of FCS_ERR, CODE_ERR, JABBER, OVERSIZE, LINK_ERR, FRAG_ERR or SFD_ERR in its status
(``VG_RXS_BAD_MASK``) is dropped unless ``FWD_BAD``; both make a BAD_DROP record and
return their pages. Stream filtering and policing (psfp page, "Classifier interface"): a frame
with the start discard is dropped at its first line like a MAC control frame (no page); a frame
with the end discard is dropped at its ``eof`` (pages returned by RET); both make a record with
``VG_STC_PSFP_DROP``. A passed yellow frame with a VLAN tag has bit 96 of its header line set
(``VG_RXC_HDR_DEI``); the egress splitter sets bit 116 (octet 14 bit 4, the TCI's DEI) of that
frame's first data line. Each dropped frame makes one record: filtered first, then stream
filter (start), then MAC control, then tail drop, then discard (FRAG_ERR), then bad, then
stream filter (end). A ``sof`` in a frame without ``eof`` ends the open frame as a bad drop. The
stored length (``frame_len``) is the sum of ``rxm_nbytes`` of the frame's words.

SRAM arbitration
----------------

One access per core cycle; the RAM inputs (``ce``, ``we``, address, write data) are
registered, the RAM output is registered (``OREG`` = 1).

1. Command grant: one context command per cycle, the two contexts served round robin. LINE and
   both EOF grants are RAM writes; RET uses the free-list return port only.
2. Egress read: a line read in every cycle without a RAM write, when the egress has a read
   ready.

Rates (gateway at 25G): ingress at most one line write every four cycles plus one header write
per frame, about 3 writes in the 10.5 cycles of a 64-octet frame slot. Egress at the full host
rate needs one line read per 3.125 cycles (32 Gb/s over 256-bit lines) plus one header read
per frame. Sum for back-to-back 64-octet frames: 3/10.5 + 3/6.25 = 0.77 of the cycles. Sensor
port at 10G: 5/26 + 5/12.5 = 0.6. Back-to-back runts (one data line and one RET each) can fill
the command slots; the egress reads then wait and the buffer fills, with no loss of admitted
frames.

Egress
------

==========  ==============================================================================
stage       work
==========  ==============================================================================
e0          parallel priority encoder over classes with a non-empty queue (highest first);
            runs when the next-frame register is empty and e1 and e2 hold nothing
e1          pop request for the selected class: ``frame_len`` and ``next_frame`` are read at
            its head page
e2          the pop takes effect; fill the next-frame register (class, first page, length)
fetch       read the header line, then ``ceil(L / line octets)`` data lines; the page walk
            reads ``next_page`` of the current page when the line index wraps (the egress copy
            is read at the current page in every cycle and answers one cycle later; the
            current page has been held for a page of lines by then); after the
            last read the frame's chain returns to the free list (pending register, one
            return per cycle, RET commands first) and the next-frame register is taken in
            the same cycle, so frames follow without a gap
RAM         arbitration cycle, RAM input register, RAM, output register: data three cycles
            after the arbitration cycle, with a tag (header, last line, last-line octets,
            class) in a matching shift register
line FIFO   six lines (``vg_sync_fifo``); a read is issued only while issued-and-not-popped
            lines are below six
split       a header line pushes class and TUSER into the frame FIFO; a data line is split
            into ``BPL`` beats (fewer on the last line), one beat per core cycle, into the
            beat FIFO
==========  ==============================================================================

Core to host: two ``vg_async_fifo``: beats (TDATA, TKEEP, TLAST; 16 entries on the gateway,
8 on the sensor port) and frame information (TDEST, TUSER; 8 and 4 entries, section "FIFO
sizing"). A frame's information is pushed before its first beat.
In ``clk_host``: ``m_axis_rx_tvalid`` = beat FIFO and frame FIFO both not empty; TDATA, TKEEP
and TLAST come from the beat FIFO output register, TDEST and TUSER from the frame FIFO output
register, stable for the whole frame. A transfer pops a beat; the last beat also pops the
frame information. ``m_axis_rx_tready`` low only holds words in the FIFOs and then the buffer.

Throughput: the splitter makes one beat per core cycle (50 Gb/s at 128 bits) and spends one
cycle on each header, 5 core cycles (12.8 ns) for a 64-octet frame on the gateway against
16 ns of host beats, and 9 (23 ns) on the sensor port against 32 ns. The beat FIFO covers the
round trip of the pointer synchronizers (section "FIFO sizing").

Flow-control levels
-------------------

``rxc_fc_xoff[c]`` is registered from the class fill registers of the page manager: set when
``fill[c] >= RXC_XOFF[c]``, cleared when ``fill[c] < RXC_XON[c]`` (set wins), else held. The
compares take one cycle after the fill register changes (16-bit compares, one stage), the
level is on the port a cycle later. Thresholds are in pages (page size in ``RXC_PAGE_INFO``);
the fill counts a frame's pages from the line that takes them, so a long frame being received
raises the level before it is complete. Reset values (XOFF 0xFFFF) never set the level.

Thresholds example: the integration guide ("Flow control") works out the headroom a lossless
class needs above XOFF (the PFC round trip in line octets at the worst page use, one page per
84 line octets of 64-octet frames) and gives one lossless class per configuration: gateway,
class 6 with XOFF 44 and XON 22 pages and the other classes at ``RXC_LIMIT`` 10 (headroom 140
pages at 25G); sensor port, class 0 with XOFF 4 and XON 2 and class 1 at ``RXC_LIMIT`` 4, for
frames of at most 112 octets (one page each) and a link partner that responds within 600 ns
(headroom 22 pages). The 4 KB buffer cannot hold the round trip of a partner that takes the
reaction time of IEEE 802.3 Annex 31B.

Statistics events
-----------------

One record per frame fate: ACCEPT (class, stored length) at the queue link; FILTER at the
``sof`` of a frame the address filter rejects, and at the first line of a dropped MAC control
frame; TAIL_DROP at the failed page take; DISCARD and BAD_DROP at the drop; PSFP_DROP at the
first line (psfp start discard) or at the ``eof`` (psfp end discard). The contexts give
at most one record per cycle (only the context that takes this cycle's word acts); a ``sof``
that ends an open frame and is itself filtered gives one record with both flags (class of the
ended frame). Link records (ACCEPT) wait in a four-entry FIFO and leave in cycles without a
context record. Context records come at most once per word of the RX MAC stream and links at
most once per two cycles, one frame every eight or more words at full rate, so the FIFO drains;
the checker asserts that it never overflows.

Reset
-----

The datapath resets of the two domains, ``dp_rst_core_n`` and ``dp_rst_host_n``, are asserted
together (the top level makes both from one source, interface page "Resets": any external reset
or ``MAC_CTRL.SOFT_RST``) and each is released on its own clock. Behaviour of the host stream:

* While ``dp_rst_host_n`` is asserted ``m_axis_rx_tvalid`` is low, as AXI4-Stream asks of a
  master in reset: the read sides of the core-to-host FIFOs are reset, asynchronously.
* A frame in progress on the host stream when the reset is asserted is cut: a beat presented
  and not yet transferred is withdrawn without a transfer, and the frame's TLAST is never sent.
  The frames stored in the buffer and in the FIFOs are lost with it.
* After the reset the first beat on the stream is the first beat of a whole frame received
  after the release: the queues, the FIFOs and the splitter start empty, a context ignores
  words until a ``sof``, and a frame's information enters the frame FIFO before its first beat.
* A host that sees the datapath reset (any external reset, or the soft reset that its software
  sets) discards a frame it has received without TLAST.
* The cut frame is not counted (no statistics record).

The checker ``dv/sva/vg_rxcls_sva.sv`` asserts that TVALID is low in reset and that every
beat pushed towards the host follows its frame's information.

Power
-----

The unit is two gates (power page, "Clock gating"): RXCLS_CORE (``clk_core``: classifier,
contexts, buffer, queues, egress reads, the write side of the core-to-host FIFOs, registers,
flow-control levels) and RXCLS_HOST (``clk_host``: the read side of the core-to-host FIFOs and
the AXI4-Stream master). The top level connects the gated clocks to ``clk_core`` and
``clk_host``.

Idle rule of RXCLS_CORE: ``rxcls_core_idle`` is registered on the gated clock and is 1 when, in
the cycle before its last edge, none of these held: an RX MAC word on ``rxm_valid`` or in the
classifier stages; a frame open in a write context or a command in a command FIFO, or a context
between the two grants of an EOF; a spare page to refill while the free list has pages; a
statistics record waiting (context record, link FIFO) or a flow-control compare or level that
would still change; a RAM access in its input register; an egress frame selected, popped,
waiting, fetched, returned, in the RAM pipeline or in the line FIFO; a register request or
answer; a tail-drop interrupt pulse. Frames stored in the queues count as work unless
``pwr_q_stop_egress`` is set: under the quiesce stop the unit may close with frames held for
the host (power page, "Quiesce": a frame received while quiesced is held in the buffer).

``rxc_fc_xoff`` is a register that holds while the gate is closed; the idle rule waits until the
compares and the level have settled after the last fill change, so the held level is the level
of the held fill (a closed unit takes and frees no page).

Idle rule of RXCLS_HOST: ``rxcls_host_idle`` is registered on the gated host clock and is 1 when
both core-to-host FIFOs are empty as the read side sees them and the core side has been quiet
(egress engine idle, registered in ``clk_core``, through a ``vg_cdc_sync2``) in two host cycles
in a row. The quiet level rises at least one core cycle after the last push; two host cycles of
it give the write-pointer synchronizer at least one more edge than it needs, so an empty read
side is never a pointer still in flight, and a closed host gate never holds the last beats of a
frame. The power unit's wake of RXCLS_HOST (RXCLS_CORE busy, that is ``rxcls_core_idle`` low,
synchronized and stretched; the egress is part of that flag) is the other half of this.

Masks: ``rxc_st_valid``, ``rxc_irq_ev`` and ``rxc_rb_ack`` (to the statistics unit and the
always-on pwr) are ANDed with ``pwr_run_rxcls_core``; ``m_axis_rx_tvalid`` with
``pwr_run_rxcls_host``, and the host transfer uses the masked TVALID. The host gate closes only
after an idle cycle with both FIFOs empty, so the mask never takes back an asserted TVALID
(AXI4-Stream). The RX MAC words have no ready: the power page keeps RXCLS_CORE open whenever
RXMAC is open.

Egress stop: while ``pwr_q_stop_egress`` the priority encoder selects no new frame; a frame
already selected is read out to its end. ``rxc_egress_stopped`` is 1 while no egress frame is
selected, popped, waiting, fetched or in the read pipeline and none is being selected in this
cycle (combinational from registers and the stop); the beats already in the core-to-host FIFO
are delivered while RXCLS_HOST stays open, which the host idle rule above ensures.

Frames held under the stop while RXCLS_CORE is closed go out when the gate reopens: the unit
cannot raise its own wake while its clock is stopped, so the power unit's wake table has a term
for the stop falling (resume: RXCLS_CORE runs for a few cycles after ``pwr_q_stop_egress``
falls, long enough for its registered idle flag to fall when frames are held; power page,
"Clock gating").

FIFO sizing
-----------

Per configuration, from ``vg_cfg_gateway.vh`` and ``vg_cfg_sensor.vh`` (the command FIFOs by
``HAS_25G``, the core-to-host FIFOs by ``HOST_DW``). Budget (design figures from the RTL, not
measured by a make target):

* Command FIFOs: the section "Command FIFO bound" gives at most three commands owed at 25G,
  where the RX MAC gives one word per cycle. At 10G the rate adapter gives at most one word in
  any two cycles and two in any five (the 10G cadence), so over a run of ``L`` cycles the
  commands owed are at most ``W + C - (L - 1)`` with ``W`` words and ``C`` contexts: 2 for
  ``L`` = 1 and 3, less for longer runs. Each FIFO has no full handling (a push into a full
  FIFO would be lost), so its depth is the bound plus one: 4 on the gateway
  (``VG_GW_RXC_CMD_DEPTH``), 3 on the sensor port (``VG_SP_RXC_CMD_DEPTH``). The checker's bound
  (three) is the 25G bound in both configurations.
* Beat FIFO: the host reads one beat per host cycle only while the round trip of the pointer
  crossing is inside the FIFO: a push is seen by the read side ``SYNC_STAGES + 1`` = 3 host
  edges later, a pop by the write side about three core edges later (2 synchronizer flops and
  the level register), and the splitter decides on the registered level: about 3 host + 4 core
  cycles, 28 ns, 7 host cycles. 8 entries cover it; the host then reads at 100% of its cycles,
  above the line rate (25 of 32 Gb/s on the gateway, 10 of 16 Gb/s on the sensor port). Gateway
  16 entries (``VG_GW_RXC_BEAT_FIFO_AW`` 4): the second half absorbs the egress's own gaps (one
  header cycle per frame, RAM reads that yield to context writes, up to three in 10.5 cycles)
  without a host bubble. Sensor port 8 entries (``VG_SP_RXC_BEAT_FIFO_AW`` 3): at 10G the host
  needs 62.5% of its cycles, so a bubble costs no line rate.
* Frame information FIFO: it holds a frame from its header push until its last beat is taken,
  so it needs the frames that fit in the beat FIFO plus one being pushed plus those whose pop
  is still crossing: with the shortest stored frame (64 octets: 4 beats at 128 bits, 8 at 64
  bits) ``16/4 + 1 + 2 = 7`` on the gateway (8 entries, ``VG_GW_RXC_INFO_FIFO_AW`` 3) and
  ``8/8 + 1 + 1 = 3`` on the sensor port (4 entries, ``VG_SP_RXC_INFO_FIFO_AW`` 2).

The line FIFO (six lines, ``VG_RXC_LF_DEPTH``) is the same in both configurations: it covers the
RAM latency (3) plus the reads in flight, per line, which does not depend on the configuration.
The tables stay behind the RAM wrappers (``vg_ram_sp`` buffer, ``vg_ram_1r1w`` queue tables);
the FIFOs are flop arrays of the common cells.

Latencies
---------

Core cycles unless stated. These are design figures from the pipeline structure; no make
target measures them yet.

* ``rxm_*`` word to its context: 10 (4 before psfp; the six added registers are the whole RX
  path's added latency).
* ``eof`` to queue link: 10 (delay) + 1 (command FIFO) + 2 grants, more while the other context
  or earlier commands hold the port.
* Link to egress selection e0: 1; e0 to first header read arbitration: 4 (when the fetch is
  idle).
* Arbitration to line FIFO: 4; line FIFO to beat FIFO: 1.
* Beat FIFO push to ``m_axis_rx_tvalid``: ``SYNC_STAGES + 1`` to ``+ 2`` host edges.
* Sum for an idle unit, eof word to first TVALID: about 23 core cycles plus 3 to 4 host
  cycles.

Register window (0x9000)
------------------------

As in the register map. Access takes two cycles: the request is registered, the read
multiplexer and the write decode work in the second cycle, ack at its end. The unicast table
and the hash bins are register arrays, not RAMs: the classifier compares all 16 unicast
entries in parallel and reads any of the 256 hash bits in every cycle. ``RXC_CTRL``,
``RXC_PCP_MAP``, ``RXC_LIMIT[c]``, ``RXC_XOFF[c]``, ``RXC_XON[c]``, the unicast table and the
hash bins are reset by
``rst_core_n`` and keep their values through a soft reset. The per-frame drop counters of
earlier releases (``RXC_DROPS[c]``, ``RXC_FILTERED``, ``RXC_BAD_DROPS``, ``RXC_DISCARDS``,
``RXC_CTL_DROPS``) are gone: the statistics unit counts the same fates from the records
(statistics page, ``RX_FILTER_DROPS``, ``RX_BAD_DROPS``, ``RX_DISCARDS`` and the per-class
tail drops), and their offsets answer with error. ``RXC_PCP_MAP``, ``RXC_LIMIT[c]``, ``RXC_XOFF[c]`` and ``RXC_XON[c]`` fail with error
while ``rb_lock``.
``RXC_FILL[c]``, ``RXC_FREE``, ``RXC_FC_STATUS`` and ``RXC_PAGE_INFO`` are read-only (writes ignored). Offsets not
listed, and per-class registers at ``c >= NC``, answer with error. Reset of ``RXC_LIMIT[c]``:
all pages. ``RXC_PAGE_INFO``: page octets 256 / 128, pages 256 / 32.

Configuration changes apply to the next frame start seen by the classifier; changing
``RXC_LIMIT`` below a class's fill only stops further pages.

Module split
------------

=====================  ======================================================================
module                 function
=====================  ======================================================================
vg_rxcls               unit top: parameter checks, SRAM arbitration, idle flag, wiring
vg_rxcls_buf           packet buffer: RAM wrapper with registered inputs and output
vg_rxcls_cls           s0, classification stages, delay line, result registers per context
vg_rxcls_wctx          one write context: line packing, page take, command FIFO
vg_rxcls_pgmgr         next_page table, free list, spare pages, class fill
vg_rxcls_qmgr          class queues, next_frame and frame_len RAMs, link and two-cycle pop
vg_rxcls_egr           egress selection, fetch, read tags, line FIFO, splitter, async FIFOs,
                       host stream
vg_rxcls_regs          register window
vg_rxcls_ev            flow-control levels, statistics records and the link-record FIFO
=====================  ======================================================================

Timing notes
------------

Synthesis of an earlier tree (gateway, ``make synth`` of the tree before the per-frame
counters left, slow corner, before placement; the report's paths were listed again with OpenSTA
on that netlist): every rxcls path with less than +200 ps of slack at 390.625 MHz ended in the
window's drop counters (worst -90.2 ps, class fill to ``RXC_DROPS``), which are gone. The worst
path that stays is the page take, +324.2 ps (delay-line valid, line complete, class fill
compare of the express then the preemptable context, free-list pop, class fill update); the
sensor-port synthesis of an older tree gives +397.6 ps for rxcls, again into the counters. So
no rxcls path of those netlists that remains is below +150 ps. The logic added since (idle
flags, egress stop, run masks) is registered and shallow; the later runs of both configurations
(the gateway's of commit fc59d1b on the present rxcls RTL) are in "Synthesis and layout",
"Results". The other long paths named before (the 256-to-1 ``next_page``
multiplexers, now the read multiplexers of the two table copies ahead of their read registers, the RAM wrappers' flop arrays, the 48-bit unicast compares in s0) were above
+324 ps there. The CRC is split over two stages, the hash lookup has its own stage, and the
RAM inputs and output are registered.

Status
------

Verilator ``--lint-only -Wall`` and slang with the parameters of both shipped configurations,
and Yosys (``read_slang``, ``proc``, ``check -assert``, no latch) on the unit, pass. The unit runs
in the top-level RX-path tests of ``dv/tests/rxpath`` and the loopback tests of
``dv/tests/top``; the latency figures above are design figures, not measured by a make target.
``dv/sva/vg_rxcls_sva.sv`` and ``dv/sva/rxcls_bind.sv`` are compiled and bound in every
top-level, TX-path and RX-path build (``dv/tests/top/top_common.mk``); its cover points for two
and three queued commands were not hit in the runs read. The flow-control levels, the MAC
control drop, the reassembly discard and the statistics records run in the flow-control and
preemption tests (``dv/tests/fc``, ``dv/tests/preempt``). Not run: formal proofs, coverage.

Deviations and limits
---------------------

* ``rxm_len`` is not used: it counts octets before truncation; the stored length is counted
  from ``rxm_nbytes``.
* ``m_axis_rx_tuser`` and ``m_axis_rx_tdest`` are driven on every beat of a frame (constant);
  the interface requires them only on the last beat.
* Strict priority is decided one frame ahead: a higher-class frame waits behind the frames
  already in the core-to-host FIFOs (up to 8 on the gateway, 4 on the sensor port) and the one
  selected next.
* ``rxc_irq_ev[0]`` is one pulse per cycle with a tail drop: tail drops of both contexts in the
  same cycle give one pulse (both records are made).
* The command FIFOs have no full handling of their own: the bound of "Command FIFO bound" keeps
  them from filling. The line FIFO is protected by the read reservation count (reads are issued
  only while fewer than six lines are outstanding).
* The datapath reset cuts a frame on the host stream without TLAST (section "Reset").
