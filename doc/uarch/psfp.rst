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
the start and end decisions, classifier interface, meter arithmetic, power of the unit top,
statistics.* The stream gates are specified below.

Stream gates (``vg_psfp_gates``)
--------------------------------

References: IEEE 802.1Q, the clauses on stream gates and their state machines in "Per-stream
filtering and policing" (stream gate instance table, stream gate control list, the
closed-due-to-invalid-RX and closed-due-to-octets-exceeded states). Modules
``vg_psfp_gates`` (query, charge, closed states, power terms), ``vg_psfp_gates_eng`` (lists,
prefetch, config change) and ``vg_psfp_gates_regs`` (sub-window), file list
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
that cycle is the switch to the new list), the interval tag (8 bits, incremented at every
entry change) and the octets charged in the current interval (28 bits, saturating).

Entry change. Every cycle, for every gate in parallel, the registered time ``time_q`` is
compared with the start of the prefetched entry (``ge_q``, registered: the compare has a
stage of its own); a prefetched entry is armed one edge after it is written, so its compare
is never stale. When it is armed and ``ge_q`` is set, the entry becomes current at the next
edge: the gate state, IPV and octet limit change two edges after the time bus reaches the
start (time register, compare register). A prefetched entry that starts a cycle also sets the
current cycle start; one that is the switch to the new list makes the operational copies take
the administrative values (list length, base time, cycle time, extension), swaps the banks and
ends ConfigPending.

Prefetch (one sequencer for all gates, round-robin over the gates with a request; one job at a
time). After every entry change, and whenever a change becomes known (below), the gate asks
for its next entry. The job, four cycles, one add or compare per cycle:

* P0: RAM read of entry ``i + 1`` of the operational bank (when ``i + 1`` is below the list
  length); ``cand = start(i) + interval(i)``; ``sA = S + OCT`` (cycle start plus cycle time,
  ``vg_gcl_next``).
* P1: the read word is captured; ``lim = sA + OCTE`` (``vg_gcl_next``).
* P2: next cycle start ``Sn = CCT`` when a change is pending with ConfigChangeTime valid and
  ``CCT <= lim``, else ``Sn = sA`` (the standard's rule, as in the selector: a change inside
  the current cycle truncates it, one within the extension after its end extends it). The
  next entry wraps to entry 0 of the next cycle when ``i`` is the last entry, or when the end
  offset of ``i`` has reached the cycle time (the list is cut at the cycle time), or when
  ``cand >= Sn`` (truncation); then entry 0 is read from the bank of that cycle (the
  administrative bank for the switch).
* P3: the next entry is written: entry ``i + 1`` at ``cand``, or entry 0 at ``Sn``.

A start job (the first cycle of a schedule) enters at P2 with the wrap forced and ``Sn`` the
start time. The last entry of a list, and the entry in effect at the cycle time in an
extended cycle, hold until the next cycle start.

Timing of the prefetch. A job takes the sequencer for five cycles (P0 to P3 and the idle
cycle between jobs, in which a waiting register access takes the RAM port first); a start job
three. A gate's next entry is written and armed at most ``GATES`` jobs and one register access
after its entry change: ``8 x 5 + 1 + 2`` = 43 core cycles, 110 ns at 2.56 ns, on the
gateway (``2 x 5 + 1 + 2`` = 13 on the sensor port). Intervals and cycle times are therefore at least ``VG_PSFP_GCL_MIN_NS`` (256
ns; the register window refuses shorter ones), so every next entry is armed before its start.
An entry that a cycle cut or a truncation makes shorter than that may delay the start of the
entry after it by up to the prefetch time; times stay absolute, so nothing drifts (a weakness
against the standard, which has no such delay).

Config change and starts (per gate, as the selector's list config and cycle timer):

* A write of ``PSG_CTRL`` with ``CONFIG_CHANGE`` and ``GATE_ENABLE`` set, while not
  ConfigPending, sets ConfigPending and asks the shared resolver for ConfigChangeTime from the
  administrative base time and cycle time (``CCT = ADMIN_BASE`` when it is at or after ``N``,
  else the first ``ADMIN_BASE + k x ADMIN_CYCLE`` at or after ``N``; ``N`` = the time at the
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
  places entry 0 there. A time step with a change pending resolves CCT again and stops the old
  list until the new one starts.
* ``GATE_ENABLE`` written 0 stops the list and cancels a pending change; the gate shows
  ``ADMIN_STATE`` and ``ADMIN_IPV``.

Resolver sharing. The gates have one resolver (``vg_gcl_resolve``) for all of them and both
uses (ConfigChangeTime and restart), taken by the lowest gate with a request when it is idle,
117 cycles per resolution at most: resolutions are rare (a register write, a time step) and
never on a frame path, and ``N`` is taken when the resolution starts, so waiting in the queue
does not make the result late. The selector keeps its two (ConfigChangeTime in the list config
and restart in the cycle timer): one ``GCL_CTRL`` write that sets ``GATE_ENABLE`` and
``CONFIG_CHANGE`` with a valid operational list starts both in the same cycle, and a shared one
would delay the restart's start time by a resolution (117 cycles) in that case, a change of the
selector's behaviour that its tests do not cover; the selector and the gates are also in
different clock domains (``clk_core_aon`` and the classifier's gated clock), so one resolver for
both units would need a crossing. Sharing between the two units is therefore the module, not
the instance.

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
runs a cycle ahead for entries down to one core cycle) and the gates' prefetch (one next entry
per gate, one RAM for all gates, entries of at least 256 ns) are different machines for
different entry rates; sharing one would cost the selector its throughput or the gates a queue
per gate.

Stream gates, synthesis
-----------------------

``vg_psfp_gates`` is not yet instantiated by the unit top on this tree, so ``make synth`` does
not contain it. Its figures come from the OpenROAD flow's synthesis step run on the module alone
(Yosys with the slang front end, ``-noabc`` and the flow's ABC mapping, as ``make synth``) and
OpenSTA at the slow corner (WC) with a 2,560 ps clock on ``clk`` and ``clk_aon``, 30 % of the
period as input and output delay and recovery checks off; the scripts were written for this
run in the build folder and are not a make target, so these figures are not reproduced by one.
``GATE_LAT`` = 1.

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
