Transmission selector ``vg_tsel``
=================================

Folder ``rtl/tsel`` (file list ``rtl/tsel/tsel.f``), implementation constants in
``rtl/include/vg_tsel_impl.vh``. The selector decides which class's head frame each read
context of txq takes next. Every cycle, for all classes in parallel, a class is eligible when
its queue is non-empty, it is not paused, its gate is open for its head frame (the operational
gate state of the IEEE 802.1Q scheduled-traffic gate control list and the guard band) and its
credit-based shaper, if it has one, allows it. The eligible classes are split by the class-to-MAC
map and a parallel priority encoder per MAC picks the highest class (class ``NC-1`` first).
References: IEEE 802.1Q, the clauses on enhancements for scheduled traffic (gate control list,
its state machines and the hold/release operations) and on the credit-based shaper algorithm;
IEEE 802.3, Clause 99 (minimum fragment).

Parameters
----------

=============  =======  ===========================================================
parameter      default  meaning (checked at elaboration)
=============  =======  ===========================================================
NUM_CLASSES    8        traffic classes, 2 to 8
GCL_ENTRIES    256      entries per gate control list bank, 8 to 256, power of two
NUM_CBS        4        credit-based shapers, 1 to 4, at most NUM_CLASSES
HAS_25G        1        25G capable (guard-band conversion at 25G)
=============  =======  ===========================================================

Ports
-----

==================================  ===  =====  ========================================================
port                                dir  width  meaning
==================================  ===  =====  ========================================================
**clocks and resets**
clk_core                            in   1      gated core clock (gate TSEL): selection, shapers,
                                                guard band, context FIFOs, register window
clk_core_aon                        in   1      free-running core clock: the gate control list
                                                (``vg_tsel_gcl``)
dp_rst_core_n                       in   1      datapath reset: grants, schedule execution, shapers
rst_core_n                          in   1      register reset: the register window and the
                                                roles of the two list banks
**power, from and to pwr**
pwr_run_tsel                        in   1      ``clk_core`` has an edge at the end of this cycle
pwr_q_stop_tx                       in   1      quiesce drain: no new grant
tsel_idle                           out  1      registered on ``clk_core`` (section "Power")
tsel_tx_wake                        out  1      ungated wake term (section "Power")
**queue state from txq**
txq_q_nonempty                      in   NC     queue holds a linked descriptor
txq_q_head_len                      in   NC*14  head frame length without FCS, all ones if unknown
txq_exp_busy                        in   1      express context busy (grant mask)
txq_pre_busy                        in   1      preemptable context busy (grant mask)
**flow control, configuration**
rxm_pause                           in   NC     class paused
pwr_tx_en                           in   1      transmit enable: no grant while low
pwr_speed_25g                       in   1      active speed (guard-band conversion)
pwr_max_len                         in   14     maximum frame length with FCS (unknown lengths)
**PTP time bus, from tsu**
tsu_time_sec                        in   48     PTP seconds
tsu_time_ns                         in   30     PTP nanoseconds
tsu_time_step                       in   1      the time was set or stepped
**merge state, from txmm**
txmm_preempt_active                 in   1      preemption active (guard band of preemptable classes)
txmm_cfg_hold                       in   1      software hold (``TXMM_CTRL.HOLD``, a level): part of
                                                the effective hold (section "Guard band")
txmm_exp_done                       in   1      express context frame finished at the merge
txmm_pre_done                       in   1      preemptable context frame finished at the merge
txmm_exp_ret                        in   1      express context return pulse (no grant decided
                                                for the context in its cycle)
txmm_pre_ret                        in   1      preemptable context return pulse
**mPacket words, txmm to txfr**
txmm_valid                          in   1      word valid
txfr_ready                          in   1      framer takes the word: sent when both are high
txmm_nbytes                         in   4      valid octets of the word
txmm_sop                            in   1      first word of an mPacket
txmm_eop                            in   1      last word of an mPacket
txmm_smd                            in   8      with sop: SFD or SMD (SMD-V, SMD-R: not class traffic)
txmm_cont                           in   1      with sop: continuation fragment
txmm_final                          in   1      with eop: last mPacket of the frame (FCS); 0: mCRC
txmm_pmac                           in   1      mPacket of the preemptable MAC
txmm_fc                             in   1      mPacket is the framer's own MAC control frame
txmm_class                          in   3      class of the word
**grants to txq**
tsel_exp_grant                      out  1      one cycle, registered, ANDed with ``pwr_run_tsel``
tsel_exp_class                      out  3      class of the grant (held between grants)
tsel_pre_grant                      out  1
tsel_pre_class                      out  3
**class map, to txq and txmm**
tsel_pmac_map                       out  NC     1: class goes to the preemptable MAC (register)
**MAC merge control, to txmm**
tsel_hold_req                       out  1      hold request (Set-And-Hold-MAC / Set-And-Release-MAC)
**interrupt events, to pwr**
tsel_irq_ev                         out  2      [0] schedule switched, [1] ConfigChangeError
**core register bus**
rb_req_tsel                         in   1
rb_wr                               in   1
rb_addr                             in   12
rb_wdata                            in   32
rb_lock                             in   1      ``TSEL_PMAC_MAP`` is lockable
tsel_rb_ack                         out  1      one cycle after the request (ANDed with
                                                ``pwr_run_tsel``)
tsel_rb_rdata                       out  32
tsel_rb_err                         out  1      undefined offset, refused write (see registers)
==================================  ===  =====  ========================================================

Modules
-------

==================  ==========================================================================
module              function
==================  ==========================================================================
vg_tsel             eligibility, grant mask, context tracking, priority encoders, grants, idle
vg_tsel_regs        register window, list access port, status multiplexer
vg_tsel_gcl         the ungated part on ``clk_core_aon``: the four list modules below, the list
                    event counters, the wake term and the gap flag (section "Power")
vg_tsel_ctxq        per read context: classes and octets of the frames granted and not finished
vg_tsel_gcl_mem     the two list banks (two ``vg_ram_sp`` halves each) and their port arbitration
vg_tsel_gcl_cfg     list-config state machine: ConfigChange, end-offset pass, ConfigChangeTime,
                    operational copies, bank swap
vg_gcl_resolve      sequential resolution of a base time in the past (no divide operator;
                    shared, ``rtl/common``, parameter ``LEAD_NS``)
vg_tsel_gcl_cyc     cycle timer: cycle start times, time compares, cycle boundary; the next
                    start rule through the shared ``vg_gcl_next``
vg_tsel_gcl_exec    list execute: entry prefetch (two entries per read), entry queue, current
                    entry, gate states, hold
vg_tsel_gb          guard band, all classes in parallel
vg_tsel_cbs         credit-based shapers: line-octet charges from the mPacket word stream,
                    reservation of the frames granted and not yet charged
==================  ==========================================================================

Time representation
-------------------

All schedule times are PTP times in seconds (48 bits) and nanoseconds (30 bits, below
10^9), as on the PTP time bus. Durations (cycle time, cycle time extension, entry intervals)
are integer nanoseconds below 10^9 (one second); the register window refuses larger values.
An addition of a duration to a time adds to the nanoseconds and subtracts 10^9 with a carry
into the seconds when the sum reaches 10^9 (two candidate sums and a select). The difference
of two times is formed as the nanosecond difference plus 0, 1 or 2 times 10^9 selected by the
difference of the seconds, saturated to 0 below and to 2^31 - 1 above. The bus is registered
once (``time_q``); every compare against it has a stage of its own.

Gate control list
-----------------

Entry. An entry holds the gate states of every class (bit c: gate of class c open), the
operation and the time interval in ns:

======  ===========================  =========================================================
value   operation                    effect when the entry starts
======  ===========================  =========================================================
0       SetGateStates                gate states
1       Set-And-Hold-MAC             gate states; hold request on (``HOLD_ADV`` ns early)
2       Set-And-Release-MAC          gate states; hold request off (``REL_ADV`` ns early)
3       (reserved)                   acts as SetGateStates
======  ===========================  =========================================================

Banks. Two physical banks of ``GCL_ENTRIES`` entries of 128 bits. Each bank is two halves,
each a ``vg_ram_sp`` of ``GCL_ENTRIES / 2`` words of 128 bits with ``OREG = 1`` (the SRAM output
has its own register stage): the even half holds entries 0, 2, 4, ..., the odd half entries 1,
3, 5, ...; entry ``i`` is word ``i / 2`` (``i`` shifted right by one) of half ``i mod 2`` (its
lowest bit). A read of both halves at one word address gives the entry pair ``2k``, ``2k + 1``
in one access: the bank word is 256 bits, and a write changes only one half, so no write mask
and no read-modify-write is needed. On the gateway each half is 128 x 128 bits, two
``fakeram7_128x64`` macros side by side (the wrapper maps a 128-word RAM of a multiple of 64 bits
so, ``doc/uarch/common.rst``): eight macros of 16.72 x 21.6 um for the two banks, about the area
of the two ``fakeram_256x128`` of a 128-bit bank word (16.72 x 84 um each); on the sensor port each
half is 4 x 128 bits, flops. One bank is the administrative list, the other the operational
list; ``oper_bank`` (``vg_tsel_gcl_cfg``) says which. At a schedule switch the banks swap roles,
so after a switch the administrative bank holds the list that was operational before it;
software rewrites the administrative list before the next ConfigChange. ``oper_bank`` is on
the register reset, like the banks' contents and the administrative registers, which a soft
reset keeps: the list that software wrote to the administrative bank stays administrative
through a soft reset (section "Reset"). Entry layout: [7:0] gate states, [9:8]
operation, [45:16] interval (ns), [77:48] end offset (ns), [109:80] start offset (ns; end
offset and start offset are written by the end-offset pass, below), other bits zero.

Software access. Through an address/data register group (``GCL_ACC_*``, register page):
``GCL_ACC_ADDR`` selects entry and bank, ``GCL_ACC_GATES`` and ``GCL_ACC_INTERVAL`` hold the
entry to write, a write of ``GCL_ACC_CMD.WRITE`` writes it to the administrative bank and
advances the entry address by one (wrapping at ``GCL_ENTRIES``). ``GCL_RD_GATES``,
``GCL_RD_INTERVAL`` and ``GCL_RD_END`` read a buffer that the window refreshes from the
addressed entry of either bank after every write of ``GCL_ACC_ADDR`` and after every list write,
so every register access answers in one cycle: the list write is posted, and one list access
takes at most ``VG_TSEL_SW_WAIT`` + 3 cycles, less than the spacing of register-bus accesses
through the APB bridge. Writes to the administrative bank are refused (PSLVERR) while
ConfigPending, and writes to the operational bank always.

