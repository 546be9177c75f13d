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
rst_n               in   1    datapath reset of the unit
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

*To be written: register map of the window, frame contexts and decision pipeline, timing of
the start and end decisions, classifier interface, meter arithmetic, gate lists, power,
statistics.*
