Common cells and technology wrappers
====================================

Folder ``rtl/common``. Every clock or reset crossing, every RAM and every clock gate in the design
goes through one of these cells. All cells are Verilog-2005, active-low asynchronous reset, and
check their parameters at elaboration. Each FIFO and handshake cell has a bound SystemVerilog
checker in ``dv/sva`` and a unit test in ``dv/tests/common``.

Conventions: ``W`` is a data width, ``AW`` an address width (depth ``2**AW``), ``DEPTH`` a depth.
All ports are listed in order: clock and reset, then the interfaces.

Reset synchronizer ``vg_cdc_rst_sync``
--------------------------------------

Parameters: ``STAGES`` (>= 2, default 2).

==============  ===  =======================================================
port            dir  meaning
==============  ===  =======================================================
clk             in   destination clock
rst_in_n        in   asynchronous active-low reset from any domain
rst_out_n       out  reset for the domain: asserts asynchronously with
                     ``rst_in_n``, releases ``STAGES`` rising edges of ``clk``
                     after ``rst_in_n`` rises
==============  ===  =======================================================

``vg_cdc_rst_sync`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A chain of ``STAGES`` flops, all cleared asynchronously by ``rst_in_n``; after release a one
shifts in at stage 0 and ``rst_out_n`` is the last stage ANDed with ``rst_in_n``.

* Assertion: ``rst_out_n`` falls with ``rst_in_n``, through the AND and the asynchronous clear,
  without a clock edge. The AND makes the output low whenever the input is low, even when the
  input was low from power-on and the clear never saw a falling edge.
* Release: ``rst_out_n`` rises at the ``STAGES``-th rising edge of ``clk`` after ``rst_in_n``
  rises; one edge later when ``rst_in_n`` rises close to an edge (stage 0 may then resolve either
  way).
* Timing constraints: ``rst_in_n`` is asynchronous to ``clk`` (no setup path to time); the
  release path from the last stage into the domain is a normal ``clk`` path.

Reset synchronizer with synchronous assertion ``vg_cdc_rst_sync_sa``
--------------------------------------------------------------------

For a reset that comes from other domains. Parameters: ``STAGES`` (>= 2, default 2).

==============  ===  =======================================================
port            dir  meaning
==============  ===  =======================================================
clk             in   destination clock
rst_local_n     in   the domain's own active-low reset (external, or its
                     register reset): clears the output at once
rst_in_n        in   active-low reset from any domain (may include the
                     domain's own reset)
rst_out_n       out  reset for the domain: follows ``rst_in_n`` after
                     ``STAGES`` rising edges of ``clk``, both ways; low at
                     once while ``rst_local_n`` is low
==============  ===  =======================================================

``vg_cdc_rst_sync_sa`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A chain of ``STAGES`` flops, all cleared asynchronously by ``rst_local_n``; stage 0 takes
``rst_in_n`` as data, and ``rst_out_n`` is the last stage ANDed with ``rst_local_n``.

* Assertion by ``rst_in_n``: ``rst_out_n`` falls at the ``STAGES``-th rising edge of ``clk``
  after ``rst_in_n`` falls, one edge later when it falls close to an edge (stage 0 may then
  resolve either way). It comes from a register of the domain, so the flops it clears change
  just after a rising edge, like any other register output; the path from the last stage
  through the reset tree is a normal ``clk`` path (recovery and removal checks).