Port sharing. Each bank has one port per half. Requesters, highest first: the entry prefetch
of list execute (both halves of a bank, one word address), then the register window (one entry:
one half), then the end-offset pass (one entry). Arbitration is per bank: a register access
or the pass uses its half only, but takes the bank from the prefetch for its cycle. A register
access that has waited ``VG_TSEL_SW_WAIT`` (4) cycles takes the bank from the prefetch for one
cycle. A software read of the operational bank therefore delays one prefetch read by one cycle
at most once per register access; since a read brings two entries and the executor needs at
most one per cycle for entries of at least one core cycle, the next reads make it up (section
"Schedule lateness").

List config state machine (``vg_tsel_gcl_cfg``)
-----------------------------------------------

States ``CFG_IDLE``, ``CFG_PASS`` (end-offset pass and resolution), ``CFG_PENDING``.

* A write of ``GCL_CTRL`` with ``CONFIG_CHANGE`` and ``GATE_ENABLE`` both 1, while not
  ConfigPending, sets ConfigPending and starts, in parallel, the end-offset pass and the
  resolution of ConfigChangeTime. A ConfigChange while ConfigPending, or with
  ``GATE_ENABLE`` 0, is ignored.
* End-offset pass: reads the administrative entries 0 to ``ADMIN_LIST_LEN - 1`` in order,
  accumulates the intervals and writes each entry back with its end offset (the sum of the
  intervals up to and including it) in the end-offset field and its start offset (the end
  offset of the entry before it, 0 for entry 0) in the start-offset field, four cycles per
  entry (one entry at a time, in its half of the bank). It stops
  at the first entry whose end offset reaches ``ADMIN_CYCLE_TIME``; the number of entries up
  to and including that one is the effective list length ``L'`` (the list is cut at the cycle
  time as the standard's list execution does). End and start offsets are stored saturated to
  30 bits.
  The pass also summarizes, per class c, where the administrative list closes c (for the guard
  band, section "Guard band"): ``open_all[c]`` (the gate of c is open in every entry
  ``0 .. L' - 1``), ``last_close[c]`` (the end offset of the last entry in which c is closed) and
  ``first_close[c]`` (the start offset of the first entry in which c is closed), and for the
  list ``no_hold`` (no Set-And-Hold-MAC entry), ``last_hold`` and ``first_hold`` (the start
  offsets of the last and of the first Set-And-Hold-MAC entry), taken from each entry as it is
  captured (a select per class, no extra port access). They are operational
  copies like the list length: captured per change, taken at the switch.
* Resolution (``vg_gcl_resolve``, shared with the stream gates): with ``N`` the registered time when the request was taken
  plus ``VG_TSEL_LEAD_NS`` (8192 ns, which covers the pass of 256 entries, the resolution and
  the prefetch of the new list), ConfigChangeTime = ``ADMIN_BASE`` when ``ADMIN_BASE >= N``,
  else the first ``ADMIN_BASE + k * ADMIN_CYCLE_TIME`` at or after ``N``. ConfigChangeError is
  counted, and ``tsel_irq_ev[1]`` pulses, when ``ADMIN_BASE`` is before the time of the request
  while the operational schedule is running (the standard's condition), both taken in the
  request's cycle: the count comes two cycles after the request (from the resolver's past flag,
  loaded at the request), whatever happens during the resolution. A time step, or the first
  start of a restarted schedule, within the resolution does not change it, and the resolution
  again after a time step (below) counts nothing.
* ``CCT_VALID`` is set when both are done; the cycle timer then places the switch.
* At the switch (the cycle boundary at ConfigChangeTime, below) the operational copies take the
  administrative values (list length, effective length, base time, cycle time, cycle time
  extension), ``oper_bank`` toggles, ConfigPending and ``CCT_VALID`` clear, ``OPER_VALID``
  is set and ``tsel_irq_ev[0]`` pulses. A time step (``tsu_time_step``, registered) in the
  cycle of that boundary comes first: the switch is not taken (nothing of the above changes),
  the change stays pending and is resolved again, and the cycle timer stops the old list, as for
  any step while ConfigPending (section "Cycle timer", "Starts").
* ``GATE_ENABLE`` written 0 stops the schedule (gate states = ``ADMIN_GATES``, hold request off)
  and cancels a pending change.

Resolution without a divide. ``D = N - ADMIN_BASE`` is ``Ds`` seconds and ``Dn`` ns. The
remainder ``r = (Ds * 10^9 + Dn) mod T`` (``T = ADMIN_CYCLE_TIME``) is built bit-serially:
``rs = Ds mod T`` (48 steps of ``rs = 2 rs + bit``, subtract ``T`` when ``rs >= T``), then
``a = rs * 10^9 mod T`` (30 steps over the bits of 10^9: ``a = 2a + bit * rs``, minus ``T`` or
``2T``), then ``rn = Dn mod T`` (30 steps) and ``r = (a + rn) mod T``. The result is
``N + (T - r)`` (``N`` itself when ``r = 0``).

Resolution timing. The resolution is not on a per-frame path, so it spends cycles instead of
logic depth: every state does at most one add or subtract (of up to 48 bits) and a select.
States: capture (time, base, cycle); ``N`` = time + ``VG_TSEL_LEAD_NS``; the compare
``ADMIN_BASE >= N`` and the raw differences ``N - ADMIN_BASE`` of the nanoseconds and of the
seconds; the borrow correction (``+10^9`` on the nanoseconds, ``-1`` on the seconds); 48
remainder steps (each a subtract whose borrow selects); one state that precomputes
``rs - T``, ``rs - 2T`` and the negated ``T`` and ``2T``, so that each of the 30 product steps
forms its three candidates ``2a + {0, rs} - {0, T, 2T}`` as one add each, in parallel, and
keeps the largest non-negative one; 30 remainder steps for ``rn``; ``a + rn``; its reduction
by ``T``; ``T - r``; and the normalizing add ``N + (T - r)``. The normalizing add of a
duration (``nadd`` in ``rtl/include/vg_gcl_time.vh``, shared with the cycle timer, the
next-start rule and the stream gates) forms the
sum and the sum minus 10^9 in parallel from the operands and selects by the sign of the
second. Done comes 4 cycles after the request when ``ADMIN_BASE >= N`` and 117 cycles after it
otherwise.

Cycle timer (``vg_tsel_gcl_cyc``)
---------------------------------

Registers: ``s_cur_q`` (start of the current cycle), ``s_nxt_q`` (next cycle start) with
``nxt_valid_q`` and ``nxt_cfg_q`` (the next cycle start is the switch to the new list),
``s_nxt2_q`` (the cycle start after that) with ``nxt2_valid_q`` and ``nxt2_cfg_q``, and
``s_cn_q``, the start after ConfigChangeTime: ConfigChangeTime plus the administrative cycle
time, one normalizing add registered every cycle while ``CCT_VALID`` (its inputs hold while the
change is pending). The new list's first cycle is never cut (no other change can be pending
in it), so this is always the start that follows the switch.

Next start rule (the standard's SetCycleStartTime, evaluated at a cycle start ``S`` of a list
with cycle time ``OCT`` and extension ``OCTE``): ``next = CCT`` when a change is pending
(``CCT_VALID``, and the cycle at ``S`` is not itself the first cycle of the new list) and
``CCT <= S + OCT + OCTE``; otherwise ``next = S + OCT``. A change whose ConfigChangeTime falls
inside the current cycle truncates it; one that falls within ``OCTE`` after its end extends it.
In an extended cycle the list is cut at ``OCT`` as in every cycle, and the gate states of the
entry in effect at ``OCT`` hold until ConfigChangeTime. The computation takes three cycles
(two normalizing adds and a compare, ``CTA`` steps, in the shared module ``vg_gcl_next``
that the stream gates use as well, ``doc/uarch/psfp.rst``, "Shared list modules"; the steps
and their registers are the same as before the move), so cycles must be at least
``VG_TSEL_MIN_CYCLE_NS`` (128 ns) long (the register refuses shorter ones).

