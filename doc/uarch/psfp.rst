Per-stream filtering and policing ``vg_psfp``
=============================================

Folder ``rtl/psfp`` (file list ``rtl/psfp/psfp.f``). The unit applies IEEE 802.1Q "Per-stream
filtering and policing" (stream filters, stream gates, flow meters) to received frames, between
the RX MAC and the RX classifier's queues, in both shipped configurations. Its stream
identification follows the IEEE 802.1CB stream identification functions (null stream
identification and source MAC and VLAN stream identification), so that frame replication and
elimination can use the same stream handles later. Implementation constants are in
``rtl/include/vg_psfp_impl.vh``; the unit-to-unit signals are on the interface page (section
"Stream filtering and policing, psfp beside the classifier").

This page is the unit's specification. Sections marked *to be written* are completed with the
RTL they describe, before it.

Parameters
----------

==================  =======  =======  ===================================================
parameter           gateway  sensor   meaning (checked at elaboration)
==================  =======  =======  ===================================================
PSFP_SID_ENTRIES    32       8        stream identification entries, compared in parallel
PSFP_FILTERS        32       8        stream filters
PSFP_GATES          8        2        stream gates, each with its own gate control list
PSFP_GCL_ENTRIES    16       8        entries of each stream gate's list (admin and oper)
PSFP_METERS         16       4        flow meters (two-rate three-colour, MEF 10.3)
==================  =======  =======  ===================================================

Structure
---------

==================  ==========================================================================
module              function
==================  ==========================================================================
vg_psfp             unit top: frame contexts (express, preemptable) on the RX MAC stream, the
                    start and end decisions and their result registers, statistics events,
                    interrupt events, idle flag, register window split
vg_psfp_sid         stream identification table: every entry compared in one cycle, stream
                    handle or no match
vg_psfp_flt         stream filter table: handle (or wildcard) and priority (or wildcard) to
                    filter, its gate, maximum SDU size, meter and blocked state
vg_psfp_mtr         flow meters: buckets, refill from elapsed PTP time, colour decision
vg_psfp_regs        register window 0xC000..0xC7FF (identification, filters, meters)
vg_psfp_gates       stream gates: per gate its lists (through the shared list modules that the
                    transmission selector uses as well), gate state and IPV, octet limit,
                    closed-due-to-invalid-RX and closed-due-to-octets-exceeded states; its own
                    registers 0xC800..0xCFFF
==================  ==========================================================================

Processing order per frame (IEEE 802.1Q): stream identification, stream filter (a frame that
matches no filter passes unchanged), maximum SDU size, stream gate, flow meter. A frame
discarded at one step does not reach the next; the counters follow the same order.

Stream gate interface (inside the unit, ``vg_psfp`` to ``vg_psfp_gates``)
-------------------------------------------------------------------------

Fixed latency, no handshake; ``VG_PSFP_GATE_LAT`` (1 or 2) is the number of cycles from a query
or a charge to its answer. At most one query and one charge per cycle.

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
gq_valid            1    start decision: the frame's filter names gate ``gq_gate``
gq_gate             3    gate index (below ``PSFP_GATES``)
ga_valid            1    answer, ``VG_PSFP_GATE_LAT`` cycles after ``gq_valid``
ga_open             1    the gate's state now: 1 open. A closed-due-to-invalid-RX or
                         closed-due-to-octets-exceeded gate answers closed
ga_ipv_valid        1    the current entry's IPV is not null
ga_ipv              3    the current entry's IPV (class for the RX queue)
ga_intv             8    tag of the gate's current interval (changes at every entry change);
                         returned with the charge
gc_valid            1    end decision of a frame that passed its gate at the start and passed
                         the maximum SDU size check: charge ``gc_len`` octets
gc_gate             3    gate index
gc_intv             8    ``ga_intv`` of the frame's start answer
gc_len              14   frame length in octets (DA to FCS)
gc_ok_valid         1    answer, ``VG_PSFP_GATE_LAT`` cycles after ``gc_valid``
gc_ok               1    the octets fit the interval's octet limit (or the entry has none);
                         charged. 0: the frame is discarded, the gate's octets-exceeded state is
                         set if enabled
==================  ===  ======================================================================

A query answered closed sets the gate's closed-due-to-invalid-RX state when
GateClosedDueToInvalidRxEnable is set (the gate then answers closed until software clears it).
``vg_psfp_gates`` raises ``psf_irq_ev[1]`` when either state is set.

Ports of ``vg_psfp_gates`` (parameters ``GATES`` = ``PSFP_GATES``, ``GCL_ENTRIES`` =
``PSFP_GCL_ENTRIES``, ``GATE_LAT`` = ``VG_PSFP_GATE_LAT``, each checked at elaboration):

==================  ===  ===  ===================================================================
port                dir  w    meaning
==================  ===  ===  ===================================================================
clk                 in   1    gated core clock of RXCLS_CORE (``clk_rxcls_core``)
clk_aon             in   1    free-running core clock (``clk_core``): the time-step flag only
rst_n               in   1    register reset (``rst_core_n``): the sub-window's configuration,
                              staging and read-back registers, the roles of the two list banks
                              and the list RAM access