* Assertion by ``rst_local_n``: immediate, through the AND and the asynchronous clear (power-on,
  and the domain's own reset, whose domain is reset as a whole).
* Release: as for ``vg_cdc_rst_sync``, ``STAGES`` edges (or one more) after both inputs are
  high.
* A pulse on ``rst_in_n`` shorter than a ``clk`` period may be missed; the integration guide
  ("Resets") gives the minimum assertion of the resets that feed it.
* Timing constraints: ``rst_in_n`` is asynchronous to ``clk`` (stage 0 is a synchronizer
  flop); ``rst_local_n`` is asynchronous as for ``vg_cdc_rst_sync``.

Use in the design (integration guide, "Resets", lists every reset crossing):

=========================  ============  ===============================  ====================
instance                   clock         ``rst_local_n``                  ``rst_in_n``
=========================  ============  ===============================  ====================
top ``u_dp_rst_host``      clk_host      ``rst_host_n``                   all four external
                                                                          resets AND NOT
                                                                          ``SOFT_RST``
top ``u_dp_rst_core``      clk_core      ``rst_core_n``                   the same
top ``u_dp_rst_tx_pma``    clk_tx_pma    ``rst_tx_pma_n``                 the same
top ``u_dp_rst_rx_pma``    clk_rx_pma    ``rst_rx_pma_n``                 the same
pwr ``u_rst_path_host``    clk_host      host register reset              ``rst_host_n`` AND
                                                                          ``rst_core_n``
pwr ``u_rst_path_core``    clk_core      core register reset              the same
=========================  ============  ===============================  ====================

The two register resets (``u_rst_host``, ``u_rst_core``) are ``vg_cdc_rst_sync``: each is fed by
its own domain's external reset only. No unit test of ``vg_cdc_rst_sync_sa`` of its own is in
``dv/tests/common`` yet; the cell is run only inside the top-level benches.

Level synchronizer ``vg_cdc_sync2``
-----------------------------------

Parameters: ``W`` (default 1), ``RESET_VAL`` (W bits, default 0), ``STAGES`` (>= 2, default 2).
Each bit is synchronized on its own; a multi-bit value must be quasi-static or Gray coded.

==============  ===  =======================================================
clk, rst_n      in   destination clock and reset
d[W-1:0]        in   level from another domain
q[W-1:0]        out  ``d`` after ``STAGES`` flops; ``RESET_VAL`` in reset
==============  ===  =======================================================

``vg_cdc_sync2`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``STAGES`` flops per bit in a chain, reset to ``RESET_VAL`` by ``rst_n``; ``q`` is the last stage.
A change of ``d`` is on ``q`` after ``STAGES`` rising edges of ``clk``, or ``STAGES + 1`` when it
arrives close to an edge. The cell adds no logic in front of stage 0: ``d`` must come straight
from a register of the source domain, so that no combinational glitch is sampled. Only stage 0
may go metastable; the further stages give it whole ``clk`` periods to resolve.

Pulse synchronizer ``vg_cdc_pulse``
-----------------------------------

Toggle-based. A one-cycle ``src_pulse`` gives one one-cycle ``dst_pulse``. ``src_busy`` is high
from the pulse until the toggle has been seen back in the source domain; a ``src_pulse`` while
``src_busy`` is a protocol error (checked by assertion) and is not guaranteed to be delivered.

==============  ===  =======================================================
src_clk         in   source clock
src_rst_n       in   source reset
src_pulse       in   one-cycle event
src_busy        out  a pulse is in flight
dst_clk         in   destination clock
dst_rst_n       in   destination reset
dst_pulse       out  one-cycle event in the destination domain
==============  ===  =======================================================

``vg_cdc_pulse`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Source: a toggle flop flips on ``src_pulse && !src_busy``. Destination: the toggle crosses
through ``vg_cdc_sync2`` (2 stages); a flop keeps the previous synchronized value, and
``dst_pulse`` is a register loaded with the XOR of the two. The delayed destination copy of the
toggle crosses back through a second ``vg_cdc_sync2``; ``src_busy`` is the XOR of the source
toggle and that acknowledge.

* ``dst_pulse`` is high for one ``dst_clk`` cycle after the 3rd ``dst_clk`` edge following the
  ``src_clk`` edge that samples ``src_pulse`` (4th when the edges are close).
* ``src_busy`` rises after the ``src_clk`` edge that samples ``src_pulse`` and falls 2 ``src_clk``
  edges after that 3rd ``dst_clk`` edge (3 when the edges are close). The next pulse can be given
  in the cycle after ``src_busy`` falls.
* A ``src_pulse`` while ``src_busy`` is ignored (not delivered, and it does not disturb the
  pulse in flight).
* Both sides must be in reset at the same time for part of every reset: with only one side in
  reset, the two toggles can differ afterwards and give one spurious ``dst_pulse``. The two
  resets may fall a few cycles apart (integration guide, "Resets": the side reset first can
  give one spurious ``dst_pulse`` on the other side's third edge, which the other side's reset
  then clears).

Request/acknowledge handshake ``vg_cdc_handshake``
--------------------------------------------------

Four-phase request/acknowledge carrying a ``W``-bit word. The source registers the word when
``src_valid && src_ready``; the word is held stable in that register until the destination has
taken it, so no data bit crosses while it changes. ``src_ready`` is low from the accepted
transfer until the four-phase cycle has completed. In the destination ``dst_valid`` rises with
``dst_data`` stable and stays high, data unchanged, until ``dst_valid && dst_ready``.
Throughput: one word per about 8 to 10 cycles of the slower clock (measured by
``common_cdc_handshake``).

===============  ===  =======================================================
src_clk          in   source clock
src_rst_n        in   source reset
src_valid        in   word offered
src_ready        out  cell can take a word
src_data[W-1:0]  in   word
dst_clk          in   destination clock
dst_rst_n        in   destination reset
dst_valid        out  word waiting in the destination
dst_ready        in   destination takes the word
dst_data[W-1:0]  out  word, stable while ``dst_valid``
===============  ===  =======================================================

``vg_cdc_handshake`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Source: ``src_ready = !req && !ack_sync``; an accepted word is loaded into the source data
register and ``req`` rises; ``req`` falls when the synchronized acknowledge is high. The source
data register is written only on an accepted transfer, that is while the cell is idle, so it is
stable whenever ``req`` or the acknowledge is high.

Destination: when the synchronized ``req`` is high, the acknowledge low and ``dst_valid`` low,
the word is copied from the source data register into the destination data register,
``dst_valid`` rises and the acknowledge rises on the same edge. ``dst_valid`` falls on
``dst_valid && dst_ready``. The acknowledge falls when the synchronized ``req`` is low. The word
has been stable in the source register for at least two ``dst_clk`` edges when it is copied.

* ``dst_valid`` rises at the 3rd ``dst_clk`` edge after the accepting ``src_clk`` edge (4th when
  the edges are close).
* With the destination register free, ``src_ready`` returns after these steps in sequence:
  request synchronized and captured (3 ``dst_clk`` edges), acknowledge synchronized (2
  ``src_clk`` edges), request dropped (1 ``src_clk`` edge), request low synchronized and
  acknowledge dropped (3 ``dst_clk`` edges), acknowledge low synchronized (2 ``src_clk`` edges);
  each crossing may take one edge more. With equal clocks that is one word per 10 to 12 cycles.
  For 250 MHz and 390.625 MHz the sum is about 35 ns, 8 to 9 cycles of the 250 MHz clock
  (calculated from the edge counts, not measured by a make target).
* The acknowledge rises when the word is captured, not when ``dst_ready`` takes it, so the next
  word can cross while the destination still holds the previous one; it waits in the source
  register until ``dst_valid`` has fallen.
* Timing constraints: the source data register to destination data register path crosses
  domains; it needs a maximum delay below 2 ``dst_clk`` periods (the request synchronizer
  depth).

Asynchronous FIFO ``vg_async_fifo``
-----------------------------------

Gray-coded pointers, each crossing through ``vg_cdc_sync2`` (``SYNC_STAGES``, default 2). Storage
is a flop array (the FIFOs in this design are small). Parameters ``W``, ``AW`` (depth
``2**AW``, AW >= 2), ``SYNC_STAGES``. First-word-fall-through read: ``rd_data`` is the oldest word
whenever ``rd_empty`` is low; ``rd_en`` pops it. ``rd_data`` comes from a register (no
combinational path from the write port).

====================  ===  =====================================================
wr_clk, wr_rst_n      in   write clock and reset
wr_en                 in   push ``wr_data`` (must not be high while ``wr_full``)
wr_data[W-1:0]        in   word
wr_full               out  no space
wr_level[AW:0]        out  words stored as seen by the write side (never below
                           the true level)
rd_clk, rd_rst_n      in   read clock and reset
rd_sync_clk           in   clock of the write-pointer synchronizer: ``rd_clk``,
                           or the free-running clock that ``rd_clk`` is gated
                           from (the word then crosses while the read side's
                           gate is closed)
rd_en                 in   pop (must not be high while ``rd_empty``)
rd_data[W-1:0]        out  oldest word, valid while ``!rd_empty``
rd_empty              out  nothing to read
rd_level[AW:0]        out  words stored as seen by the read side (never above the
                           true level)
====================  ===  =====================================================

Latency: a word written at a ``wr_clk`` edge is visible (``rd_empty`` low) within
``SYNC_STAGES + 2`` ``rd_clk`` edges. Both sides must be in reset at the same time for part of
every reset; they may enter it a few cycles apart (integration guide, "Resets"). The checker
flags a push when full and a pop when empty.

``vg_async_fifo`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pointers are ``AW + 1`` bits, binary and Gray, each Gray pointer a register of its own domain
(no logic between it and the synchronizer).

* Write side: the write pointer; the flop array is written at ``wr_ptr[AW-1:0]`` on a push. The
  synchronized read pointer is converted to binary, and ``wr_level`` is registered as (next write
  pointer) minus (synchronized read pointer). ``wr_full`` is ``wr_level[AW]``.
* Read side: the write-pointer synchronizer runs on ``rd_sync_clk``, everything else on
  ``rd_clk``; with the two equal (every instance but the TX queue manager's host FIFO, whose
  synchronizer runs on the free-running ``clk_core``) the read side is one clock. Two
  pointers. The fetch pointer counts words moved from the array into the output register
  ``rd_data``; the pop pointer counts words popped by ``rd_en``, and it is the pointer
  sent (in Gray code) to the write side. The word in the output register therefore keeps its
  array slot until it is popped: the capacity is exactly ``2**AW`` words, and both levels count
  the output register. A fetch happens when the fetch pointer differs from the synchronized write
  pointer (compared in Gray code) and the output register is empty or popped in this cycle.
  ``rd_level`` is registered as (synchronized write pointer) minus (next pop pointer);
  ``rd_empty`` is the inverted valid flag of the output register.
* Latency: a word pushed at a ``wr_clk`` edge is in the output register, ``rd_empty`` low and
  ``rd_level`` counting it, after ``SYNC_STAGES + 1`` ``rd_clk`` edges, or ``SYNC_STAGES + 2``
  when the edges are close. A pop frees its slot in ``wr_full``/``wr_level`` after
  ``SYNC_STAGES + 1`` (or ``+ 2``) ``wr_clk`` edges.
* Levels: ``wr_level`` never below and ``rd_level`` never above the true level, because each
  side sees the other side's pointer late and the levels use the own side's next pointer.
  ``rd_empty == (rd_level == 0)`` and ``wr_full == (wr_level == 2**AW)`` hold in every cycle.
* A push while full and a pop while empty are ignored by the cell (protocol errors).
* Timing constraints: the Gray pointer buses into the synchronizers need a maximum delay (and
  bus skew) below one period of the receiving clock; the path from the flop array to the output
  register crosses domains and needs a maximum delay below ``SYNC_STAGES`` ``rd_clk`` periods, so
  that a word is settled before its pointer is seen.

Synchronous FIFO ``vg_sync_fifo``
---------------------------------

Parameters ``W``, ``DEPTH`` (>= 2, need not be a power of two), ``FWFT`` is always on.
Flop storage. ``level`` counts stored words. Push and pop in the same cycle are allowed. With ``POP_WHEN_FULL`` = 1 a push
while full is allowed in a cycle that also pops; with the default 0 a push while ``full`` is a
protocol error (the checker flags it).

=================  ===  ====================================================
clk, rst_n         in   clock and reset
wr_en              in   push (not while ``full``)
wr_data[W-1:0]     in   word
full               out  ``level == DEPTH``
rd_en              in   pop (not while ``empty``)
rd_data[W-1:0]     out  oldest word, valid while ``!empty``
empty              out  ``level == 0``
level[LW-1:0]      out  words stored; ``LW = $clog2(DEPTH+1)``
=================  ===  ====================================================

``vg_sync_fifo`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flop array of ``DEPTH`` words, read and write pointers of ``$clog2(DEPTH)`` bits that wrap from
``DEPTH - 1`` to 0 by compare (no modulo), and a level counter. ``full``, ``empty`` and ``level``
are registers loaded from the next level. ``rd_data`` is the array word at the read pointer (a
multiplexer from flops, no path from ``wr_data``).

* A word pushed at an edge is on ``rd_data`` right after that edge (``empty`` low, ``level``
  counting it): FWFT with one edge of latency.
* A pop at an edge frees its slot after that edge. With ``POP_WHEN_FULL = 1`` a push in the same
  cycle as a pop is taken while full; it writes the slot that is being popped, after the read of
  this cycle.
* A push while full (without that pop) and a pop while empty are ignored (protocol errors).

Skid buffer ``vg_skid_buf``
---------------------------

Two-entry valid/ready register slice: ``s_ready`` and ``m_valid``/``m_data`` all come from
registers, full throughput (one transfer per cycle), no combinational path between the two sides.
Parameter ``W``.

=================  ===  ====================================================
clk, rst_n         in   clock and reset
s_valid            in   upstream word valid
s_ready            out  upstream may transfer (registered)
s_data[W-1:0]      in   upstream word
m_valid            out  downstream word valid (registered)
m_ready            in   downstream takes the word
m_data[W-1:0]      out  downstream word (registered)
=================  ===  ====================================================

``vg_skid_buf`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An output register (``m_valid``, ``m_data``) and a skid register with its valid flag.
``s_ready`` is the inverted skid valid flag. An upstream word goes to the output register when
it is empty or leaves in this cycle, and to the skid register otherwise; when the output
register frees, a skid word moves into it first. Latency one cycle; a transfer per cycle when
``m_ready`` stays high; ``s_ready`` falls one cycle after the output stalls with a word
arriving, and rises one cycle after the skid word moves on.

Single-port RAM ``vg_ram_sp``
-----------------------------

Parameters ``W``, ``DEPTH``, ``OREG`` (0 or 1). Synchronous; read latency ``1 + OREG`` cycles
(the data of a read issued at edge n is on ``rdata`` after edge n+1+OREG and held until the next
read completes). A write reads nothing (``rdata`` keeps its last read value). Whole-word writes
only: the ASAP7 macros have no write mask.

Mapping (generate, chosen by ``W`` and ``DEPTH``):

* ``W*DEPTH <= 4096``: flop array.
* ``W == 256`` and ``DEPTH`` a multiple of 256: ``DEPTH/256`` banks of ``fakeram7_256x256``,
  bank chosen by the high address bits, bank select registered with the read so that the output
  multiplexer follows the macro output.
* ``W == 128`` and ``DEPTH == 256``: one ``fakeram_256x128``.
* ``W == 64`` and ``DEPTH == 256``: one ``fakeram_256x64``.
* ``W`` a multiple of 64 (other than the cases above) and ``DEPTH == 128``: ``W/64``
  ``fakeram7_128x64`` side by side, column ``k`` holding bits ``[64k+63:64k]`` (the selector's
  list bank halves on the gateway, 128 x 128 bits: two macros).
* anything else above 4096 bits: elaboration error.

=================  ===  ====================================================
clk                in   clock
rst_n              in   active-low asynchronous reset of the read flag (the array has none)
ce                 in   access this cycle
we                 in   write (with ``ce``)
addr[AW-1:0]       in   word address, ``AW = $clog2(DEPTH)``
wdata[W-1:0]       in   write word
rdata[W-1:0]       out  read word, ``1 + OREG`` cycles after the read
=================  ===  ====================================================

The macro simulation models (``rtl/common/tech/sim``) are the project's own behavioural models
of the macro pins; synthesis reads the platform's Liberty and LEF instead: the one-port fakeram
models are thin modules with each macro's pin names around one parameterized model,
``vg_fakeram_sp_model``.

``vg_ram_sp`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Latency in cycles: ``ce``, ``we`` and ``addr`` presented in cycle n (sampled at the rising edge
that ends it) give ``rdata`` in cycle n + 1 + ``OREG``, for every mapping.

* Flop array: the read loads a data register (``rdata`` with ``OREG = 0``); with ``OREG = 1`` an
  output register copies it in the cycle after the read.
* Macro mapping: bank ``b`` gets ``ce_in = ce && sel[b]`` and ``we_in = we && sel[b]``, with
  ``sel`` decoded one-hot from ``addr[AW-1:8]`` (always bank 0 when ``DEPTH == 256``); all banks
  share ``addr[7:0]`` and ``wdata``. The one-hot select is registered on a read, and an AND-OR
  multiplexer on that registered select picks the bank output in the cycle after the read. A
  read flag, registered from ``ce && !we``, marks that cycle. The macros define ``rd_out`` only in
  the cycle after a read, so a hold register loads the multiplexer output in that cycle:
  ``OREG = 0``: ``rdata`` is the multiplexer output in the cycle after a read and the hold
  register otherwise; ``OREG = 1``: ``rdata`` is the hold register. The macros have no reset and
  no write mask; every write is a whole word.
* Gateway packet buffer, ``W = 256``, ``DEPTH = 2048``: 8 banks of ``fakeram7_256x256``, bank
  select ``addr[10:8]``.
* Column mapping (``DEPTH == 128``): every column gets ``ce``, ``we``, ``addr[6:0]`` and its 64
  bits of ``wdata``; the column outputs are concatenated. Read flag, hold register and ``OREG``
  as for the banks (there is no bank select).
* Reset: ``rst_n`` clears the read flag (control state); the array, the data and hold
  registers have no reset, so ``rdata`` is defined from the first completed read on.
* Addresses at or above ``DEPTH`` (possible only when ``DEPTH`` is not a power of two) are not
  supported: they select no bank, and for the flop array the result is undefined.
* Macro pin polarities: the Liberty files do not state them; the wrapper and the simulation
  models take ``ce_in`` and ``we_in`` as active high.
* Synthesis: the macros are read as blackbox cells from the platform's Liberty files
  (``read_liberty -lib``); the simulation models in ``rtl/common/tech/sim`` are for simulation
  only (list ``rtl/common/tech/sim/sim_models.f``).

1R1W RAM ``vg_ram_1r1w``
------------------------

Parameters ``W``, ``DEPTH``, ``OREG``. One clock. Read latency ``1 + OREG``. A read of the address
being written in the same cycle returns the old word (callers forward where they need the new
one). Mapping: flops up to 4096 bits; ``W == 64`` and ``DEPTH == 128``: ``fakeregfile_128x64``;
otherwise above 4096 bits an elaboration error.

=================  ===  ====================================================
clk                in   clock
rst_n              in   active-low asynchronous reset of the read flag (the array has none)
we                 in   write
waddr[AW-1:0]      in   write address
wdata[W-1:0]       in   write word
re                 in   read
raddr[AW-1:0]      in   read address
rdata[W-1:0]       out  read word
=================  ===  ====================================================

``vg_ram_1r1w`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Latency in cycles: ``re`` and ``raddr`` presented in cycle n give ``rdata`` in cycle
n + 1 + ``OREG``; ``rdata`` holds until the next read has completed.

* Flop array: the read loads a data register from the array before the write of the same edge
  takes effect, so a read of the address being written returns the old word; ``OREG = 1`` adds
  an output register loaded in the cycle after the read.
* ``fakeregfile_128x64``: ``rclk`` and ``wclk`` both on ``clk``, ``wen_in = we``,
  ``ren_in = re``, ``wmask_in`` all ones (the Liberty file of this macro has a per-bit write
  mask; the wrapper always writes whole words). Output hold as for ``vg_ram_sp``: a hold
  register loads the macro output in the cycle after a read; ``OREG = 0`` selects the macro
  output in that cycle and the hold register otherwise, ``OREG = 1`` uses the hold register.
* Same-address read and write in one cycle on the macro: the simulation model returns the old
  word; the Liberty file does not define this case for the macro itself.
* Macro pin polarities (``wen_in``, ``ren_in``, ``wmask_in``) are taken as active high; the
  Liberty file does not state them.

Clock gate ``vg_clk_gate``
--------------------------

Latch-based integrated clock gate: the enable is captured by a latch transparent while
``clk_in`` is low, so ``clk_out`` never glitches. ``test_en`` forces the gate open (DFT).
Simulation uses a behavioural latch model; with ``VG_ASAP7`` defined (synthesis) the cell is the
ASAP7 integrated clock-gate cell ``ICGx1_ASAP7_75t_R``.

=================  ===  ====================================================
clk_in             in   free-running clock
en                 in   enable, from a register in the ``clk_in`` domain
test_en            in   DFT: force open
clk_out            out  gated clock
=================  ===  ====================================================

``vg_clk_gate`` implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Simulation (``VG_ASAP7`` not defined): a latch, transparent while ``clk_in`` is low, holds
  ``en || test_en``; ``clk_out = clk_in && latch``. The latch is intended; its Verilator
  ``LATCH`` warning is waived in ``lint/verilator_common.vlt``.
* ``VG_ASAP7`` defined: one ``ICGx1_ASAP7_75t_R`` (``CLK = clk_in``, ``ENA = en``,
  ``SE = test_en``, ``GCLK = clk_out``), a latch-based posedge clock-gate cell in the ASAP7
  sequential library. Synthesis reads that library, so the cell is a library cell.
* Latency: ``en`` registered at rising edge k of ``clk_in`` gates pulse k + 1 onward:
  ``clk_out`` has a pulse in the high phase after edge k + 1 exactly when ``en`` or ``test_en``
  was high during the low phase before it. A change of ``en`` while ``clk_in`` is high acts
  only from the next low phase on.
* The elaboration check of the whole design sees one latch per clock gate unless it defines
  ``VG_ASAP7``.

Gate control list modules ``vg_gcl_resolve``, ``vg_gcl_next``
--------------------------------------------------------------

Shared by the transmission selector's list config and cycle timer and by the stream gates of
psfp (psfp page, "Shared list modules"), with the time functions of
``rtl/include/vg_gcl_time.vh`` (``nadd``, ``tge``, ``tdiff``). They are datapath helpers, not
crossing or memory cells, and carry no bound checker of their own.

* ``vg_gcl_resolve`` (parameter ``LEAD_NS``, 1 to 999,999,999): the first ``base + k x cycle``
  at or after ``now + LEAD_NS``, without a divide (transmission selector page, "Resolution
  without a divide"); ``start`` one cycle, ``done`` one cycle 4 or 117 cycles later, result and
  ``past`` held until the next start.
* ``vg_gcl_next``: the next cycle start of a list (the standard's SetCycleStartTime): ``ld``
  loads ``S + OCT``, ``step`` (the next cycle) loads ``S + OCT + OCTE``, and from then on
  ``res`` is ConfigChangeTime when ``pend_ok``, ``cct_valid`` and ``CCT <= S + OCT + OCTE``,
  else ``S + OCT`` (``use_cct`` says which).