Jobs: after every cycle boundary ``s_nxt2_q`` is computed from the new ``s_nxt_q`` (with the
boundary in cycle ``t``: the job starts in ``t + 1``, ends in ``t + 4`` and its result is valid
from ``t + 6``, 15.4 ns after the boundary's cycle), except at the boundary that moves the
switch into ``s_nxt_q`` (``nxt2_cfg_q``): there ``s_nxt2_q`` takes ``s_cn_q`` in the same edge,
valid at once, and no job runs. A cycle that
the change cuts short (ConfigChangeTime 1 ns or more after its start, any length below a
job's) therefore has its end, the switch, in ``s_nxt_q`` and the start after the switch in
``s_nxt2_q`` from its first cycle: two boundaries in consecutive core cycles are taken in
order. When one time sample reaches both (a cut cycle shorter than the step of the time bus,
2 or 3 ns), the second, the switch, is taken one core cycle after the first, so the new list's
first entry takes effect one core cycle late (``GCL_LATE`` does not count it). No job starts in a boundary cycle (its base is the register that the boundary moves;
the request waits a cycle). When ``CCT_VALID`` rises while the schedule runs, ``s_nxt_q`` is
recomputed from ``s_cur_q`` and then ``s_nxt2_q``; ``s_nxt2_q`` counts as stale from the rise
until that second job ends. If a boundary is crossed during the first job the job is repeated
from the new ``s_cur_q``; a boundary that finds ``s_nxt2_q`` not valid or stale leaves
``s_nxt_q`` not valid and recomputes it from the new ``s_cur_q`` (then ``s_nxt2_q``), so every
boundary is followed by a valid next start within a job. A ConfigChangeTime that becomes known
in the last cycles before a boundary is thus applied from the next cycle on. When the
recomputed ``s_nxt_q`` or ``nxt_cfg_q`` differs from the old one, list execute discards the
entries it has prefetched for the next cycle.

Starts: when ``CCT_VALID`` rises while the schedule is not running, ``s_nxt_q`` =
ConfigChangeTime with ``nxt_cfg_q``; gate states are ``ADMIN_GATES`` until then. When
``GATE_ENABLE`` is set with a valid operational list and no change pending, or on
``tsu_time_step`` while running with no change pending, the schedule restarts: the first
cycle start is resolved from the operational base time and cycle time as above (at least
``VG_TSEL_LEAD_NS`` ahead) and gate states are ``ADMIN_GATES`` until it. On
``tsu_time_step`` with a change pending, the change is resolved again from the administrative
base time and the old list stops (gate states ``ADMIN_GATES``) until the new one starts; this
holds for a step in the cycle of the switch boundary too, which then does not switch (list
config above).

Compare stage: from ``time_q`` and the start registers, registered every cycle:
``e_cur_q = time_q - s_cur_q``, ``e_nxt_q = time_q - s_nxt_q``, ``to_nxt_q = s_nxt_q - time_q``,
``to_nxt2_q = s_nxt2_q - time_q``, ``e_nxt2_q = time_q - s_nxt2_q`` (saturated differences).
In the cycle after a boundary the values against the old registers are stale, so that cycle
uses ``e_nxt_q`` as the elapsed time, ``to_nxt2_q`` as the time to the next start and
``e_nxt2_q`` as the elapsed time in the cycle after it (``e_new``, used by a second boundary in
that cycle; the select is ``sw_q``). The boundary is ``nxt_valid_q && to_nxt == 0`` (the time
has reached the next start).

Next cycle's length. When ``s_nxt2_q`` is the switch (``nxt2_cfg_q``), the length of the next
cycle, ``s_nxt2_q - s_nxt_q``, is registered as ``to_nxt2_q - to_nxt_q`` (two registered
differences of the same time sample; ``to_nxt_q`` is above zero outside a boundary and
``to_nxt2_q`` is checked not saturated): ``nlen_q``, with ``nlen_ok_q`` when neither start
register changed in the two cycles before (the compare stage is one edge behind) and both are
valid. List execute cuts the next cycle with it (section "Truncated cycles").

List execute (``vg_tsel_gcl_exec``)
-----------------------------------

Segments. Each fetched entry becomes a segment: gate states, operation, start and end offset
within its cycle, ``last`` (the entry ``L' - 1``), the entry index and a cycle tag (one bit,
toggling per cycle). The prefetch runs at most one cycle ahead of execution: it fetches the
entries of the current cycle and then those of the next one from the bank that will be
operational then (the administrative bank when ``nxt_cfg_q``), and waits when it has reached the
end of the next cycle's list. The exception is a next cycle that the switch ends
(``nlen_ok_q``): once the last of its segments to execute has arrived, or all its entries are
issued and none is in flight, the prefetch goes on with the cycle after it, the new list's
first cycle, from the administrative bank (``g_a2_q``). Its reads and segments carry the
current cycle's tag and a flag (``a2``) that tells them from the current cycle's; no read of
the current cycle is in flight then, so they share its epoch. At the boundary into the cut
cycle the flags clear: the cycle after the next becomes the next one, and the prefetch goes on
fetching it. The guard band sees such a segment as one of the next cycle, and its look-ahead
ends before it, at the next cycle's last segment (below).

Prefetch pipeline: issue (word address to both halves of the bank), RAM, output register, queue
write. A read fetches the entry pair ``2k``, ``2k + 1`` (only ``2k`` when it is the list's last
entry, ``L'`` odd); every cycle's list starts at entry 0, so reads are always pair-aligned and
the prefetch position is always even. One read per cycle, so up to two entries per cycle. Issue
needs room in the eight-place queue (``VG_TSEL_EQ_DEPTH``) for two entries beyond the queued
places and two places per read in flight (issued in the two cycles before): queued + 2 x in
flight + 2 <= 8. Each read carries its cycle tag and the epoch of that tag; discarding a tag's
entries clears them from the queue and increments its epoch, so reads in flight for it are
dropped on arrival. When every entry of the current cycle has been issued, the first pair of
the next cycle is issued in the following cycle (the move to the next cycle and its first issue
share a cycle), and at a cycle boundary the prefetch goes on issuing when it is already fetching
the new cycle; it stops for a cycle only at a flush and at a boundary it had not reached (late).

Arrival: the two entries of a read are written to the queue in one cycle, in entry order,
behind the kept places (each entry only if it is kept: not cut, below).

Truncated cycles. A config change can end a cycle before its list does. The cut is applied to
the next cycle before it starts, from its length ``nlen_q``: a segment of the next cycle whose
start offset is at or after ``nlen_q`` never executes and is dropped on arrival or from the
queue (the compares of the queued places are formed from the registered places and shifted
with them), and the segment that reaches ``nlen_q`` (end offset at or after it) is marked
``last``: it holds until the switch, and the guard band's look-ahead ends at it. At the arrival
of a read that holds it or a dropped segment, the prefetch stops fetching that cycle,
increments its epoch (its reads in flight are all beyond the cut) and moves on to the new
list's first cycle (above), so when the cut cycle starts the queue holds only its kept
segments and the new list's first pair, which is queued before the switch for any cut length.
The same holds for the current cycle when the change becomes known while it runs: a segment of
the current cycle whose start offset is at or after its length (``e + to_nxt``, registered)
is dropped on arrival or from the queue, and at the arrival of a read that holds the segment
that ends at or after that length, or a dropped one, the prefetch moves on to the next cycle.

Current entry. ``cur`` holds the segment in effect. Each cycle, with ``e`` the elapsed time in
the current cycle, ``q0``, ``q1`` and ``q2`` the first three queue places, and a segment "over"
when it is not ``last`` and ``e`` has reached its end offset:

* boundary: the current cycle ends (also truncating it); ``cur`` takes the first queued
  segment of the next cycle's tag (skipping segments of the old cycle that the truncation left,
  and the old cycle's last segment when it was shorter than a step of the time), the tag flips,
  and the old tag's epoch increments (not while the prefetch fetches the cycle after the next,
  whose reads carry that tag). When that segment is at place 0 or 1 and is already over
  against the elapsed time in the new cycle (``e_new``, below 3 ns at the boundary), it is
  passed over, and so is the one after it, as below. If the first segment is not queued yet
  (the prefetch is late), the previous gate states hold and the segment is taken when it
  arrives; ``GCL_LATE`` counts it;
* otherwise, when ``cur`` is over (or empty after a late boundary): ``cur`` takes ``q0`` if it is
  of the same tag; if ``q0`` is itself over and ``q1`` is of the same tag, ``cur`` takes ``q1``;
  if ``q1`` is over too and ``q2`` is of the same tag, ``cur`` takes ``q2``. The segments before
  the one taken are passed over: up to three segments leave the queue in one cycle. The time
  bus advances 2 or 3 ns per core cycle, so with entries of at least 1 ns at most three entry
  ends fall between two samples of ``e`` and ``cur`` is always the entry in effect at ``e``. An
  entry shorter than one core cycle whose whole interval falls between two samples never shows
  its gate states, and the entry after it still starts at its own start offset: times stay
  absolute, nothing drifts. A ``last`` segment holds until the boundary.
* ``GCL_LATE`` counts, once per run of late cycles, a cycle in which ``cur`` is over and the
  segment in effect is not queued: ``q0`` is not there, or ``q0`` is over and ``q1`` is not
  there, or ``q1`` is over as well and ``q2`` is not there or is over too (entries of 0 ns).

Gate states out: ``ADMIN_GATES`` while the schedule is not running, else ``cur``'s gate states.
The gate states change two edges after the time bus reaches an entry end or a cycle start
(time register, compare register), and the grant decision registers them once more.

Hold request: ``tsel_hold_req`` rises at the start of a Set-And-Hold-MAC entry and falls at the
start of a Set-And-Release-MAC entry; both are issued early by ``GCL_HOLD_ADV`` and
``GCL_REL_ADV`` ns: when the segment at the head of the queue is such an entry, the request
changes when ``e + ADV >= cur.end`` (or, when ``cur`` is ``last``, when the time to the next
start ``<= ADV``). A segment that is passed over still acts: the request follows the
operation of the segment taken if that is a hold or a release, else that of the last passed-over
segment before it that is one. A queued segment that a
truncated cycle will cut (its start at or after the next cycle start) causes no early change.
Off while the schedule is not running.

Guard band (``vg_tsel_gb``)
---------------------------

All classes in parallel, every cycle, only while the schedule runs (otherwise the guard band
passes every class):

1. Time to close. For ``cur`` and the four queued segments, the time from now to each segment's
   end: ``min(end - e, to_nxt)`` for segments of the current cycle (``to_nxt`` for a ``last``
   one), ``to_nxt + end`` for segments of the next cycle that are not ``last``; a ``last``
   segment of the next cycle or an empty place ends the look-ahead (registered stage). For
   class c the time to gate close is the end of the last segment of the unbroken run of
   segments from ``cur`` in which its gate is open (zero when its gate is closed in ``cur``),
   or later by the extension below.
   Extension past the look-ahead. A segment ``k`` of the current cycle is "open to the cycle
   end" for class c when ``open_all[c]`` or its end offset is above ``last_close[c]``: every
   entry in which c is closed ends before it ends, so none comes after it in this cycle (a
   zero-length closed entry at its end makes the test fail, which is only conservative). When
   the run of open segments from ``cur`` contains such a segment, c stays open to the end of
   the current cycle (``to_nxt``) and, the next cycle being the same list, on to its first
   close there: ``ext[c] = to_nxt + first_close[c]``, unbounded when ``open_all[c]``. A new list
   can close c earlier, so the extension is used only while no change is pending
   (ConfigPending low when the times are sampled) and the next start is valid, and it is
   bounded by ``VG_TSEL_LEAD_NS``: a ConfigChange taken at or after the sample resolves its
   ConfigChangeTime at least that far after its own request time, which is no earlier than the
   sample, and the cycle timer switches no earlier than ConfigChangeTime, so ``ext[c] =
   min(to_nxt + first_close[c], VG_TSEL_LEAD_NS)``. While a change is pending the extension is
   off and the look-ahead bound above holds alone (a frame that does not fit in it waits; the
   pending list, its place and a truncated or extended cycle are all in the look-ahead once
   the prefetch has queued them). The gate's time to close is the larger of the run's end and
   ``ext[c]`` (each is a lower bound of the real close); the compare takes the two in parallel.
   Cycle time cut or extended: only at a switch, so never while the extension is used; a cycle
   time above the list's sum holds the last entry to the cycle end, which the rule already
   assumes (the last entry's gate then decides ``last_close``).
2. Frame time. Octets on the line: ``max(len, 60) + 24`` (FCS, preamble and SFD, IPG) for a known
   head length, ``pwr_max_len + 20`` for a cut-through frame of unknown length, for every
   class (a preemptable one too: step 4 says when a hold cut counts instead). Added: the
   backlog of its context (octets of frames granted to it and not finished, from
   ``vg_tsel_ctxq``); for an express class the preemptable backlog when preemption is not
   active, or 152 octets (a minimum fragment plus a remainder that cannot be cut, mCRC and IPG)
   when it is and the preemptable context has a frame; for a preemptable class the express
   backlog (express frames go first at a frame boundary). Conversion to ns by shifts and adds,
   rounded up: octets x 82 / 256 + 1 at 25G (0.32 ns per octet), x 205 / 256 + 1 at 10G
   (0.8 ns per octet); plus ``GCL_GB_MARGIN`` ns (the selector-to-line latency and the
   pipeline delay of these stages). In parallel, one fragment time for all preemptable
   classes: the minimum fragment, 84 octets (64 with the mCRC, preamble, IPG), behind the
   preemptable class's backlog, converted the same way (``frag_need_q``).
3. Time to hold (registered after stage 1, class-independent): the time from now to the rise
   of the hold request. A queued Set-And-Hold-MAC segment starts at the end of the segment
   before it, and the request rises ``GCL_HOLD_ADV`` ns earlier; the first such segment within
   the look-ahead gives the time. Without one, a hold beyond the look-ahead is assumed at its
   end (the start of the first segment not seen), or later by an extension built as the gate's:
   when the used segments from ``cur``, none of them a queued Set-And-Hold-MAC segment (its
   hold may still be to rise), reach a segment of the current cycle that ends after
   ``last_hold`` (or any one, ``no_hold``), no hold entry follows in this cycle, and the next
   rises ``GCL_HOLD_ADV`` before the next cycle's first one: ``min(to_nxt + first_hold,
   VG_TSEL_LEAD_NS) - GCL_HOLD_ADV`` (``VG_TSEL_LEAD_NS - GCL_HOLD_ADV`` with ``no_hold``),
   under the same conditions (no change pending, next start valid) and for the same reason; the
   compare takes both times in parallel. Zero while the effective hold is high:
   ``tsel_hold_req || txmm_cfg_hold``, the hold request that the merge follows
   (``TXMM_CTRL.HOLD`` is the software hold). This time is a lower bound of the rise (a hold
   assumed at the look-ahead end may never come).
   Known hold (same stage): a hold that will rise. The first queued Set-And-Hold-MAC segment
   within the look-ahead (every segment from ``cur`` to it used) raises the request once it is
   at the head of the entry queue (the segment before it in effect) and the time has reached
   its start less ``GCL_HOLD_ADV`` (section "List execute", hold request), so the rise ``H_k``
   comes by the later of its start less ``GCL_HOLD_ADV`` (0 when that is past) and the start of
   the segment before it (0 when that is ``cur``). It does not count when a truncated cycle cuts
   the segment (a segment of the current cycle after one that does not end before the next
   cycle start; its hold never rises) or while a change is pending (ConfigPending when the
   times are sampled: a switch could cut it). From it, registered: the cut end ``H_k +
   T_frag`` (as two sums, one for each of the two times, compared separately), with ``T_frag`` the minimum fragment, 84 octets, in ns at the active speed plus
   ``GCL_GB_MARGIN`` (the merge cuts a frame on the line at its first legal word after the
   rise, so its mPacket ends within a minimum fragment and its overhead; a remainder too short
   to cut is shorter still; the margin covers the path to the line); and the release ``R_k``:
   the start of the first Set-And-Release-MAC segment after the hold segment within the
   look-ahead, less ``GCL_REL_ADV``, or, when none is seen, the look-ahead end less
   ``GCL_REL_ADV`` (a later release segment starts no earlier), 0 if negative. ``T_frag`` and
   ``T_frag`` less ``GCL_HOLD_ADV`` are precomputed from the registers (one edge behind a
   register write), so each sum is one add (and a select).
4. Compare (registered). An express class, or any class while preemption is not active:
   ``gb_ok[c] = frame_time[c] <= time_to_close[c]``. A preemptable class while
   ``txmm_preempt_active`` passes in either of two ways:

   * whole frame: ``frame_time[c] <= time_to_close[c]`` and ``frame_time[c] <= time_to_hold``
     (no hold can rise before the frame has left, so it is not cut and its whole time counts);
   * hold cut: the known hold counts, the gate's close is seen in the look-ahead (the run of
     open segments from ``cur`` ends at a used segment with the gate of c closed; that close is
     ``close[c]``), ``H_k + T_frag <= close[c]`` (the cut ends inside the window),
     ``close[c] < R_k`` (the continuation waits for a release after the close), and the
     fragment time behind the backlog (stage 2) ``<= time_to_hold`` (the frame has started and
     sent a minimum fragment when the hold rises).

   Otherwise the frame waits: a preemptable frame counts its whole length unless a hold rises
   early enough before its gate's close for the merge to cut it inside the window (the time
   to hold plus a minimum fragment and its overhead within the time to close). A list that
   closes a preemptable class's gate without a Set-And-Hold-MAC entry far enough before the
   close therefore keeps every frame of that class whole in its window; a frame that does not
   fit waits for the next window. A preemptable frame that has not started on the line when the
   hold rises waits for the release, which comes ``GCL_REL_ADV`` ns before its
   Set-And-Release-MAC entry, possibly while its gate is still closed; so no preemptable frame
   is granted while the hold is requested or too late to start before it. A preemptable frame
   on the line when the hold rises is cut by the merge; its continuation after the release is
   not a new frame start. A gate closing or a list switch while a fragment is in flight: the
   fragment finishes under the merge's rules (the selector cuts nothing); the rules above
   grant only frames that end before the close, whole or at a hold cut, and the hold cut is
   not used while a switch is pending. The time to hold is one edge older than the time to
   close at the compare; ``GCL_GB_MARGIN`` covers it.