dp_rst_n            in   1    datapath reset (``dp_rst_core_n``): lists, status, operational
                              values, closed states, query and charge (section "Stream gates,
                              reset")
tsu_time_sec        in   48   PTP time bus (interface page, "PTP time bus")
tsu_time_ns         in   30
tsu_time_step       in   1
gq_*, ga_*          in/  --   gate query and answer, as in the table above
                    out
gc_*, gc_ok*        in/  --   octet charge and answer, as in the table above
                    out
rb_req              in   1    core register bus (interface page, "Core register bus") for the
                              sub-window 0x800..0xFFF: the unit top forwards a request of its
                              window with ``rb_addr[11]`` set
rb_wr               in   1
rb_addr             in   12   byte offset within the psfp window (bit 11 is 1)
rb_wdata            in   32
rb_lock             in   1
gt_rb_ack           out  1    one answer per request
gt_rb_rdata         out  32
gt_rb_err           out  1
gt_irq_closed       out  1    one cycle: a gate became closed (invalid RX or octets exceeded);
                              ``psf_irq_ev[1]``
gt_idle             out  1    registered idle flag (joins ``psf_idle``)
gt_wake             out  1    wake term of RXCLS_CORE (section "Stream gates, power")
==================  ===  ===  ===================================================================

Register conventions
--------------------

Every table entry (identification, filter, meter, gate list entry) is written through staging
registers and committed whole: software writes the entry's fields into the staging registers,
then the entry index into the table's write-command register; the entry changes in one cycle
and a frame decision sees either the old or the new entry, never a mixture. Reads select an
entry with the read-command register and read the copy it loads into read-back registers.
Configuration lock (``rb_lock``) as in the other windows: the table writes and enables are
lockable; state clears (blocked filter, closed gate) and counters are not.

The sections below up to "Stream gates" are the specification of the identification, filter
and meter part (``vg_psfp``, ``vg_psfp_sid``, ``vg_psfp_flt``, ``vg_psfp_mtr``,
``vg_psfp_regs``). Cycle numbers count core cycles of ``clk_core`` from the cycle ``t`` in which
the word named is on ``rxm_*``.

Ports of ``vg_psfp``
--------------------

Parameters ``SID_ENTRIES``, ``FILTERS``, ``GATES``, ``GCL_ENTRIES``, ``METERS`` (the table of
section "Parameters"; ranges checked at elaboration: 1..32 entries and filters, 1..8 gates,
1..16 meters).

=====================  ===  ===  ==================================================================
port                   dir  w    meaning
=====================  ===  ===  ==================================================================
**clocks and resets**
clk                    in   1    RXCLS_CORE gated core clock (``clk_rxcls_core``)
clk_aon                in   1    free-running core clock (``clk_core``): meter time, gate time step
dp_rst_n               in   1    datapath reset (``dp_rst_core_n``): contexts, pipelines, states,
                                 buckets
rst_n                  in   1    register reset (``rst_core_n``): tables and ``PSFP_CTRL``, the
                                 gates' configuration (kept through a soft reset)
**RX MAC stream**                ``rxm_valid``, ``rxm_data``, ``rxm_nbytes``, ``rxm_sof``,
                                 ``rxm_eof``, ``rxm_pmac``, ``rxm_status`` (inputs, as the
                                 classifier's)
**PTP time bus**                 ``tsu_time_sec`` 48, ``tsu_time_ns`` 30, ``tsu_time_step`` (inputs)
**classifier**                   ``psf_hdr_drop`` 2, ``psf_hdr_ipv_valid`` 2, ``psf_hdr_ipv`` 6,
                                 ``psf_eof_drop`` 2, ``psf_eof_yellow`` 2 (outputs, section
                                 "Classifier interface")
**register bus**                 ``rb_req_psfp``, ``rb_wr``, ``rb_addr`` 12, ``rb_wdata`` 32,
                                 ``rb_lock`` (inputs); ``psf_rb_ack``, ``psf_rb_rdata`` 32,
                                 ``psf_rb_err`` (outputs): two cycles after the request for
                                 0x000..0x7FF, as ``vg_psfp_gates`` answers for 0x800..0xFFF
**events**
psf_st_valid           out  1    statistics record (section "Statistics events")
psf_st_filter          out  5    filter index
psf_st_flags           out  8    ``VG_STP_*``
psf_irq_ev             out  2    [0] PSFP_FLT_BLOCKED, [1] PSFP_GATE_CLOSED (one-cycle pulses)
**power**
pwr_run_rxcls_core     in   1    the gated clock has an edge at the end of this cycle (masks)
psf_idle               out  1    registered idle flag (section "Power")
psf_gate_wake          out  1    wake term of RXCLS_CORE (``gt_wake``)
=====================  ===  ===  ==================================================================

Register map (window 0xC000, offsets 0x000..0x7FF)
---------------------------------------------------

Offsets are within the window; ``vg_psfp_regs`` answers them, ``vg_psfp_gates`` answers
0x800..0xFFF. Access types and ``L`` (lockable: PSLVERR on write while ``CFG_LOCK.LOCK``) as in
the register map's rules. Every offset not listed answers with error (PSLVERR, reads zero).
``S``, ``F`` and ``M`` are ``PSFP_SID_ENTRIES``, ``PSFP_FILTERS`` and ``PSFP_METERS``; an index at
or above the table size written to a command register answers with error and changes nothing.

============  ===============  ====  ==  =====  ================================================
offset        name             type  L   reset  fields
============  ===============  ====  ==  =====  ================================================
0x000         PSFP_CTRL        RW    L   0      [0] EN: the unit identifies streams; 0: every
                                                frame passes unchanged, no statistics event, no
                                                meter or gate changes. [3:1] DEF_PRIO: priority
                                                of an untagged frame (filter priority match)
0x004         PSFP_INFO        RO        cfg    [7:0] S, [15:8] F, [23:16] M, [31:24]
                                                ``PSFP_GATES``
0x008         PSFP_FLT_BLOCK   W1C       0      bit f: filter f is blocked
                                                (StreamBlockedDueToOversizeFrame); a write of 1
                                                clears it. Bits at or above F read 0
0x00C         PSFP_MTR_RED     W1C       0      bit m: meter m is in the MarkAllFramesRed state;
                                                a write of 1 clears it
0x100         SID_STG0         RW        0      address octets 0..3 (octet 0, the first on the
                                                line, in [7:0])
0x104         SID_STG1         RW        0      [15:0] address octets 4..5; [16] TYPE: 0 null
                                                stream identification (destination address),
                                                1 source MAC and VLAN identification (source
                                                address); [18:17] TAG: 1 tagged, 2 priority,
                                                3 all, 0 matches no frame; [31] VALID
0x108         SID_STG2         RW        0      [11:0] VID; [31:16] HANDLE (stream handle)
0x10C         SID_WR           W     L   \-     write the index i: entry i := staging (one
                                                cycle, atomic); reads 0
0x110         SID_RD           W         \-     write the index i: SID_RB0..2 := entry i;
                                                reads 0
0x114..0x11C  SID_RB0..2       RO        0      entry copy, layout of SID_STG0..2
0x200         FLT_STG0         RW        0      [15:0] HANDLE; [16] ANY_HANDLE (wildcard);
                                                [19:17] PRIO; [20] ANY_PRIO (wildcard);
                                                [31] VALID
0x204         FLT_STG1         RW        0      [13:0] MAX_SDU (octets, 0: no limit);
                                                [16] BLOCK_EN
                                                (StreamBlockedDueToOversizeFrameEnable)
0x208         FLT_STG2         RW        0      [2:0] GATE; [7] GATE_EN; [11:8] METER;
                                                [15] METER_EN
0x20C         FLT_WR           W     L   \-     write the index f: filter f := staging, and its
                                                blocked state is cleared
0x210         FLT_RD           W         \-     FLT_RB0..2 := filter f
0x214..0x21C  FLT_RB0..2       RO        0      filter copy, layout of FLT_STG0..2
0x300         MTR_STG0         RW        0      CIR: [15:0] mantissa, [20:16] shift (section
                                                "Meter arithmetic")
0x304         MTR_STG1         RW        0      EIR: same layout
0x308         MTR_STG2         RW        0      [22:0] CBS, octets
0x30C         MTR_STG3         RW        0      [22:0] EBS, octets
0x310         MTR_STG4         RW        0      [0] CF (coupling flag); [1] COLOR_AWARE;
                                                [2] DROP_YELLOW (DropOnYellow); [3] MARK_RED_EN
                                                (MarkAllFramesRedEnable)
0x314         MTR_WR           W     L   \-     write the index m: meter m := staging; its
                                                committed bucket := CBS, excess bucket := EBS,
                                                last time := now, MarkAllFramesRed cleared
0x318         MTR_RD           W         \-     MTR_RB0..6 := meter m
0x31C..0x32C  MTR_RB0..4       RO        0      meter copy, layout of MTR_STG0..4
0x330         MTR_RB5          RO        0      committed bucket at the read command, in
                                                1/256 octet (as stored, before any refill)
0x334         MTR_RB6          RO        0      excess bucket, same units
============  ===============  ====  ==  =====  ================================================

Staging registers are not lockable (they change nothing until committed); the write commands
and ``PSFP_CTRL`` are. Reserved bits of staging registers read 0. The tables, ``PSFP_CTRL`` and
the staging registers are reset by ``rst_core_n`` (kept through a soft reset); the blocked and
MarkAllFramesRed states and the buckets by the datapath reset. After a datapath reset the
buckets are empty and the last time is zero: they fill at their rates from there; a write
command starts a meter full.

Atomic commit: a write command copies the staging registers into the entry at the end of the
register access cycle; every decision stage reads each table once per frame (identification
entries in h0, filter entries and blocked states in h1, meter entries in mr, below), so a frame
sees the old or the new entry. A meter write takes two cycles: the command cycle copies the
entry, the next cycle fills the buckets from it and sets the last time. Every operation on that
meter that is in the meter pipeline (mr to m5) in either cycle writes no state and passes
(neither discarded nor yellow, no RED); the operations whose mr follows see the new entry and
the full buckets. A GATE at or above ``PSFP_GATES`` counts as no gate, a METER at or above
``PSFP_METERS`` as no meter.

Frame contexts and decision pipeline
------------------------------------

Two contexts, express (``rxm_pmac`` = 0) and preemptable (1), each with a word index, an octet
count (sum of ``rxm_nbytes``), the destination address and source address octets 0..1 of its
word 0, and the start decision's results (filter, gate, interval tag, SDU limit, meter). A
``sof`` word starts the context's frame; a ``sof`` on a context whose frame has no ``eof`` yet
abandons that frame (no end decision, no event; the classifier drops it). Word 1 (octets
8..15) gives the source address octets 2..5, the Ethertype at octets 12..13 and, when that is
0x8100 or 0x88A8 (tagged, as the classifier's VLAN flag), the TCI: PCP [15:13], DEI [12], VID
[11:0]. An untagged frame has VID 0, priority ``DEF_PRIO`` and DEI 0.

The start pipeline (one word 1 per cycle at most, shared by both contexts, in order):

=====  ======  ================================================================================
stage  cycle   work (word 1 on ``rxm_*`` in cycle ``t``)
=====  ======  ================================================================================
h0     t + 1   every identification entry compared in parallel (``vg_psfp_sid``); lowest
               matching index gives the stream handle
h1     t + 2   every filter compared in parallel (``vg_psfp_flt``); lowest matching index gives
               the filter, its fields and its blocked state; the gate query is decided
gq     t + 3   ``gq_valid`` (registered) for a frame whose filter is not blocked and has
               GATE_EN; answer in ``t + 3 + VG_PSFP_GATE_LAT``
ga     t + 3   the answer is taken into the context (gate open, IPV, interval tag); the
       + LAT   start result is formed
res    t + 9   start result in the context's result registers (``VG_PSFP_HDR_LAT`` = 9), held
               until the same context's next word 1 result lands
=====  ======  ================================================================================

Identification (IEEE 802.1CB, null stream identification and source MAC and VLAN stream
identification): entry ``i`` matches when VALID, the address (destination address for TYPE 0,
source address for TYPE 1) equals the entry's, and by TAG: 1 (tagged) the frame is tagged with a
VID other than 0 equal to the entry's VID; 2 (priority) the frame is untagged or has VID 0; 3
(all) any frame (VID ignored). TAG 0 matches no frame. Filter ``f`` matches a frame that has a
stream handle when VALID, (ANY_HANDLE or HANDLE equal to the frame's handle) and (ANY_PRIO or
PRIO equal to the frame's priority). A frame that no identification entry matches has no
handle and matches no filter; a frame that matches no filter passes unchanged.

The end pipeline (one ``eof`` per cycle at most, in order):

=====  ======  ================================================================================
stage  cycle   work (the ``eof`` word on ``rxm_*`` in cycle ``t``)
=====  ======  ================================================================================
e0     t       from ``rxm_*`` and the context: frame length ``L`` (octets DA to FCS, the
               context's count plus ``rxm_nbytes``), the status check (below), the SDU
               check; a failed SDU check with BLOCK_EN sets the filter's blocked state at the
               end of this cycle
e1     t + 1   ``gc_valid`` (registered) for a frame that passed its gate at the start and the
               SDU check; answer in ``t + 1 + VG_PSFP_GATE_LAT``
mr     t + 2   meter entry read and carried with the operation (meter pipeline, section
               "Meter arithmetic")
m0     t + 3   the charge answer decides whether the meter is used; last time read, elapsed
               time, last time written
m1     t + 4   elapsed time normalized
m2     t + 5   two 16 x 16 products (committed and excess rate)
m3     t + 6   products shifted to tokens
m4     t + 7   committed bucket: refill, green test, charge
m5     t + 8   excess bucket: refill with the coupled overflow, yellow test, charge; colour;
               MarkAllFramesRed
res    t + 9   end result in the context's result registers (``VG_PSFP_EOF_LAT`` = 9) and the
               statistics event on ``psf_st_*``
=====  ======  ================================================================================

The end decision is taken only for a frame whose start word 1 had its start decision, that
ends with a good status (no ``RUNT``, no ``FRAG_ERR`` and no bit of ``VG_RXS_BAD_MASK`` in
``rxm_status``; ``FWD_BAD`` of the classifier does not change this) and that matched a filter.
Any other frame gets the end result "pass, not yellow", no charge and no event. A good frame of
at least 64 octets has its ``eof`` at least six words after word 1, so its start results (in
the context from ``t + 4 + LAT``, ``t + 6``) are there at e0 at any word cadence.

Per filter, in the processing order of IEEE 802.1Q:

1. Blocked at the start (the filter's blocked state was set when h1 read it): discarded at
   the start (no gate query); end event MATCH, SDU_DROP.
2. SDU check: the frame's SDU length is ``L - 16`` octets untagged and ``L - 20`` tagged
   (destination and source address, FCS and the tag are not part of the service data unit);
   over a MAX_SDU other than 0 it is discarded (SDU_DROP, and with BLOCK_EN the filter becomes
   blocked and ``psf_irq_ev[0]`` pulses in ``t + 1`` when the state was clear); else SDU_PASS.
   The frame was already admitted at the start: it is discarded at its end.
3. Gate (GATE_EN): answered closed at the start: discarded at the start, GATE_DROP. Open: the
   charge of ``L`` octets with the start's interval tag; ``gc_ok`` 0: discarded at the end,
   GATE_DROP; else PASS. Without GATE_EN the frame passes (PASS), no query, no charge, no IPV.
4. Meter (METER_EN, only for PASS): the colour (section "Meter arithmetic"); red, or yellow
   with DROP_YELLOW: discarded at the end (RED); yellow otherwise: passes with DEI set on the
   way to the host.

The SDU lengths (16 and 20 octets of header and FCS) are this unit's reading of the maximum SDU
size of IEEE 802.1Q and could not be checked against the standard's text here.

Deviation: the gate query is made at the start, before the frame's length is known, so a frame
over MAX_SDU whose gate answers closed still sets that gate's closed-due-to-invalid-RX state
(when enabled), although its record says SDU_DROP and not GATE_DROP; in IEEE 802.1Q the
maximum SDU size check comes first and such a frame would not reach the gate. Taking the state
at the end decision instead would need the charge of the gate interface to carry it.

Every discarded frame is discarded whole (the host never sees a byte of it); a frame discarded
at the start is also flagged at its end (``psf_eof_drop``). ``PSFP_CTRL.EN`` is sampled at h0
only: a frame whose word 1 passes h0 while EN is 0 matches nothing and passes; a frame that
matched has its end decision whatever EN is then.

Ordering between frames: the blocked state set at e0 in cycle ``t_A`` is seen by every start
decision whose word 1 is on ``rxm_*`` in cycle ``t_A - 1`` or later. Gate queries and charges
reach the gates in the order of their word 1 and ``eof`` cycles; meter operations take effect
in ``eof`` order, each seeing the state left by the one before, also back to back in
consecutive cycles (express and preemptable frames on the same meter).

Classifier interface
--------------------

Outputs of ``vg_psfp`` to ``vg_rxcls`` (``clk_core``, registered, index 0 express, 1 preemptable
context):

==================  ===  ======================================================================
signal              w    meaning
==================  ===  ======================================================================
psf_hdr_drop        2    start result: discard the frame (filter blocked, or gate answered
                         closed)
psf_hdr_ipv_valid   2    start result: the frame passed an open gate whose current entry has
                         an IPV
psf_hdr_ipv         6    start result: that IPV (3 bits per context)
psf_eof_drop        2    end result: the frame is discarded (at the start or at the end: SDU,
                         octet limit, red, yellow with DROP_YELLOW)
psf_eof_yellow      2    end result: the frame passes yellow; DEI is set towards the host
==================  ===  ======================================================================

Timing: the start result of a frame is in its context's register from ``t1 + 9`` (``t1``: word
1 on ``rxm_*``) until ``t1' + 9`` of the context's next word 1, at least two cycles later; the
end result from ``t + 9`` (``eof`` in ``t``) until ``t' + 9`` of the context's next ``eof``, at
least one cycle later. The classifier places six more registers ahead of its ``s0``
(``VG_RXC_PSFP_STAGES`` = 6), so word 1 is in its ``s2`` stage in cycle ``t1 + 9`` and an
``eof`` word moves from ``d2`` into ``d3`` in cycle ``t + 9``: each result is read in exactly the
one cycle in which it is that frame's. The whole RX path gains those six core cycles and no
other; psfp itself adds nothing to the stream (it never stores or delays a word).

Use in the classifier:

* IPV class override: in ``s2`` of word 1 the frame's class is ``RXC_PCP_MAP[ipv]`` (clamped to
  ``NC - 1``) when ``psf_hdr_ipv_valid``, else the class from the PCP or ``DEFAULT_CLASS`` as
  before; the context takes it at its first line as before.
* Start discard: ``psf_hdr_drop`` is latched with the class; the context drops the frame at its
  first line (the line that holds word 1), like a dropped MAC control frame: no page, the rest
  of its words discarded.
* End discard: ``psf_eof_drop`` (merged into the ``eof`` word at ``d3``) drops the frame at its
  ``eof`` with the existing end-of-frame discard: its pages return by RET.
* Record: either drop makes the frame's one statistics record with the new flag
  ``VG_STC_PSFP_DROP`` (``rxc_st_flags[5]``). Order of the one flag of a dropped frame: address
  filter, stream filter at the start, MAC control, tail drop, discard (FRAG_ERR), bad, stream
  filter at the end (the last cannot meet discard or bad: such frames get no end decision; at
  the ``eof`` line it is taken before the page take, so no tail drop there).
* DEI: with ``psf_eof_yellow`` on a tagged frame (classifier VLAN flag) the context sets bit 96 of
  the frame's header line (``VG_RXC_HDR_DEI``); the egress splitter then sets bit 116 of the
  frame's first data line (octet 14 bit 4, the DEI bit of the TCI) on its way into the beat
  FIFO. The FCS is delivered as received (the RX MAC has checked it); the host sees DEI set on
  a frame whose FCS was computed with DEI clear.

With ``PSFP_CTRL.EN`` 0 (the reset value) or empty tables every result is 0 and the classifier
behaves as before, six cycles later.

Meter arithmetic (MEF 10.3 two-rate three-colour)
--------------------------------------------------

Rates: CIR and EIR are each a mantissa ``R_m`` (16 bits) and a shift ``R_s`` (5 bits), rate =
``R_m * 2^-R_s`` octets per nanosecond (1 octet/ns = 8 Gb/s). Software writes the normalized
form (``R_m`` of 2^15 or more where ``R_s`` allows): the rate resolution is then better than 2^-15
(0.003 %) of the rate from 2^-16 octet/ns (about 0.12 Mb/s) up; at lower rates ``R_m`` falls below
2^15 at ``R_s`` = 31 and the resolution is 1/``R_m`` (1 % needs ``R_m`` of 100, that is 23 kb/s).
Rates up to 65535 octets/ns can be written; 3.125 octets/ns is 25 Gb/s.

Buckets: committed ``B_c`` and excess ``B_e``, 32 bits each in units of 1/256 octet (up to CBS,
EBS of at most 2^23 - 1 octets). Time: the meter time ``T`` is a 64-bit nanosecond count on the
free-running core clock: it adds the PTP clock's advance of each cycle (``tsu_time_ns`` now minus
one cycle before, plus 10^9 when the nanoseconds wrapped) and adds 0 in a cycle with
``tsu_time_step``; so it follows the PTP time through frequency trims and never jumps with a
step. It runs while RXCLS_CORE is gated, so a meter's elapsed time includes gated periods.

Per operation (a frame of length ``L`` that passed the gate, on meter ``k`` with last time
``T_k``), in order:

1. ``D = T - T_k`` (m0; ``T_k := T`` for the next operation), limited to ``2^30 - 1`` ns (1.07 s).
2. Normalize (m1): with ``p`` the position of the leading one of ``D``, ``s = max(0, p - 15)``,
   ``d = D >> s`` (16 bits). The ``s`` low bits dropped lose less than ``2^-15`` of ``D``.
3. Products (m2): ``P_c = d * CIR_m``, ``P_e = d * EIR_m`` (16 x 16 bits, one multiplier per
   rate, the only multiplies).
4. Tokens (m3): ``A_c = P_c * 2^(s + 8 - CIR_s)`` (left or right shift; a right shift drops the
   fraction below 1/256 octet, less than one unit per operation), saturated at 2^32 - 1; ``A_e``
   likewise from ``P_e`` and ``EIR_s``.
5. Committed (m4): ``X = B_c + A_c``; ``O = max(0, X - CBS)`` (overflow), ``B_c' = min(CBS, X)``.
   Green when (colour-blind or DEI 0) and not MarkAllFramesRed and ``L <= B_c'``: ``B_c' -= L``.
6. Excess (m5): ``Y = B_e + A_e + (CF ? O : 0)``; ``B_e' = min(EBS, Y)``. Yellow when not green and
   not MarkAllFramesRed and ``L <= B_e'``: ``B_e' -= L``. Else red.
7. Red with MARK_RED_EN sets the meter's MarkAllFramesRed state (all its later frames are red
   until software clears ``PSFP_MTR_RED``); the buckets are still refilled while it is set.

CBS, EBS and ``L`` enter in the same units (octets times 256). With ``A_c`` saturated at 2^32 - 1
and CBS, EBS below 2^31 units each, a saturated refill fills both buckets as the exact sum
would. An elapsed time over 1.07 s counts as 1.07 s: exact for meters whose buckets fill from
empty within that time (CBS / CIR and EBS / EIR below 1.07 s); a slower meter idle for longer is
refilled by 1.07 s of tokens (a deviation from MEF 10.3, which has no limit). MEF 10.3's
envelope rates CIRmax and EIRmax are not provided (the IEEE 802.1Q flow meter has none).

Accuracy over 64 to 9216 octets: time is taken in whole nanoseconds of the PTP clock at each
operation and never accumulates an error (each operation's end time is the next one's start);
per operation the refill loses less than 2^-15 of the elapsed time (normalization) plus 1/256
octet (token fraction), which is below 0.01 % of a 64-octet frame; the rate is within 2^-15 of the
written rate for ``R_m`` of 2^15 or more. So a stream of frames of any length from 64 to 9216
octets is metered within 1 % of CIR and EIR for rates of 23 kb/s and up (``R_m`` of 100 or more),
and within 0.01 % for normalized rates. These are design figures from the arithmetic; the test
that measures them is the verification plan's.

Back to back: each state field is read and written in one stage: the last time in m0, the
committed bucket's loop (read, refill, test, charge) in m4, the excess bucket and
MarkAllFramesRed in m5. The next operation reaches that stage one cycle later and reads the
written value, so operations on one meter in consecutive cycles give the results of sequential
processing. The one state read ahead of its writer is MarkAllFramesRed in m4 (the green test):
m4 takes a set made by the m5 operation of the same cycle on the same meter (forwarding). A
clear of ``PSFP_MTR_RED`` in cycle ``c`` applies to operations whose m4 is after ``c``; a set and
a clear of one meter in the same cycle leave it set.

Meter state: per meter ``T_k`` (64 bits), ``B_c``, ``B_e`` (32 each) and MarkAllFramesRed, 129
bits: 2064 bits at 16 meters, 516 at 4, in flops (below 4,096 bits); configuration 108 bits per
meter in flops.

Power
-----

``vg_psfp`` runs on ``clk_rxcls_core`` with the classifier; only the meter time counter and its
input register run on the free-running ``clk_core`` (``clk_aon``). ``psf_idle`` is registered and
is 1 when, in the cycle before its last edge, none of these held: a word on ``rxm_valid``; an
operation in any start, end or meter stage; a register request or answer in flight; an
interrupt or statistics pulse; and ``gt_idle`` of the gates is 1. An open frame with no words
moving is not work (its context holds while the clock is stopped). ``psf_idle`` is ANDed with
``rxcls_core_idle`` at the top level into the RXCLS_CORE idle input of pwr. Wake: RX words wake
RXCLS_CORE with the RX MAC (power page); a register access to window 0xC wakes RXCLS_CORE;
``psf_gate_wake`` (``gt_wake`` of the gates) is a wake term of RXCLS_CORE. ``psf_st_valid``,
``psf_irq_ev`` and ``psf_rb_ack`` are ANDed with ``pwr_run_rxcls_core``.

Statistics events
-----------------

One record ``psf_st_*`` per end decision of a frame that matched a filter (good status, EN),
in cycle ``t + 9``: ``psf_st_filter`` the filter index, ``psf_st_flags`` (``VG_STP_*``): MATCH
always; SDU_DROP (blocked at the start, or over MAX_SDU) or SDU_PASS; with SDU_PASS one of
GATE_DROP and PASS; with PASS and a meter RED when the meter discarded it (red, or yellow with
DROP_YELLOW). Frames abandoned by a ``sof`` and frames with a bad status make no record. At most
one record per cycle (one ``eof`` per cycle).

Interrupt
---------

``psf_irq_ev[0]`` (cause ``PSFP_FLT_BLOCKED``, 23): one cycle in ``t + 1`` when an end decision
sets the blocked state of a filter whose state was clear; ``psf_irq_ev[1]`` is ``gt_irq_closed``
(cause 24).

Added RX latency
----------------

Six core cycles (``VG_RXC_PSFP_STAGES``): a word on ``rxm_*`` reaches its write context ten
cycles later instead of four; nothing else on the RX path changed (the DEI mark is an OR on the
splitter's line, no register). Measured by a bench of ``vg_rxcls_cls`` alone, commit 8924314
(the same ``vg_rxcls_cls`` and ``vg_rxcls_impl.vh`` as now) against
the tree before the unit, one 64-octet frame, ``eof`` on ``rxm_*`` to the context input: 4 and
10 cycles (Icarus, not a make target). No make target measures the RX latency end to end.

Timing and area
---------------

``make synth CFG=sensor`` of commit 843ef62 (this unit with the first, port-only version of
``vg_psfp_gates``; slow corner, before placement): psfp 29,722 cells, 3,982 flip-flops, 3,998
um^2, no RAM macro; its worst path +1139.9 ps at 390.625 MHz (the 64-bit meter time counter);
whole design worst ``clk_core`` slack +535.4 ps (tsu), no negative slack. The gateway
configuration was not synthesized on that RTL, and the later psfp commits (the full stream gates,
the meters' elapsed-time test, the gates' datapath reset) are not in the run; the later runs of
both configurations are in "Synthesis and layout", "Results".

Status
------

``make lint`` and ``make elab`` pass with the unit in both configurations. With the unit built
and its tables empty (reset state) these top-level tests pass: ``loopback_25g``,
``sensor_loopback_10g``, ``rx_linerate_25g`` (seed 1; ``rx_linerate_util`` 1.000),
``rx_filter``, ``rx_backpressure``, ``rx_errors``, ``pwr_gate_idle_25g``,
``sensor_pwr_gate_idle_10g``, ``apb_regs``. ``apb_regs`` follows the register map's new
causes 23 and 24 and defined windows 0xC000 and 0xD000 (its register model does not sweep
those two windows). The unit's own tests and checkers are the verification plan's. Not run
here: formal, coverage, mutants.

Stream gates (``vg_psfp_gates``)
--------------------------------

References: IEEE 802.1Q, the clauses on stream gates and their state machines in "Per-stream
filtering and policing" (stream gate instance table, stream gate control list, the
closed-due-to-invalid-RX and closed-due-to-octets-exceeded states). Modules
``vg_psfp_gates`` (query, charge, closed states, power terms), ``vg_psfp_gates_eng`` (lists,
job sequencer, config change), ``vg_psfp_gates_job`` (the list RAM and the job datapath),
``vg_psfp_gates_rsv`` (the shared resolver and its arbitration) and ``vg_psfp_gates_regs``
(sub-window), file list
``rtl/psfp/psfp_gates.f`` (for the unit's ``psfp.f``). The list operation and
the config change follow the same standard's scheduled-traffic list (ConfigChange,
ConfigChangeTime, SetCycleStartTime), exactly as the transmission selector does
(``doc/uarch/tsel.rst``, "List config state machine" and "Cycle timer"), through the shared
modules of "Shared list modules" below.

Entry. Every list entry is one 64-bit word:

========  ==========  =================================================================
bits      field       meaning
========  ==========  =================================================================
[0]       STATE       gate state of the interval: 1 open, 0 closed
[1]       IPV_VALID   the entry has an IPV (0: null, the frame keeps its priority)
[4:2]     IPV         internal priority value
[5]       OCT_VALID   the entry has an IntervalOctetMax (0: no octet limit)
[35:6]    INTERVAL    TimeInterval, ns, 256 to 999,999,999 (``VG_PSFP_GCL_MIN_NS`` = 256)
[63:36]   OCT_MAX     IntervalOctetMax, octets (28 bits)
========  ==========  =================================================================

Lists. Each gate has two physical banks of ``GCL_ENTRIES`` entries: one is the administrative
list, the other the operational list (``oper_bank[g]`` says which); at a switch the banks swap
roles as in the selector, so software rewrites the administrative list before the next
ConfigChange. All lists are one ``vg_ram_sp`` of ``2 x GATES x GCL_ENTRIES`` words of 64 bits,
word ``{g, bank, entry}``, ``OREG = 0``: on the gateway 256 words, one ``fakeram_256x64``
macro (16,384 bits); on the sensor port 32 words, 2,048 bits, flops (the wrapper's rule).

Per gate the engine keeps in flops: the current entry (state, IPV, octet limit, interval,
index, start time, end offset within the cycle), the start of the current cycle, one
prefetched next entry with its absolute start time (and whether it starts a cycle and whether
that cycle is the switch to the new list), one cycle-start entry (below: entry 0 of a list
with its start time and whether it is the switch), one second cycle-start entry (entry 0 of
the new list, which starts at ConfigChangeTime: a valid flag and the word), the interval tag
(8 bits, incremented at every entry change) and the octets charged in the current interval
(28 bits, saturating).

Entry change. Every cycle, for every gate in parallel, the registered time ``time_q`` is
compared with the start of the prefetched entry (``ge_q``, registered: the compare has a
stage of its own); a prefetched entry is armed one edge after it is written, so its compare
is never stale. When it is armed and ``ge_q`` is set, the entry becomes current at the next
edge: the gate state, IPV and octet limit change two edges after the time bus reaches the
start (time register, compare register). A prefetched entry that starts a cycle also sets the
current cycle start; one that is the switch to the new list makes the operational copies take
the administrative values (list length, base time, cycle time, extension), swaps the banks and
ends ConfigPending.

Cycle-start entry. An entry shorter than the prefetch time (below) arises only from a cut: the
entry in effect at the cycle time, or at a ConfigChangeTime, ends there, because every
TimeInterval and cycle time is at least ``VG_PSFP_GCL_MIN_NS``. It therefore always ends at a
cycle start, and the entry after it is entry 0 of the list of that cycle. The job that writes
a next entry also writes that entry 0 with its start as the gate's cycle-start entry: after an
entry ``i + 1``, entry 0 at ``Sn`` (P2 below, of the administrative bank when ``Sn`` is the
ConfigChangeTime); after a wrap to a cycle of the running list while a change is pending with
ConfigChangeTime valid, entry 0 of the administrative list at ConfigChangeTime; otherwise
none. A take makes the cycle-start entry the next entry in the same edge, armed, its compare
formed from its own start in that edge, so it becomes current at its start however short the
entry before it is. The prefetch of the new current entry then writes the next entry as
usual: the same entry 0 when the current entry ends at that cycle start (it stays armed), the
following entry of the cycle otherwise (that entry 0 then starts at least
``VG_PSFP_GCL_MIN_NS`` after the take, later than the job ends).

Second cycle-start entry. Entry 0 of the running list at ``Sn`` may itself be cut, by a
ConfigChangeTime after ``Sn`` (the change is pending and ``CCT`` is past the limit ``lim`` of
P1, so ``CCT > Sn``). The job that writes an entry ``i + 1`` with entry 0 of the running list
at ``Sn`` as the cycle-start entry, while a change is pending with ConfigChangeTime valid,
therefore also writes entry 0 of the administrative list (the word captured in P2) as the
second cycle-start entry; its start is the gate's ConfigChangeTime register and it is the
switch. A take moves the second cycle-start entry into the cycle-start entry in the same edge
(start ``CCT``, switch) as it moves the cycle-start entry into the next entry. So in the chain
entry ``i + 1`` cut at the cycle time, entry 0 of the running list cut at ConfigChangeTime,
entry 0 of the new list, each take finds its successor armed without waiting for a job; the
prefetch of each new current entry writes the same entries again (or, when it is of full
length, the following entry of its cycle, whose start is at least ``VG_PSFP_GCL_MIN_NS``
after the take). A flush (stop, restart, time step, a ConfigChangeTime resolved again)
clears both cycle-start entries.

Prefetch (one sequencer for all gates, the lowest gate with a request first; one job at a
time). After every entry change, and whenever a change becomes known (below), the gate asks
for its next entry. The job, four cycles, one add or compare per cycle:

* P0: RAM read of entry ``i + 1`` of the operational bank (when ``i + 1`` is below the list
  length); ``cand = start(i) + interval(i)``; ``sA = S + OCT`` (cycle start plus cycle time,
  ``vg_gcl_next``).
* P1: the read word is captured; RAM read of entry 0 of the administrative bank; ``lim = sA +
  OCTE`` (``vg_gcl_next``).
* P2: next cycle start ``Sn = CCT`` when a change is pending with ConfigChangeTime valid and
  ``CCT <= lim``, else ``Sn = sA`` (the standard's rule, as in the selector: a change inside
  the current cycle truncates it, one within the extension after its end extends it). The
  next entry wraps to entry 0 of the next cycle when ``i`` is the last entry, or when the end
  offset of ``i`` has reached the cycle time (the list is cut at the cycle time), or when
  ``cand >= Sn`` (truncation). Entry 0 is read from the bank of the cycle at ``Sn`` (the
  administrative bank for the switch); the entry 0 of P1 is captured.
* P3: the next entry is written: entry ``i + 1`` at ``cand``, or entry 0 at ``Sn``; and the
  cycle-start entry and the second cycle-start entry (above). A job whose gate took during it
  (a take of a cycle-start entry) writes nothing; the take asks for a new job.

A start job (the first cycle of a schedule) enters at P2 with the wrap forced and ``Sn`` the
start time. The last entry of a list, and the entry in effect at the cycle time in an
extended cycle, hold until the next cycle start.

Timing of the prefetch. A job takes the sequencer for five cycles (P0 to P3 and the idle
cycle between jobs, in which a waiting register access takes the RAM port first); a start job
three. A gate asks for a job at each entry change, at most twice within the prefetch time (a
cut entry and the cycle-start entry after it) without a pending change, so a gate's next entry
is written and armed at most ``2 x (GATES - 1) + 1`` jobs and one register access after its
entry change:
``15 x 5 + 1 + 2`` = 78 core cycles, 200 ns at 2.56 ns, on the gateway (``3 x 5 + 1 + 2`` =
18 on the sensor port). Intervals and cycle times are therefore at least
``VG_PSFP_GCL_MIN_NS`` (256 ns; the register window refuses shorter ones), so every next entry
of full length is armed before its start, and the entry after a cut entry is a cycle-start
entry, armed at the take. A gate in the chain of two cut entries (section "Second cycle-start
entry") asks three times within the prefetch time; when every lower gate does so within one
entry of a higher gate, that gate's bound is ``3 x (GATES - 1) + 1`` jobs: on the gateway
``22 x 5 + 1 + 2`` = 113 core cycles, 289 ns, above ``VG_PSFP_GCL_MIN_NS`` (a limit below), on
the sensor port ``4 x 5 + 1 + 2`` = 23. Entry changes take effect at their times (two edges
after the time bus reaches them) at every placement of a ConfigChangeTime relative to entry
ends and cycle starts, with these limits (times stay absolute, so nothing drifts):

* Two starts that the same time sample reaches (an entry shorter than the 2.56 ns time step
  between two samples) are taken on two consecutive edges: the later one takes effect one
  core cycle late.
* On the gateway, the bound of 113 core cycles exceeds a 256 ns entry (100 core cycles) only
  for gate 7, and only when at least five lower gates are in the chain of two cut entries
  while it runs such an entry: its next entry may then take effect up to 13 core cycles late.
  This follows from the count above; no test places it.
* A ConfigChangeTime resolved for a running gate discards its prefetched entry, which is
  fetched again (section "Config change and starts" below): an entry whose start falls
  within that refetch (a job, and the wait for the sequencer) takes effect late by the rest
  of it, at most the bound above.

Config change and starts (per gate, as the selector's list config and cycle timer):

* A write of ``PSG_CTRL`` with ``CONFIG_CHANGE`` and ``GATE_ENABLE`` set, while not
  ConfigPending, sets ConfigPending (also in a cycle with an entry change) and asks the shared
  resolver for ConfigChangeTime from the administrative base time and cycle time
  (``CCT = ADMIN_BASE`` when it is at or after ``N``, else the first
  ``ADMIN_BASE + k x ADMIN_CYCLE`` at or after ``N``; ``N`` = the time at the
  start of the resolution plus ``VG_PSFP_GCL_LEAD_NS``, 8,192 ns). While ConfigPending the
  administrative list and parameters are read-only (PSLVERR on a write), so no copy of them is
  kept. ConfigChangeError (``CFG_CHANGE_ERR``, sticky) is set when the base time is before the
  time of the resolution while the operational list runs.
* When CCT is known and the gate does not run: a start job places entry 0 of the
  administrative list at CCT; the gate shows its administrative state until then. When it runs:
  the prefetched entry is discarded and fetched again, so the rule above applies from the
  current entry on.
* ``GATE_ENABLE`` rising with a valid operational list and no change pending, and a time step
  (``tsu_time_step``) while the list runs with no change pending, restart it: the resolver
  gives the first cycle start of the operational base time at or after ``N`` and a start job
  places entry 0 there. A time step with a change pending (or in the cycle of the
  ``CONFIG_CHANGE`` write) resolves CCT again and stops the old list until the new one starts
  (the step stops the old list first, so it does not set ``CFG_CHANGE_ERR``).
* ``GATE_ENABLE`` written 0 stops the list and cancels a pending change; the gate shows
  ``ADMIN_STATE`` and ``ADMIN_IPV``.

Resolver sharing. The gates have one resolver (``vg_gcl_resolve``, in ``vg_psfp_gates_rsv``) for
all of them and both uses (ConfigChangeTime and restart), taken by the lowest gate with a request
when it is idle, 117 cycles per resolution at most: resolutions are rare (a register write, a time
step) and never on a frame path, and ``N`` is taken when the resolution starts, so waiting in the
queue does not make the result late. The selector keeps its two (ConfigChangeTime in the list
config and restart in the cycle timer): one ``GCL_CTRL`` write that sets ``GATE_ENABLE`` and
``CONFIG_CHANGE`` with a valid operational list starts both in the same cycle, and a shared one
would delay the restart's start time by a resolution (117 cycles) in that case, a change of the
selector's behaviour that its tests do not cover; the selector and the gates are also in different
clock domains (``clk_core_aon`` and the classifier's gated clock), so one resolver for both units
would need a crossing. Sharing between the two units is therefore the module, not the instance.

Query and charge (``VG_PSFP_GATE_LAT`` cycles, a register per cycle):

* ``gq``: the answer is the gate's state at the query: the current entry's state and IPV while
  the list runs, else ``ADMIN_STATE`` and ``ADMIN_IPV``; ``ga_open`` is that state ANDed with
  neither closed state set; ``ga_intv`` is the interval tag. A query whose gate state is closed
  sets CLOSED_INV_RX when ``INV_RX_EN`` (GateClosedDueToInvalidRxEnable) is set.
* ``gc``: when ``gc_intv`` is the current tag and the current entry has an octet limit,
  ``gc_ok = used + gc_len <= OCT_MAX``, and the octets are charged when it fits; otherwise
  ``gc_ok`` = 1 and nothing is charged (no limit, or the frame's interval has already ended:
  the limit of an interval applies to the frames that started in it and end in it). A charge
  that does not fit sets CLOSED_OCT when ``OCT_EX_EN`` (GateClosedDueToOctetsExceededEnable)
  is set.
* The closed states hold until software clears them (``PSG_STATUS``, W1C); a gate with one of
  them answers closed. ``gt_irq_closed`` pulses when either state of any gate goes from 0 to 1.
* A query and a charge of the same gate in one cycle both see the registers of that cycle.

Stream gates, reset
-------------------

The datapath reset (``dp_rst_n``) stops every list and clears the status (``PSG_STATUS``: state
in effect back to the administrative one, index, pending, CCT valid, running, operational
valid, configuration error, both closed states), the operational values (``PSG_OPER_*``), the
ConfigChangeTime (``PSG_CCT_*``), the used octets, the prefetched entries, the resolver and the
sequencer. The register reset (``rst_n``) clears the configuration (``PSG_CTRL``,
``PSG_ADMIN_*``, the staging and read-back registers) and the roles of the two physical banks
of each gate's list; the datapath reset keeps those roles, so the administrative list that
software wrote stays administrative through a soft reset, and the operational bank of the RAM
keeps its entries (``PSG_ENT_RD`` with BANK 1 reads them; the RAM has no reset). After a
datapath reset a gate with ``GATE_ENABLE`` set shows ``ADMIN_STATE`` and ``ADMIN_IPV``; a
``CONFIG_CHANGE`` starts its list again. A list access (``PSG_ENT_WR``, ``PSG_ENT_RD``) is
served while the datapath is held in reset (the sequencer is idle then); a ``CONFIG_CHANGE``
written then is not taken (the engine is in reset).

Stream gates, power
-------------------

``vg_psfp_gates`` runs on the classifier's gated core clock (``clk``) except one toggle flop on
``clk_aon`` that toggles on every ``tsu_time_step`` (a step pulse must not be missed while the
clock is closed); the gated side compares it with its own copy, so no run mask is needed.

* ``gt_idle`` (registered): no prefetch, start or resolution requested or running, no query or
  charge in its pipeline, no register access, no time step unseen and no armed entry whose
  start the time has reached.
* ``gt_wake`` (combinational, from the ungated time bus ``tsu_time_*`` and registers that hold
  while the clock is closed): an armed prefetched entry of a running or starting gate whose
  start time the time bus has reached, or a time step unseen while a gate is enabled. So
  RXCLS_CORE opens at every list entry change for a few cycles (take, prefetch), and the gate
  state is late by the wake latency of the power page only while the clock was closed: no frame
  is being decided then (a frame opens the clock through RXMAC, before its first word). pwr
  ORs ``gt_wake`` (through ``vg_psfp``, port ``psf_gate_wake``) into the wake terms of
  RXCLS_CORE.

Stream gate registers (psfp window, 0x800..0xFFF)
-------------------------------------------------

See ``doc/registers.rst``, "psfp window, stream gates". Per gate ``g`` a block of 0x80 bytes at
``0x800 + 0x80 g``; the list staging, write and read-back registers at 0xC00. List writes and
read-backs go through the one RAM port: the access is answered when the word is written or
read, at most 8 cycles after the request (one job in flight, the access, the answer).

Shared list modules
-------------------

==================  ===========================================================================
module / include    what is shared (``rtl/common``, ``rtl/include``)
==================  ===========================================================================
vg_gcl_time.vh      time functions: ``nadd`` (normalizing add of a duration), ``tge`` (time
                    compare), ``tdiff`` (saturated difference)
vg_gcl_resolve      base-time resolution without a divide (first ``base + k x cycle`` at or after
                    now plus a lead); parameter ``LEAD_NS``
vg_gcl_next         the config-change rule of the next cycle start (``S + OCT``, its limit
                    ``S + OCT + OCTE``, the choice of CCT), two registered steps and a select
==================  ===========================================================================

The transmission selector's list config, cycle timer and the stream gates use these. Not
shared: the selector's list prefetch (two bank halves, entry pairs, an eight-place queue that
runs a cycle ahead for entries down to one core cycle) and the gates' prefetch (one next and
two cycle-start entries per gate, one RAM for all gates, entries of at least 256 ns, shorter
only where a cycle start cuts them) are different machines for different entry rates; sharing
one would cost the selector its throughput or the gates a queue per gate.

Stream gates, synthesis
-----------------------

``vg_psfp_gates`` is instantiated by the unit top, so ``make synth`` contains it (those runs:
"Synthesis and layout", "Results"). The figures below, of the module's RTL at commit 63299ea,
before the gates' datapath reset of 0b66804 and the
switch mends that followed, come from the OpenROAD flow's synthesis step run on
the module alone
(Yosys with the slang front end, ``-noabc`` and the flow's ABC mapping, as ``make synth``) and
OpenSTA at the slow corner (WC) with a 2,560 ps clock on ``clk`` and ``clk_aon``, 30 % of the
period as input and output delay and recovery checks off; the scripts were written for this
run in the build folder and are not a make target, so these figures are not reproduced by one.
``GATE_LAT`` = 1. The figures are of the engine before the cycle-start entry and the split
into ``vg_psfp_gates_rsv`` and ``vg_psfp_gates_job``; that change adds 145 flip-flops per gate
and 64 shared (1,224 on the gateway, 354 on the sensor port), the compare select of each
gate's ``ge_q`` (a 2:1 multiplexer of registers before the time compare) and one RAM read per
job. The second cycle-start entry adds 65 flip-flops per gate (520 on the gateway, 130 on the
sensor port) and a 2:1 multiplexer before the cycle-start entry's word, start and switch flag.
The module alone was not synthesized again with them; ``make synth`` and ``make synth
CFG=sensor`` of the whole design with them have no psfp path among the worst
(``syn/README.rst``, "Results": psfp 139,471 cells on the gateway, 65,252 on the sensor port).

==============================  =============  =============
figure                          sensor port    gateway
==============================  =============  =============
parameters                      2 gates x 8    8 gates x 16
cells (of them SRAM macros)     33,054 (0)     56,168 (1)
flip-flops (DFF* cells)         5,252          8,380
area, um2                       4,589.5        8,230.2
list memory                     2,048 flop     16,384 in one
                                bits           fakeram_256x64
worst register to register      +1,175.6 ps    +962.1 ps
worst port path (30 % budgets)  +203.4 ps      +61.8 ps
==============================  =============  =============

The worst register path on both is the prefetch's P2 step: the job's gate select (``jg_q``)
through the ConfigChangeTime choice of ``vg_gcl_next`` and the wrap compare to the list RAM's
address. The worst port path is the wake term (time bus through the compare of every gate's
armed start to ``gt_wake``), which is combinational by design; in the unit it runs from tsu's
time register to pwr's enable register, with more of the period than the 30 % budgets here.