Stages 1 and 2 run in parallel, 3 after 1, 4 after them. The extension adds to stage 1, per
class, one add (``to_nxt + first_close``) and a compare with the lead, and per segment and class
one 30-bit compare of the end offset with ``last_close`` (registered: ``ext_q``, ``sopen_q``);
stage 4 forms the run's reach with an AND-OR over the five segments and compares the frame time
with ``ext_q`` in parallel with the compare against the run's end. The hold extension adds one
add in stage 1 (``to_nxt + first_hold``), the subtract of the advance in stage 3 and a third
compare in stage 4. The known hold adds per segment two flags in stage 1 (release, current cycle) and the
registered time to the next start; in stage 3, per segment and in parallel, the two cut-end
sums, the release (end less ``GCL_REL_ADV``) and the compare of the segment's time with the
time to the next start (the truncation test), then a select chain over the five segments that
picks them (no add after the chain); per class in stage 4 the seen flag (an AND-OR over the
five segments, beside the run's reach) and five compares, all in parallel with the others (the
two cut ends and the release against the run's end, the frame time against the two times to
hold); the fragment time is one add and one conversion for all classes. The summary is 61 bits per
class and 61 hold bits per list (captured and operational copies: 1098 flops on the gateway,
366 on the sensor port). The results are not used for
``VG_TSEL_GB_SETTLE`` (six) cycles after any grant, map change, change of ``txmm_preempt_active``
or schedule start (``settle_q``), since the head lengths and backlogs they came from are then
stale (head length to result: four edges). A map change or a change of ``txmm_preempt_active``
is seen in the first cycle with the new value, and the results of that cycle were formed
before it: they are masked in that cycle as well (``fresh_chg``, a compare of registers against
the inputs), and by ``settle_q`` from the next. After a gap of the gated clock (section
"Power"), the first gated cycle is masked the same way and ``settle_q`` is set to
``VG_TSEL_GB_GAP_SETTLE`` (three) unless it holds more. ``tsel_gate_open[c]`` = operational gate
state of c and (``gb_ok[c]`` or not running) and not ``held[c]``: the gate is open for the head
frame.

Hold. The effective hold ``hold_eff = tsel_hold_req || txmm_cfg_hold`` is the guard band's hold
input (stage 3), so a software hold acts on the time to hold exactly as a Set-And-Hold-MAC entry
does once it has risen. It also masks directly, in the cycle it is seen and whether or not the
schedule runs: while ``hold_eff`` and ``txmm_preempt_active`` are high, a class mapped to the
preemptable MAC is not eligible (``held[c] = hold_eff & txmm_preempt_active & map[c]``). The merge
starts no preemptable frame in that state, so a frame granted then would only wait in its read
context. ``txmm_cfg_hold`` changes only on a register write; a preemptable frame granted in or
before the cycle of its rise is cut or held by the merge as one on the line is.

Credit-based shapers (``vg_tsel_cbs``)
--------------------------------------

``NUM_CBS`` shapers, each with ``CBS_CTRL`` (enable and class), idleSlope, sendSlope,
hiCredit and loCredit registers, and one ``CBS_LINE_OVH`` register for all of them. Credit:
signed fixed point, 24 integer bits (bits on the line) and 16 fraction bits. The credit counts
transmission time on the medium, as the standard's credit does: every octet the framer puts on
the line for a frame of the class is charged, not only its data words.

Charged events. The shapers observe the mPacket word stream from the merge to the framer (the
line order of every octet). A word is sent when ``txmm_valid && txfr_ready``; it is class
traffic, of class ``txmm_class``, unless its mPacket is the framer's own MAC control frame
(``txmm_fc``) or a verify or respond mPacket (``txmm_smd`` SMD-V or SMD-R); both fields are
defined with ``sop``, so the kind is registered at the sent ``sop`` word and kept until the
mPacket's end. ``txmm_pmac`` splits the class words by MAC for the bound checker. The sent word
is registered once (cycle ``t + 1`` for a word sent in ``t``) with its octets ``nb``, ``sop``,
``eop``, ``cont`` and ``final``. An octet counter ``acc`` holds the octets of the current
mPacket before the registered word (0 at ``sop``), and a flag ``whole`` says that the mPacket
started a frame (``sop`` with ``cont`` 0).

Charging rule, per mPacket of class c (an unfragmented frame, a first fragment or a
continuation fragment):

* every sent word: ``SEND_SLOPE`` (a word stands for 64 bits on the line, less the idleSlope
  not accrued in its cycle; below);
* at its last word (``eop``), an overhead charge of ``8 x A`` bits, with
  ``A = CBS_LINE_OVH + pad - (8 - nb)`` octets: ``CBS_LINE_OVH`` (reset 24: preamble and SFD or
  SMD-S, or the continuation's six preamble octets, SMD-C and frag_count, 8; FCS or mCRC, 4; the
  IPG, 12, the average of the deficit idle count), the padding ``pad = 60 - F`` when the mPacket
  is a whole frame (``whole`` and ``final``) of ``F = acc + nb < 60`` octets (else 0), less the
  ``8 - nb`` octets of the last word that were charged with ``SEND_SLOPE`` but are not sent.

So an mPacket of ``D`` data octets in ``n`` words is charged ``n x SEND_SLOPE + 8 x (D + pad +
CBS_LINE_OVH - 8n)`` bits; with ``SEND_SLOPE = 64 - idle`` per word this is ``8 x (D + pad +
CBS_LINE_OVH)`` bits on the line less the idleSlope of its ``n`` word cycles and of the
cycle of its overhead charge (when no word of the class is charged in it), which the rules
below do not accrue otherwise. Every preempted frame pays the overhead once per fragment (each has its
own preamble, SMD-S or SMD-C and frag_count, mCRC or FCS and IPG). ``A`` is negative only when
``CBS_LINE_OVH`` is below 7 (a partner that counts less than the octets of the last word); the
charge is then a refund. With the reset value a 64-octet frame (60 octets without FCS) is
charged 84 line octets, a 1518-octet frame 1538.

Overhead stage. In the cycle of the registered ``eop`` word (``t + 1``) ``A`` is formed, as
``CBS_LINE_OVH + 52 - acc`` when padded (the octets of the last word cancel) and
``CBS_LINE_OVH + nb - 8`` otherwise, with ``whole && final && acc + nb < 60`` selecting; the
charge ``8 x A x 2^16`` and its clamp thresholds are registered, and the charge is pending in
``t + 2``, where it is applied: alone, as ``8 x A x 2^16 - IDLE_SLOPE`` (the overhead octets are
line time of the transmission, in which the standard's credit moves at sendSlope, so the
pending cycle accrues its idleSlope as a word cycle does through ``SEND_SLOPE``), or together
with ``SEND_SLOPE`` if a word of the class is charged in that cycle (that word's
``SEND_SLOPE`` holds the cycle's idleSlope); thresholds for both are precomputed, and the sign
of the amount alone, which selects its clamp, is formed in parallel with them. A charge is
never pending for longer than that cycle, so a new ``eop`` never meets an unapplied one.

Credit rules. Every core cycle, per enabled shaper of class c, the first that applies:

* a word of class c is charged (registered) or an overhead charge is pending: ``credit -=``
  ``SEND_SLOPE`` (word), the overhead charge less ``IDLE_SLOPE`` (pending alone), or
  ``SEND_SLOPE`` plus the overhead charge (both);
* else, the gate of c closed: credit frozen;
* else, the class waits (``txq_q_nonempty[c]``, a frame of c granted and not finished, or a
  class-c word valid on the mPacket stream): ``credit += IDLE_SLOPE``;
* else, credit negative: ``credit = min(credit + IDLE_SLOPE, 0)``;
* else (nothing queued, credit positive): ``credit = 0``;

then clamped to ``[-LO_CREDIT, HI_CREDIT]``. The clamp compares run in parallel with the add,
against thresholds precomputed from the registers (for the overhead charge, from the registered
charge). A preempted frame pays only for the words it sends, since the merge sends none of it
while the express frame runs; it waits meanwhile (its record stays in the context FIFO).

Bounds rewritten. A write of ``CBS_HI_CREDIT`` or ``CBS_LO_CREDIT`` can leave the credit outside
the new ``[-LO_CREDIT, HI_CREDIT]`` (a loCredit lowered while a long frame's charge has taken
the credit below the new bound, a hiCredit lowered under a credit gathered behind interference).
Such a credit is set to the nearer bound in its next update that would change it: below
``-LO_CREDIT``, in the first cycle with a charge or with the gate open (whether or not the class
waits); above ``HI_CREDIT``, in the first cycle with a charge (with the gate open and no charge
the rules above already give ``HI_CREDIT`` while the class waits and 0 when it does not). The
accrual or charge of that cycle is not applied. With the gate closed and no charge the credit
stays frozen, out of range, until the gate opens. The compares against the bounds (registered
one cycle after the write) run in parallel with the rules, so the new bounds hold from the
second cycle after the write on.

Reservation: frames granted and not yet charged. The selector grants a frame well before its
words reach the line: a read context is free for the next grant after its last buffer read,
while the frame still waits in the context's prefetch FIFO, the merge's lane and its output
register. With the credit alone, several short frames of a shaped class were granted on one
non-negative credit before the first of them was charged, and the loCredit clamp then dropped
the excess (a class of 64-octet frames sent up to twice its idleSlope). The standard allows a
frame to start while the credit is not negative, the credit falling at sendSlope during its
transmission; the selector's decision comes earlier than the start, so each shaper keeps a
reservation ``res`` (line octets, 18 bits): the charge its class's granted frames have still to
pay. A class is allowed only when every enabled shaper of it has ``credit >= 8 x res x (1 -
idleSlope / portRate)`` bits, the net charge of the reservation: the credit falls at sendSlope
(idleSlope - portRate) over the line time of the reserved octets, so this is the credit the
class will have when the frames granted before it have been sent back to back; when other
classes' frames come between them it accrues more, so the projection is on the low side. The
factor ``(1 - idleSlope / portRate) x 2^16`` is a register per shaper formed from
``IDLE_SLOPE`` by shifts and adds (``IDLE_SLOPE / 64`` at 25G, ``IDLE_SLOPE x 10 / 256`` at 10G,
25.6 bits per core cycle, by ``pwr_speed_25g``; 0 when idleSlope is at or above the port rate),
and the net charge is one multiply of two registers (18 x 17 bits) and a compare with the
credit in its fixed point, registered (no divide). Without the factor a class with idleSlope
near the port rate and a credit near zero could not overlap the grant of its next frame with
the frame on the line, and its frames would leave gaps of the grant-to-line latency.

* Grant: in the cycle of the grant register of either context for the shaper's class,
  ``res += max(len, 60) + CBS_LINE_OVH``, with ``len`` the head length (``txq_q_head_len``) of
  the cycle before, in which the grant was decided on that head; ``len`` = ``pwr_max_len - 4``
  (the longest frame) when the head length is unknown (all ones: an open cut-through frame, or
  a head being reloaded).
* Charge: every charged word of the class (the registered word) takes 8 octets off, and the
  word that ends its mPacket also its overhead octets ``A`` (charging rule above): the gross
  octets of an mPacket, ``D + pad + CBS_LINE_OVH``. For a frame of known length that is not
  preempted, the reservation is taken off exactly as its charges land, and its last octet with
  its overhead charge.
* ``res`` does not go below zero (charges that were not reserved: each further mPacket of a
  preempted frame pays ``CBS_LINE_OVH`` octets on the credit), and saturates at all ones.
* Quiet: ``res`` is zero in the cycle after one in which the class has nothing in flight: no
  grant register of it, no record of it in either context FIFO, no word of it valid on the
  mPacket stream, none registered for a charge and no overhead charge pending. The merge
  signals a frame's done when its last word is in its output register, so a frame that has
  left the context FIFO is on the stream or in the charge stages until its last charge: the
  class is quiet only when every frame granted has been charged or will never be (returned
  to its queue, rest of a frame dropped by underrun). This removes the excess of a length
  reserved at the maximum and of such frames, and of a shaper's enable or class written with
  frames in flight.
* Unknown head length: while ``res`` is not zero, a class whose head length is unknown is not
  allowed, so an unknown length is only ever reserved with nothing else in flight: after a
  take the next head is known within four cycles (TX queue manager page), and a cut-through
  frame of a shaped class is granted on ``credit >= 0`` alone and its successor waits until it
  has been charged and the class is quiet (the grant-to-line latency is not overlapped for it;
  the credit accrues meanwhile, so its rate is kept).
* ``res_ok`` (all of this) is registered from the credit, ``res``, the factor and the
  head-length flag, one cycle behind them. The lag is safe for the frame just granted: in the cycle after its grant
  its class is in flight (the grant register, then ``txq_X_busy`` for at least one cycle) and
  masked from both contexts (section "Grant mask and context tracking"), and ``res`` includes it
  from that cycle on.

``tsel_credit_ok[c]`` is 1 when no enabled shaper of c has a negative credit (the shaper
module's ``credit_ok``, the sign of the credit) and every enabled shaper of c allows the
reservation (the shaper module's ``res_ok``).

Why a reservation and not a charge at the grant. The credit stays the line-measured credit of
the standard: it falls at sendSlope while the class's octets are on the line, ``CBS_CREDIT``
reads it, and hiCredit and loCredit bound it as the standard defines them. A charge at the grant
would move the fall of the credit to the grant by the depth of the pipeline, make the loCredit
clamp act on frames that are not yet sent, and need the line-measured correction of every
preempted or cut-through frame on the credit itself. The reservation changes only the
decision, and is corrected on the decision only.

Bounds with the reservation (reasoning, for frames of known length):

* Every frame of the class starts its first charge with ``credit >= 0``, as the standard's
  transmitAllowed asks, to within the rounding of the overhead cycles (a few cycles of
  idleSlope per reserved frame): at its grant the credit covers the net charge of ``res``; the
  charges that land before its first word are those of the frames granted before it,
  ``res`` octets in all, and the class waits all that time, so it accrues idleSlope in every
  cycle of their line time and more when other frames come between (the hiCredit clamp acts
  only on a rising credit outside the class's own transmissions).
* Lowest credit: a frame of ``L`` line bits in ``n`` words takes the credit at most ``L - n x
  idle`` below its start, so it stays at or above ``-(L - n x idle)``; the standard's lowest is
  ``-L x sendSlope / portRate``. The difference is the idleSlope of the overhead cycles,
  which the standard counts inside the transmission and the shaper accrues only after the
  overhead charge has landed (as one amount, two cycles after the last word): at most
  idleSlope x the line time of ``CBS_LINE_OVH`` octets, with the reset value 3 core cycles at
  25G and 7.5 at 10G. A loCredit of the standard's value (the largest frame's line bits x
  sendSlope / portRate) plus that amount is never reached by a frame of known length.
* Burst: the frames granted in a run after a gate reopens or after higher-priority traffic
  (credit at most hiCredit) pay at most hiCredit + idleSlope x the run's duration + its last
  frame: each one is granted only on a credit that covers the net charge of those before it.
* A preempted frame of ``k`` mPackets pays ``(k - 1) x CBS_LINE_OVH`` octets beyond its
  reservation: the frames of the class granted behind it may start with a credit that low
  below zero, until the class is quiet.
* A returned frame (pause) or one of unknown length keeps its reservation until the class is
  quiet: the class is held back for that time, never let through early.

Programming: ``IDLE_SLOPE`` is idleSlope in bits per core cycle x 2^16 (idleSlope in bit/s
divided by 390.625 MHz); each word sent stands for 64 bits, so ``SEND_SLOPE`` = (64 - idle
bits per cycle) x 2^16 at 25G, where a word leaves every cycle; at 10G a word takes 2.5 core
cycles and accrues idleSlope in the 1.5 cycles between words, so the same formula holds. In
the cycles the framer spends on preamble, FCS and IPG no word is sent and idleSlope accrues
while the class waits; the overhead charge pays for those octets. A backlogged shaped class
then uses line time at idleSlope: its data rate is ``idleSlope x D / (max(D, 60) +
CBS_LINE_OVH)`` for frames of ``D`` octets without FCS, e.g. 60 / 84 of idleSlope for 64-octet
frames and 1514 / 1538 for 1518-octet frames (hiCredit and loCredit bound the deviation over a
window, as before).

Clock gating. The charges need no ungated capture: every sent word is a TXMM edge, and the
power unit keeps TSEL running while TXMM runs (the TXMM enable is a follow term of TSEL,
``doc/uarch/pwr.rst``, "Wake terms"; it opens TSEL in the cycle after TXMM's enable rises and
keeps it open one cycle past TXMM's last edge). TXMM's registers show no valid word in the
first cycle after it opens (it closes only idle), so every sent word falls in a cycle with a
TSEL edge. The registered word and the pending overhead charge keep the shapers not at rest,
and ``tsel_idle`` is 0 in the cycle after any cycle with ``txmm_valid`` high, so the two cycles
after the last word also have TSEL edges.

Grant mask and context tracking
-------------------------------

Cycles are named by the cycle in which ``tsel_X_grant`` is high: the grant cycle ``n``. The
decision for a grant in cycle ``n`` is made in cycle ``n - 1`` from that cycle's inputs.

In-flight mask (unchanged). ``txq_q_nonempty[c]`` falls one edge after the grant cycle of the
queue's last frame. The class held by a context whose grant or busy is high is masked from both
contexts:

``inflight[c] = (tsel_exp_grant | txq_exp_busy) & (tsel_exp_class == c)
| (tsel_pre_grant | txq_pre_busy) & (tsel_pre_class == c)``

Context tracking (``vg_tsel_ctxq``, one per context). A FIFO of ``VG_TSEL_CTXQ_DEPTH`` (8)
records per granted frame its class and its line octets (guard-band count), pushed at the grant
edge and popped by ``txmm_X_done`` (one pulse per frame, in grant order). ``pres_X[c]`` is the OR
of the valid records of class c; ``backlog_X`` the sum of their octets. A class that has a frame
in one context is not eligible for the other:

``xhold_exp = pres_pre``, ``xhold_pre = pres_exp``

``elig_exp = elig & ~map & ~inflight & ~xhold_exp``, ``elig_pre = elig & map & ~inflight &
~xhold_pre``

so frames of one class are never reordered when the map moves the class: the class is granted to
the other context only after its last frame has left the old one (its last word taken by the
merge or dropped). A full FIFO stops grants to that context (``ctx_full``); with a prefetch FIFO
of four lines no more than six frames can be outstanding, so it is never reached in operation.

Priority encoder per MAC: a one-hot vector of the highest set bit and its index by an OR of the
one-hot bits. Grant register per context X: ``tsel_X_grant`` rises at the edge after a cycle in
which ``pwr_tx_en`` is high, ``pwr_q_stop_tx`` low, ``txq_X_busy`` is low, the context's
return pulse ``txmm_X_ret`` is low, the context's own grant is not high, its FIFO is not full
and ``elig_X`` is not zero; ``tsel_X_class`` takes the encoder output. The return term: the
merge's return pulse (a register of txmm) is high in cycle ``r`` and txq raises ``txq_X_busy``
at the edge that ends ``r``, the edge on which a grant decided in ``r`` would rise; so no grant
is decided for that context in ``r``, and every grant finds ``txq_X_busy`` low in its own
cycle and in its decision cycle (interface page, "txq and tsel"). A grant decided in ``r - 1``
rises in ``r`` and is taken by the context before its return (TX queue manager page,
"Frames that have not started", step 2).

Eligibility: ``elig = txq_q_nonempty & ~rxm_pause & tsel_gate_open & tsel_credit_ok``, with
``tsel_credit_ok`` the shapers' sign and reservation terms (section "Credit-based shapers").

The pause mask acts at the grant only. A frame granted before its class was paused is stopped
by the merge, which starts no frame of a paused class and has the read context return such a
frame, and every other frame of that context that has not started, to the front of its queue
(TX MAC merge page, "Pause at the frame start"; TX queue manager page, "Frames that have not
started"). The context is busy while it returns frames, so this selector grants it nothing
then, and it pops one record of its context FIFO per returned frame after all of them are
back in their queues: the ``txmm_X_done`` input of this unit is driven by the top level with
``txmm_X_done || txq_X_requeue``. The returned frames hold the oldest records of the FIFO
(every older frame of the context has finished at the merge), so the in-order pop removes
exactly their records, and their classes stay present (held from the other context) until
they are back in the queue. A returned frame is granted again like any head frame; the words
of it that had reached the merge's lane were charged to its class's shaper once already (at
most three words per return, not corrected).

Schedule lateness (``GCL_LATE``)
--------------------------------

``GCL_LATE`` counts a segment that was not in the entry queue when it was due (an entry end
or a cycle boundary); its gate states then start one or more cycles late. It is an error
counter: list execute follows the standard's list execute and cycle timer state machines, and a
late segment is a limit of the prefetch, not a change of the schedule (the next entry ends at
its own end offset).

Entry rate. An entry of at least one core cycle (2.56 ns, so 3 ns and more, intervals being
whole ns) has at most one end in each core cycle, so such a list needs at most one entry per
cycle, without end. The prefetch supplies up to two entries per cycle (one read per cycle, two
entries per read) and the executor takes up to three per cycle; the worst-case rate that list
execute sustains is two entries per core cycle, reached when every cycle issues a read: the
issue rule (queued + 2 x in flight + 2 <= 8) then holds with two entries queued, two reads in
flight and the executor taking two per cycle. At one entry per cycle the same rule keeps at
least four entries queued ahead of the current one; a read lost to a register access of the
operational bank, a flush or a cut takes two of them, and the next reads make them up at one
entry per cycle beyond the executor's need, so the lead never falls below two. The lead covers
every refill: the read's entries are queued three edges after the issue (a place freed by a
pop is seen by the issue from the next cycle). At a cycle boundary the prefetch is already
fetching the new cycle (the move to it comes when the last entry of the current cycle is
issued, or at the arrival of the last entry of a truncated cycle), so the new cycle's first
pair is queued before it is due. At a switch the cut cycle's segments beyond the cut are gone
from the queue before the cut cycle starts, and the new list's first pair is fetched behind
its kept ones during the cycle before it (section "Truncated cycles"), so the new list's first
pair is queued before the switch whatever the cut cycle's length.

Entries shorter than one core cycle are passed over (section "List execute"): up to three
segments can leave the queue in one cycle, which covers every entry of at least 1 ns, and the
schedule does not drift, since every end offset is absolute within its cycle. Such entries make
a later entry late only when a run of them averages more than two entries per core cycle (the
supply) for longer than the queue's lead, as a long run of 1 ns entries (2.56 per cycle) does,
or with entries of 0 ns; both are counted.

Where the figures come from. The issue rule and the lead are reasoning, checked by a cycle model
of the issue rule and the queue (outside the repository, not part of the tests): over 5000
cycles, at one entry per cycle and with 300 reads lost at random, at least two entries stayed
queued and none was late; at two entries per cycle without lost reads, at least two stayed
queued. A bench of ``vg_tsel_gcl`` alone (outside the repository, not part of the tests; PTP
time advancing 2.56 ns per core cycle in whole ns, lists of 256 and of 8 entries, 200 list
cycles each) compared ``cur`` every cycle with the entry in effect at the elapsed time and read
``GCL_LATE``: lists of 3 ns entries, of 2 ns entries, of 1 ns and 3 ns entries alternating
(1, 3, 3), of random 1 to 8 ns and of random 3 to 9 ns entries, each also with a register read of
the operational bank every eight cycles, had no mismatch and ``GCL_LATE`` 0; a list of 256
entries of 1 ns counted one late entry per list cycle. The repository's schedule tests read
``GCL_LATE`` and require zero (test plan, row "gate control list and guard band"); the tests of 1, 2 and 3 cycle
entries against the schedule model are not written yet.

Power
-----

Clock domains. ``vg_tsel_gcl`` (list execute, cycle timer, list config, both banks, the hold
and release, the ``GCL_CFG_CHANGE_ERR`` and ``GCL_LATE`` counters) runs on ``clk_core_aon``,
so the schedule advances and is counted while the rest is stopped; everything else (selection,
shapers, guard band, context FIFOs, the register window) runs on ``clk_core``, the gated clock
of gate TSEL. Both clocks come from the same core clock (the gated one through a
``vg_clk_gate`` in the top level), so the signals between them are synchronous and need no
synchronizer; what matters is the cycles in which the gated part has no edge.

==================================  =======================================================
signal between the parts            rule
==================================  =======================================================
configuration levels (gate enable,  registers of the window: they hold while the clock is
administrative values, advances)    stopped and change only on a register write, when it runs
ConfigChange, counter clears        one-cycle strobes of a register write, ANDed with
                                    ``pwr_run_tsel``: counted once even if the gated clock
                                    stops with the strobe high
list access request (``sw_req``)    a level held until ``sw_done``, ANDed with
                                    ``pwr_run_tsel``; the window is not idle while it is high
                                    or while an access is posted for it (``regs_busy``), so
                                    ``sw_done`` (one cycle) always meets a gated edge
gate states, hold request, status,  levels of the ungated registers, read by the gated part
look-ahead, times (``e``,           whenever it runs
``to_nxt``)
list events                         counted in the ungated part; the window reads the
                                    counters as levels (an event never meets a stopped clock)
interrupt events                    from the ungated part straight to pwr (ungated)
gap flag ``run_gap_q``              ungated register, 1 in the cycle after one without a gated
                                    edge: the first gated cycle after a stop
==================================  =======================================================

The selection's view of the list while stopped. The guard band's stage registers hold the
values of the last gated edge before the stop: the times to close and to hold, the frame times
(from the head lengths, backlogs, map and ``txmm_preempt_active`` of then) and the results
``ok_q``; after a gap all are stale, while the look-ahead, the times ``e`` and ``to_nxt`` and
the head lengths are current. In the first gated cycle after a gap (``run_gap_q``) the guard
band passes no class while the schedule runs, and its settle count is set to
``VG_TSEL_GB_GAP_SETTLE`` (three, unless it holds more), so no result is used until every stage
has been refilled from inputs of that cycle or later: with ``t`` the first gated cycle, the
times to close are current from ``t + 1``, the times to hold from ``t + 2``, the frame times
from ``t + 3``, and ``ok_q`` from ``t + 4``, the first cycle whose results are used. A grant after
a gap with the schedule running is therefore decided in ``t + 4`` at the earliest and rises in
``t + 5``: four cycles later than the stale decision in ``t`` that was possible before, and three
cycles earlier than the full settle count (six, ``t + 7``) that followed it. With no schedule
running the guard band passes every class and a gap adds no cycle. The other terms of the
first gated cycle's decision are current: the gate states, the hold, the pause and queue
levels are read from the ungated part and the other units; the context FIFOs are empty and the
grant registers low (the idle rule); the shapers are at rest when the clock stops (section
"Idle rule": no reservation, ``res_ok`` high, and a credit that would not change), so their
reservation term is that of the rest, and their credits, frozen at the stop, are current:
a credit changes only on a charge (none while stopped), with its gate open (a shaper at rest
with its gate open has a zero credit and nothing waiting) or when its gate opens, and the wake
term runs the gated part at every gate change of a class with a non-zero credit.

Signals to ungated or other-gate logic. ``tsel_exp_grant``, ``tsel_pre_grant`` (to txq, whose
clock may run while this one is stopped) and ``tsel_rb_ack`` (to the ungated bridge) are their
one-cycle registers ANDed with ``pwr_run_tsel``: the pulse is shown only in a cycle whose edge
ends it. Levels (``tsel_X_class``, ``tsel_pmac_map``, the register read data) need no mask.

Idle rule. ``tsel_idle`` is a register on ``clk_core``, 1 in the cycle after one in which all of
these held:

* no grant decided (``grant_X_d``) or outstanding (the grant registers), and neither read
  context busy (``txq_X_busy``);
* no frame granted and not finished in either context FIFO (any class, not only the shaped
  ones: a frame in flight keeps TXMM open anyway, and TXMM open holds TSEL open);
* every shaper at rest: disabled, or no word charged and no overhead charge pending in the
  cycle, no reservation, ``res_ok`` high, and either its class's gate closed (the credit is
  frozen) or nothing waiting with a credit of zero. A credit that would change (a shaper recovering a negative credit, or a
  positive credit going to zero) keeps the selector not idle, so credits freeze while stopped
  only when at rest;
* no word valid on the mPacket stream (``txmm_valid``), so that the charges of the last words
  of an mPacket meet gated edges (section "Credit-based shapers", "Clock gating");
* no register access (``rb_req_tsel``), no list access posted and not yet started
  (``regs_busy`` of the window: a posted list write or read-buffer refresh) and none in
  progress (``sw_req``).

The posted term closes a gap. The window posts a list write (a write of ``GCL_ACC_CMD.WRITE``)
or a buffer refresh (a write of ``GCL_ACC_ADDR``, or the end of a list write) at the edge that
ends the access or the write, and raises ``sw_req`` one edge later. Without the term, for an
access in cycle t the flag would read 1 in cycle t + 2 (``sw_req`` is high from t + 2, and
``tsel_idle`` is one edge late); with a hold of 0, or in DRAIN and QUIESCED where the hold is
skipped while register accesses are still served, TSEL would have no edge at the end of t + 3.
A list write granted at t + 2 ends with ``sw_done`` at t + 3, which the stopped window would
miss: it holds ``sw_req`` high and the list module writes the same entry again (into the bank
that has just become operational, if a switch falls in those cycles). With the term, the flag
input is 0 in every cycle from the access to the cycle of the last ``sw_done`` of the accesses
it posted (a list write is followed by its refresh, posted in the cycle of its ``sw_done``):
each of those cycles has the access, a posted access or ``sw_req``.

A queued frame whose class cannot start (gate closed, paused, transmit disabled, quiesce stop)
does not keep the selector open; the wake term reopens it when it can.

Wake term. ``tsel_tx_wake`` is combinational from registers of the ungated part and from
levels of txq, rxmac and pwr: a class has a queued frame, its gate is open, it is not paused
and ``pwr_tx_en`` is high; or the gate state of a class with a queued frame changed in the
last cycle (so that a paused shaped class starts accruing idleSlope); or the gate state of a
class changed whose enabled shaper has a non-zero credit (``credit_nz`` of the shapers, a
register of the gated part registered from the credit, read as a level while the clock is
stopped): a shaper may be at rest with its gate closed and its credit frozen at any value,
and when the gate opens the credit moves (a negative one recovers towards zero, a positive one
with nothing queued goes to zero), so the gated part runs and the credit that a later frame
meets is the one the rules give, not the one of the stop. Both terms are off while
``pwr_q_stop_tx``. Because a grant can be decided only in a cycle in which the first term
holds, pwr keeps the clock running in the next cycle, and the grant's one-cycle pulse always
meets the edge that ends it. A shaper loses the idleSlope of the wake latency (two cycles)
when its class starts waiting while the clock is stopped; the error is at most two cycles of
idleSlope per start and is not corrected.

Quiesce stop. While ``pwr_q_stop_tx`` is high no grant is made (``grant_X_d`` includes it); a
frame already granted is read by txq and goes to the merge, and a suspended preemptable frame
resumes and finishes as the merge rules allow (the schedule and its hold and release go on).
The shapers see every gate closed while the stop is high, so their credits freeze (a word of
the frame still on its way is charged as usual): the stop is a transmission stop for every
class, as a closed gate is for one, and a credit recovering after the last frame does not
hold the drain beyond that frame's end. After the stop the credits go on from where they were.

Checked structures
------------------

The bound checkers (``dv/sva``) are written from this list.

* Context FIFO (``vg_tsel_ctxq``, one per read context): ``VG_TSEL_CTXQ_DEPTH`` (8) records
  of class (3 bits) and line octets (18 bits). Push: the context's grant register
  (``tsel_X_grant`` before the run mask), one record per grant, taken only while not full;
  pop: ``txmm_X_done``, one per frame in grant order, ignored when empty (an error). A push
  and a pop may share a cycle. Outputs, from the cycle after: ``pres[c]`` = some stored record
  has class c; ``backlog`` = the sum of the stored octets (at most 8 x (9216 + 24) octets,
  below 2^18); ``any`` = a record is stored; ``full`` = all 8 stored (no grant to the context
  then). In operation at most six frames are outstanding.
* Entry queue (``vg_tsel_gcl_exec``): ``VG_TSEL_EQ_DEPTH`` (8) places, filled from place 0
  (the valid places are the first k, ``q_v`` of the form 0...01...1). Push: the two entries (one
  when it holds only the list's last entry) of the read that was issued two cycles before, if
  its epoch is current, each unless it is cut (by the current cycle's length or, when the
  switch ends the next cycle, by ``nlen_q``), behind the kept entries and in entry order. Pop:
  the executor takes place 0, or places 0 to 1 or 0 to 2 (the places before the one taken
  passed over), at an entry end, or the places up to the first segment of the new cycle (and up
  to two more passed over) at a boundary; a flush or a cut removes
  segments (the rest close up in order). Bound: queued places plus the entries of the reads in
  flight (issued in the two previous cycles, two entries each, one for a read of the last entry
  alone) never exceed eight. Segments become the current entry in fetch order, none twice for one
  fetch. The guard band reads places 0 to 3 (``la_v``, filled from place 0 as well).
* Credit counters (``vg_tsel_cbs``, one per shaper): signed, 40 bits (24 integer, 16
  fraction). Each cycle exactly one rule of section "Credit-based shapers" applies; the result
  stays within ``[-LO_CREDIT, HI_CREDIT]`` (in the same fixed point); a disabled shaper holds 0;
  with the gate closed and no word charged the credit does not change; it falls only in a cycle
  with a word charged or an overhead charge pending, which comes in the cycle after the
  registered last word of an mPacket (the checker's word inputs are the sent class-traffic
  words of the mPacket stream, split by ``txmm_pmac``); ``credit_ok[c]`` is 0
  exactly while an enabled shaper of class c is negative. ``rest`` (to the idle rule) is 1
  exactly when no enabled shaper's credit, reservation or ``res_ok`` register would change in
  the cycle. After a write of hiCredit or loCredit the credit is within the new bounds from its
  first update with the gate open or with a charge.
* Reservation (``vg_tsel_cbs``, one per shaper): unsigned, 18 bits (line octets). Rises only in
  the cycle of a grant register (either context) of the shaper's class, by ``max(len, 60) +
  CBS_LINE_OVH`` (len from the head length of the cycle before, ``pwr_max_len - 4`` when all
  ones); falls only by the gross octets of a charged word of the class (8, and with its
  mPacket end its overhead octets ``A``), floored at 0; zero in the cycle after one in which
  the class has no grant register, no record in a context FIFO, no word valid on the stream
  and no charge registered or pending, and while the shaper is disabled. ``res_ok[c]`` is 0
  exactly in the cycle after one in which an enabled shaper of c had a non-zero reservation
  and either an unknown head length (of the cycle before) or a credit below 8 x reservation x
  the factor (``(1 - idleSlope / portRate) x 2^16``, registered, divided by 2^16) bits. The selector's ``tsel_credit_ok`` is ``credit_ok & res_ok``.
* Grants: each ``tsel_X_grant`` is one cycle, never in two consecutive cycles, never while
  ``txq_X_busy``, ``pwr_tx_en`` low or ``pwr_q_stop_tx`` high, never in the cycle after a
  return pulse ``txmm_X_ret``; the one-hot select of each
  priority encoder has at most one bit, and ``tsel_X_class`` is its index.

Latency and timing
------------------

Inputs to grant, one edge (as before): the eligibility uses only registers (gate states, guard
band results, credit signs, the context FIFO presence, txq's busy and status flops).

=======================================  ======================================================
path                                     stages
=======================================  ======================================================
time bus to cycle boundary or entry end  time register, compare register, executor register
entry end to gate state at the grant     executor register, then the grant decision
head length to guard-band result         octets (add), ns (shift-add), compare: three
prefetch                                 issue, RAM, output register, queue (two entries)
mPacket word to credit                   word register, credit register
mPacket end to overhead charge           word register, charge register, credit register
grant or charge to reservation           reservation register (the grant register, or the
                                         word register, is its input)
credit, reservation to eligibility       ``res_ok`` register (credit sign: none)
=======================================  ======================================================

Logic of the switch timing (by reasoning; the runs of ``make synth`` and ``make synth
CFG=sensor`` on it are in ``syn/README.rst``, "Results"): ``e_nxt2_q`` is a fifth
saturated difference of the compare stage, in parallel with the other four; ``nlen_q`` is one
31-bit subtract of two registered differences and a register; ``s_cn_q`` is one normalizing
add from registers (as ``nadd`` in the jobs) and a register; ``e_new`` gains the ``sw_q``
select that ``e_use`` has. In list execute the next-cycle cut of the queued places compares
the registered places with ``nlen_q`` (two 31-bit compares per place, in parallel with the
executor's decode) and only the result bits pass through the queue shift, beside the existing
bits; on arrival its compares run in parallel with the current-cycle cut compares. No add or
compare is placed in series with the worst path below (``sw_q`` through the end compares and
the queue shift): the ``last`` mark and the drop are merged into the registered bits before
the shift, and the current-cycle drop after the shift gains one AND input (the ``a2`` flag).

Timing before the later selector commits (guard band, shared list modules, shaper reservation,
grants and resets): ``make synth CFG=sensor`` on commit a2fcb6d (with the pair reads, the
three-segment executor and the line-octet shapers; slow corner before placement, OpenSTA): the
worst core-clock path of the whole design ends in the selector, +405.7 ps, from the cycle
timer's ``sw_q`` (the select of ``e_use``) through the executor's end compares and the queue
shift into ``q_end`` of place 3 (46 cells); the selector-to-txq path (``tsel_pre_class`` into the
read context) has +944.3 ps. No selector path is below +150 ps on the sensor port. The gateway
was not synthesized on that RTL (its queue and executor are the same; its gate states are 8
bits instead of 2, and its banks are the ``fakeram7_128x64`` columns). The later runs of both
configurations are in "Synthesis and layout", "Results".

Timing of the shaper reservation. ``make synth CFG=sensor`` on commit 93688db (the
reservation compared as ``credit >= 8 x res``, before the net-charge factor; run 21:21 to
22:38 UTC, no local change): no negative slack in any clock (core clock worst +503.8 ps, in the
time-stamp unit); the selector's worst core path is again the list executor's, ``sw_q`` into
``q_end`` of place 2, +696.2 ps (38 cells); no shaper path is among the worst. The net-charge
factor and its 18 x 17-bit multiply (commit 4d2fff4) were not in that run: a Yosys run of
``vg_tsel_cbs`` alone (8 classes, 4 shapers; ORFS speed script of ABC, ASAP7 RVT slow-corner
Liberty, ideal clock, no wires, inputs at the clock edge; outside the repository, not part of
the tests) and OpenSTA at 2560 ps gave a worst register-to-register slack of +817.0 ps, ending
in a ``res_ok`` register (the multiply and the compare). The gateway was not synthesized on
either RTL, and the later selector commits (shared list modules, grant, guard-band and reset
mends) are in neither run; the later runs are in "Synthesis and layout", "Results".

Earlier timing at 390.625 MHz (``make synth``, slow corner before placement; run on trees before
the changes of this page, not repeated on it): the base-time resolution failed, ``t_q`` into
``res_sec`` at -333.4 ps on the sensor port and -314.8 ps on the gateway, and is now spread
over more states (section "List config state machine"); a Yosys and OpenSTA run of
``vg_tsel_resolve`` (now ``vg_gcl_resolve``) alone with the ASAP7 slow-corner Liberty (outside the repository, no
clock tree, no wires) gave -272.7 ps before the change and +279.0 ps after it. The path of the
selector class (``tsel_X_class``) into txq's read contexts had +828.2 ps (sensor port) and
+721.9 ps (gateway), above the +150 ps margin, and is not pipelined, so the cut-through latency
and the express preemption start are unchanged.

Other selector paths of the gateway synthesis below +150 ps (OpenSTA at the slow corner on the
``make synth`` netlist of the earlier tree; paths that start or end in the selector, one per
endpoint: 3191):

* resolution of ConfigChangeTime and of the restart (``u_resolve``, ``u_restart``, ``t_q``
  into ``res_sec``): -314.8 ps; spread over more states (above); the seconds difference of the
  resolution (+146.6 ps) too;
* cycle timer job, ``j_ns_q`` into ``l_sec_q`` (the second normalizing add): -256.3 ps, and
  ``nxt_cfg`` into ``j_sec_q``: -38.6 ps; ``nadd`` is now one three-operand add and a select
  instead of an add, a compare and a select; not measured after the change;
* compare stage, ``time_sec_q`` into ``to_nxt2_q`` and ``e_cur_q`` (saturated differences):
  -216.7 ps and -157.5 ps; not changed (a 48-bit subtract and its classes before the
  nanosecond add);
* list execute, ``sw_q`` into the entry queue and into the guard band's ``ttc_q`` (the
  boundary decode feeds the queue shift): -79.4 ps and -14.7 ps; not changed.

Open: the compare stage needs its seconds classes (difference 0, 1, 2, negative, larger) from
equality compares against start registers precomputed plus one and plus two, with the three
nanosecond sums formed in parallel; list execute needs the boundary (``tb_use`` zero) and the
cut flags registered a cycle ahead. Both change the stale-register rules of the cycle timer and
were not done here.

Reset
-----

``dp_rst_core_n``, the datapath reset (asserted by every external reset and by the soft reset
``MAC_CTRL.SOFT_RST``), resets the grant state, the context FIFOs, the shapers' credit, the
schedule execution state, the list event counters and the list-config state: a soft reset
stops the schedule (ConfigPending, ``CCT_VALID``, ``OPER_VALID`` and ``RUNNING`` clear, the
gate states are ``ADMIN_GATES``), clears the operational values (``GCL_OPER_*``) and the
ConfigChangeTime, and software programs a new change. ``rst_core_n``, the register reset,
resets the register window (configuration registers keep their value over a soft reset) and
the roles of the two list banks (``oper_bank`` in ``vg_tsel_gcl_cfg``, on the free-running core
clock, through the same synchronized register reset as the window; no other reset crossing).
The RAM banks have no reset: entries are defined once written. A soft reset therefore changes
neither the role nor the entries (gate states, operation, interval) of either bank: BANK 0 of
``GCL_ACC_ADDR`` reads the same administrative list before and after it, ``GCL_ADMIN_*`` keep
their values, and the next ConfigChange starts that list; the operational bank keeps the
entries of the list that ran before the reset (BANK 1 reads them), which does not run again
without a change (``OPER_VALID`` is 0, so setting ``GATE_ENABLE`` does not restart it). A
soft reset during an end-offset pass leaves some end and start offsets of the administrative
entries rewritten (``GCL_RD_END``); the pass of the next ConfigChange writes those of its list
again. A switch that comes in the core cycles between the write of ``SOFT_RST`` and the
datapath reset taking effect (2 to 3 cycles, integration guide, "Resets") has swapped the
roles before the reset clears the operational values: software that sets ``SOFT_RST`` while
``CONFIG_PENDING`` is set rewrites the administrative list before the next ConfigChange.

Register window (0x5000)
------------------------

See ``doc/registers.rst`` (tsel window) for every register.

Deviations from the interface page and the standard
----------------------------------------------------

* ``txq_q_head_len`` is used by the guard band and by the shapers' reservation;
  ``tsel_hold_req``, ``txmm_exp_done``, ``txmm_pre_done``, ``txmm_exp_ret`` and
  ``txmm_pre_ret`` as on the interface page.
* The standard's transmitAllowed (credit not negative) is decided at the start of a frame on
  the line; the selector decides at the grant, ahead of the line, and asks for a credit that
  covers the reservation of the frames granted before (section "Credit-based shapers"), so a
  frame of known length starts on the line with a credit that is not negative, as in the
  standard, and can start up to the grant-to-line latency later than the standard would start
  it when the credit becomes enough only during the frame before it (the credit keeps accruing
  meanwhile).
* The selector also observes the mPacket word stream from the merge to the framer
  (``txmm_valid``, ``txfr_ready``, ``txmm_nbytes``, ``txmm_sop``, ``txmm_eop``, ``txmm_smd``,
  ``txmm_cont``, ``txmm_final``, ``txmm_pmac``, ``txmm_fc``, ``txmm_class``) to charge the
  shapers with line
  octets, and ``txmm_cfg_hold`` for the effective hold (interface page, "txq and tsel").
* The shapers count line time in whole core cycles and octets: the IPG is charged at its
  average (12 octets, the deficit idle count), not per frame as the framer inserts it; the
  preamble, SFD/SMD, FCS/mCRC and IPG octets are one register, ``CBS_LINE_OVH``, for every
  mPacket. idleSlope accrues in the cycle of the overhead charge always and in the other
  overhead cycles only while the class waits (the standard counts the whole transmission at
  sendSlope); the difference is at most the idleSlope of the overhead cycles of the last frame
  of a backlog.
* A software hold (``TXMM_CTRL.HOLD``) blocks preemptable grants while preemption is active
  also when no schedule runs.
* Durations are integer ns below one second (the standard allows a rational cycle time).
* The administrative list after a switch is the former operational one (bank swap).
* A ConfigChangeTime within ``VG_TSEL_LEAD_NS`` of the request is moved to the next cycle start
  of the administrative schedule after that lead.
* A time step restarts the schedule from its base time instead of running through the cycles
  that the jump skipped.
