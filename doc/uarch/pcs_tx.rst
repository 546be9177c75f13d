PCS transmit ``vg_pcs_tx``
==========================

Folder ``rtl/pcs_tx`` (file list ``rtl/pcs_tx/pcs_tx.f``), implementation constants in
``rtl/include/vg_pcs_impl.vh``, block and code definitions in ``rtl/include/vg_pcs.vh`` and
``rtl/include/vg_xgmii.vh``. The unit is the 64b/66b transmit PCS of 10GBASE-R and 25GBASE-R as
given in "Introduction to 10 Gigabit 64b/66b (Clause 49)" (sections "Code Groups", "Control Code
Table", "Transmit State Machine", "Scrambler/Descrambler" and "Gearbox"), with the transmit state
diagram, T_TYPE classification and constants of IEEE 802.3 Clause 49. The encoder and transmit
state machine run in ``clk_core``; an asynchronous block FIFO carries 66-bit blocks to
``clk_tx_pma``, where idle-block insertion, the scrambler, the scrambled-idle test pattern and the
66:64 gearbox run.

Ports
-----

=============================  ===  =====  ========================================================
port                           dir  width  meaning
=============================  ===  =====  ========================================================
**clocks and resets**
clk_core                       in   1      core clock
dp_rst_core_n                  in   1      datapath reset, ``clk_core``: encoder, FIFO write side,
                                           counters, crossing cells (core side)
rst_core_n                     in   1      register reset, ``clk_core``: ``PTX_CTRL`` (kept
                                           through a soft reset)
clk_tx_pma                     in   1      TX PMA clock
dp_rst_tx_pma_n                in   1      datapath reset, ``clk_tx_pma``
**TX line section, clk_core**
txfr_xgd                       in   64     internal XGMII data, lane n = bits [8n+7:8n]
txfr_xgc                       in   8      internal XGMII control, bit n for lane n
txfr_ts_mark                   in   1      this word carries the /S/ of a timestamped frame
ptx_col_en                     out  1      registered: the TX line section advances; the
                                           encoder registers ``txfr_*`` on this cycle
**timestamps, clk_core**
ptx_ts_valid                   out  1      one-cycle: the fields below belong to the next marked
                                           block, in marker order; high exactly
                                           ``VG_TSU_TX_REC_CYC`` + 2 cycles after the first core
                                           edge that follows the block's pop edge (records,
                                           below)
ptx_ts_phase                   out  7      bit position (0..62, even) in its PMA word of the
                                           first sync-header bit of the marked block
ptx_ts_idles                   out  8      idle blocks inserted by the PMA side while the marked
                                           block was in the FIFO (modulo 256)
ptx_ts_depth                   out  6      FIFO level (write side) when the marked block was
                                           written, not counting it
ptx_fifo_level                 out  6      registered write-side FIFO level, every cycle (for the
                                           time-stamp unit's egress estimate)
**PMA, clk_tx_pma**
pma_tx_data                    out  64     registered line word, bit 0 first on the line
**interrupts, clk_core**
ptx_irq_ev                     out  2      one-cycle pulses: [0] PCS_TX_UFLOW, [1] TX_ERR_BLOCK
**register bus, clk_core**
rb_req_pcs_tx                  in   1      request to this window
rb_wr                          in   1      write
rb_addr                        in   12     byte offset in the window
rb_wdata                       in   32     write data
rb_lock                        in   1      no lockable register in this window: not used
ptx_rb_ack                     out  1      one cycle after the request
ptx_rb_rdata                   out  32     read data with the ack, zero otherwise
ptx_rb_err                     out  1      with the ack: undefined offset
=============================  ===  =====  ========================================================

Structure
---------

::

   clk_core                                                  | clk_tx_pma
   txfr_* -> S0 lane classify -> S1 type and format select   |
             (ptx_col_en)                                    |
          -> S2 TX state machine, payload ------> block FIFO -+-> P0 read decision (pop / idle /
             (error block, counter)  (written  (16 x 82 bits) |    underflow error block), test
                                      directly)              |    pattern, scrambler, registered
   ptx_col_en <- level compare <- wr_level                   |
   ptx_ts_* <- hold, fixed time <- vg_cdc_handshake <- 2 pack +-- 4-entry staging <- P0 marked
                                                 slots       |     block: number, phase, idles,
                                                             |     depth
   marked-pop entries <---------- vg_cdc_sync2 <-------------+-- P0 marked-pop count (Gray)
   PTX_* counters <- vg_cdc_handshake (event deltas) <-------+-- P0 idle insert / underflow
   PTX_CTRL.TEST_PATTERN ----------- vg_cdc_sync2 ---------->+-> P0
   insertion count (Gray) <-------- vg_cdc_sync2 <-----------+-- P0
                                                             |  -> P1 shift by 0..62 and OR
                                                             |     with remainder -> pma_tx_data

Modules: ``vg_pcs_tx`` (top: column enable, crossings), ``vg_pcs_tx_en_flop`` (one registered
copy of the column enable), ``vg_pcs_tx_enc`` (S0..S2), ``vg_pcs_tx_pma`` (P0 read decision,
timestamp and event sources), ``vg_pcs_tx_scr`` (P0 test pattern, scrambler and the P0 block
register), ``vg_pcs_tx_gbx`` (P1), ``vg_pcs_tx_tsret``
(timestamp records to ``clk_core``), ``vg_pcs_tx_tsdly`` (their presentation at a fixed time
after the pop), ``vg_pcs_tx_evacc`` (event deltas to ``clk_core``),
``vg_pcs_tx_regs`` (register window and counters). Each module checks at elaboration the
parameters and implementation constants it depends on (an unmet check instantiates an
undefined module); next-state logic sits in combinational blocks apart from the registers;
control state has the asynchronous reset and datapath registers load only with their enables
(the gearbox remainder and the line word, which change in every cycle and must start from
zero, are reset).

Every stage holds only logic that needs the cycle: the internal XGMII word comes from the
framer's output register through one select level (the framer's fault stage, TX framer page),
so the encoder classifies it without an input register of its own;
the block of S2 is written into the FIFO array, which is its register; the FIFO's output
register feeds the read decision. Logic depth per stage (about two 32-bit adds fit in a
period): S0 8-bit compares per lane; S1 lane runs over eight lanes and the format and type
decision; S2 a 16-way AND-OR payload select, the state machine and the FIFO array write (data
fan-out to 16 entries); P0 a 6-bit level compare, a 3:1 block select, the test-pattern select
and an XOR of at most five inputs per bit; P1 a 32-position shift (five 2:1 levels) and an OR.

Encoder (``clk_core``)
----------------------

All core stages load on ``ptx_col_en`` only (each stage on its own registered copy, see below),
in lockstep with the TX line section; each stage has a valid bit that is low after the datapath
reset, so the FIFO takes no block until the first word has passed all stages. ``txfr_xgd``,
``txfr_xgc`` and ``txfr_ts_mark`` are the framer's output register, which also loads on
``ptx_col_en``, through the one select level of the framer's fault stage: S0 takes them as they
are, with no input register in front of it.

* S0 classifies each lane: data; a control character with a 7-bit 10GBASE-R code (/I/, /E/ and
  the six reserved codes 0x1c, 0x3c, 0x7c, 0xbc, 0xdc, 0xf7, mapped per the "Control Code Table"
  section); /S/; /T/; an ordered-set control (/Q/ 0x9c gives O code 0x0, the signal ordered set
  0x5c gives O code 0xF); or an invalid control octet. It registers the per-lane flags, the
  7-bit codes and the O codes with the word and its timestamp marker.
* S1 decides the T_TYPE (C, S, T, D, E) and the block format (one-hot over the fifteen control
  formats and the data block). Column conditions: four valid control characters (/E/ allowed);
  a valid ordered set (ordered-set control in the first lane of the column, data in the other
  three); /S/ in the first lane followed by data. Formats, as in the "Code Groups" section:
  0x1e eight valid control characters other than /E/; 0x2d control column then ordered set;
  0x33 control column then /S/ in lane 4; 0x66 ordered set then /S/ in lane 4; 0x55 two
  ordered sets; 0x78 /S/ in lane 0 and seven data octets; 0x4b ordered set then control column;
  0x87, 0x99, 0xaa, 0xb4, 0xcc, 0xd2, 0xe1, 0xff: /T/ in lane 0..7 with data before it and
  valid control characters (/E/ allowed) after it. /S/ anywhere but lane 0 or 4, an ordered set
  anywhere but the first lane of a column, an invalid control octet, /E/ in an otherwise valid
  0x1e word, or any other mixture is type E.
* S2 forms the 64-bit payload of the chosen format (the wiring of octets, 7-bit codes and O
  codes of each format, blank bits zero, selected by the one-hot format in an AND-OR) and runs
  the transmit state machine of IEEE 802.3 Clause 49 (states TX_INIT, TX_C, TX_D,
  TX_T, TX_E) on the T_TYPE of each block: TX_INIT and TX_C and TX_T go to TX_C on C, TX_D on S,
  TX_E on D, T or E; TX_D goes to TX_D on D, TX_T on T, TX_E on C, S or E; TX_E goes to TX_D on
  D, TX_C on C, TX_T on T, TX_E on S or E. Entering TX_C, TX_D or TX_T sends the encoded block;
  entering TX_E sends the error block (EBLOCK_T: type 0x1e, eight /E/ codes 0x1e). Every error
  block sent counts in ``PTX_ERR_BLOCKS`` and pulses ``ptx_irq_ev[1]`` (TX_ERR_BLOCK); this
  includes a word that is all /E/ (type E). TX_INIT is the reset state and has the transitions
  of TX_C; its LBLOCK_T (type 0x55, local-fault ordered set in both columns) is sent by the PMA
  side as the filler block until the first FIFO block after reset (see below). S2 has no block
  register: the block it sends (with its in-frame bit, marker, insertion count and level) is
  the FIFO write data, written into the FIFO array at the ``ptx_col_en`` edge that ends the
  cycle; only the state, the in-frame bit and the error event are S2 registers.

The FIFO entry (82 bits): [65:0] block (sync header [1:0], ``2'b10`` data, ``2'b01`` control;
payload [65:2] unscrambled); [66] in-frame after this block (set by a start block sent as
encoded, cleared by a terminate or control block sent as encoded, kept by data and error blocks,
so an error inside a frame keeps the frame open); [67] timestamp marker (passed with the word's
block whatever its type); [75:68] PMA insertion count sampled when the block is written;
[81:76] write-side level when it is written.

Block FIFO and ``ptx_col_en``
-----------------------------

``vg_async_fifo`` with ``W = 82``, ``AW = 4`` (16 blocks), write side ``clk_core``/
``dp_rst_core_n``, read side ``clk_tx_pma``/``dp_rst_tx_pma_n``. The FIFO is written on every
``ptx_col_en`` cycle once S1 holds a block (S2 forms it in that cycle). ``ptx_fifo_level``,
the FIFO entry's depth field and ``PTX_STATUS`` carry the 5-bit level zero-extended to 6 bits.

Size (both configurations): the column enable keeps ``wr_level``, which is never below the
true level, at ``VG_PTX_COLEN_HI`` = 12 or less at either speed, so the FIFO never holds more
than 12 blocks; 16 is the next power of two (the Gray pointers need one). The latency of a block
is set by the level the two controls hold (below), not by the size: 32 entries only added
flops (16 x 82 of them). The sensor port runs the same marks at 10G, where the core is always
the faster clock and the level sits at the column-enable mark; a lower mark for a 10G-only
block would save about 2 blocks (5 core cycles) of latency against the offsets below, which
differ at 10G, and is not made.

``ptx_col_en`` is a register: high in the next cycle when ``wr_level`` plus the push of this
cycle is below ``VG_PTX_COLEN_HI = 12``. The level therefore never exceeds 12 and the FIFO never
fills. At 25G (core 390.625 MHz, block rate 390.625 Mblock/s) ``ptx_col_en`` stays high unless
the core clock is the faster one; at 10G (156.25 Mblock/s) it is high on about 2 cycles in 5.

Two controls hold the level, each from its own side's view of it:

* the PMA side inserts an idle block between frames while ``rd_level`` is below
  ``VG_PTX_LOW_MARK = 3`` (PMA clock the faster one, or equal);
* the core side holds the TX line section for a cycle when ``wr_level`` plus the push reaches
  ``VG_PTX_COLEN_HI`` (core clock the faster one; always at 10G).

``wr_level`` is above the true level by the pops it has not seen yet: the read pointer's
register (one PMA edge), the two synchronizer flops and the level register (three core edges),
2 to 4 blocks at 25G. ``rd_level`` is below it by the pushes not yet seen: the write pointer's
register, two synchronizer flops and the level register, 2 to 3 blocks at 25G. The level also
swings by about one block over the 33-slot gearbox pattern (32 pops in 32 PMA cycles, then
none, against one push per core cycle). With equal clocks the level stays where the low mark
left it after reset (the read side starts popping at ``rd_level`` 3): a true level of about 5
to 6 blocks, ``wr_level`` 8 to 9 (the ``PTX_STATUS`` figures printed by
``make test-tx_ct_latency``). With the PMA clock faster the low mark keeps it there. Only with
the core clock faster does the level rise, until ``ptx_col_en`` holds it at about
``VG_PTX_COLEN_HI`` minus 4 or 5: a true level of about 7 to 8 blocks.

Sizing of ``VG_PTX_COLEN_HI``: the two controls must never act in the same state, since an idle
block inserted while the core is held is a block slot lost for the frames (the line rate
target). With the offsets above added in their worst combination: the core is held only at a
true level of at least 12 - 4 - 1 (push) = 7, where ``rd_level`` is at least 7 - 3 - 1 (swing)
= 3, one block above the 2 at which idles are inserted; idles are inserted only at ``rd_level``
2 or less, a true level of at most 2 + 3 + 1 = 6, where ``wr_level`` plus the push is at most
6 + 4 + 1 = 11, one below ``VG_PTX_COLEN_HI``. A lower mark would leave no margin on one side;
every block above it adds one core cycle to the latency of every block while the core clock is
the faster one (see "Latencies"), so the mark is no higher than that. ``vg_pcs_tx`` checks at
elaboration that ``VG_PTX_COLEN_HI - VG_PTX_LOW_MARK`` is at least ``VG_PTX_MARK_GAP = 9``
(4 + 3 + 1 + 1 from the offsets above).

Round trip of the level feedback: a push at a ``ptx_col_en`` edge is visible to the read side
three PMA edges later (write-pointer register, two synchronizer flops; the FIFO's output
register loads at the third), a pop is seen in ``wr_level`` four core edges after it
(read-pointer register, two synchronizer flops, level register), and ``col_en_next`` is
registered once more: about 8 cycles, about 8 blocks at 25G. The depth of the TX line section
does not add to it: every stage holds on a low ``ptx_col_en`` and S2 writes the FIFO in the
cycle of the enable, so no words are in flight between the decision and the FIFO. Held at a
true level of about 7 to 8 blocks, the read side cannot run empty while the core is the faster
clock; the low mark covers the other direction (the drift inside a frame is below one block:
200 ppm over a 9216-octet frame of 1152 blocks is 0.23 blocks).

``ptx_col_en`` is registered and replicated: five ``vg_pcs_tx_en_flop`` registers load the same
next value (``col_en_next``) and reset to 0 with ``dp_rst_core_n``, so they are equal in every
cycle. One drives the port (the TX framer, whose output register loads on it), one each the
encoder stages S0 and S1 (about 165 and 150 flop enables), one the S2 state registers, and one
the FIFO write (``wr_en``, the write pointer and
the level that feeds ``col_en_next``). The copies are separate modules so that synthesis keeps
them apart (identical flops would be merged): synthesis must keep the hierarchy of every
module named ``vg_pcs_tx_en_flop*`` (the module carries the ``keep_hierarchy`` attribute). The
behaviour is that of one register.

PMA side (``clk_tx_pma``)
-------------------------

A slot counter runs 0..32: slots 0..31 carry a block, slot 32 carries none (66 x 32 = 64 x 33
bits). The gearbox phase of slot k is 2k.

P0 and P1 are the two register stages from the FIFO output register to the line.

* P0 read decision, in each block slot: if the last block taken from the FIFO ended outside a
  frame (entry bit 66 low, or no block yet) and ``rd_level`` is below
  ``VG_PTX_LOW_MARK = 3``, insert an idle block (type 0x1e, eight /I/ codes) without popping,
  count it (``PTX_IDLE_INSERTS``) and increment the 8-bit insertion count; while no FIFO block
  has been read since reset the inserted block is LBLOCK_T instead and is not counted, and the
  first block is read only in slot 0 (LBLOCK_T in the slots before it, whatever the level), so
  that the block with push index i after a datapath reset leaves in slot i mod 32 until the
  first idle insertion: the time-stamp unit's phase prediction is exact from the first
  timestamped frame on (time-stamp unit page, "TX egress estimate"). Else, if
  the FIFO is empty inside a frame, send the error block EBLOCK_T and count an underflow
  (``PTX_UNDERFLOWS``, interrupt PCS_TX_UFLOW); the in-frame state stays set, so every empty
  slot until the frame's /T/ gives an error block. Else pop the FIFO head. A popped marked
  block gives a timestamp record: phase 2k, idles = insertion count now minus the count in the
  entry, depth from the entry. The decision and the selected block are combinational from the
  FIFO's output register, its registered levels and the P0 state; the block is registered
  only after the scrambler, in the same stage.
* P0 then selects the idle block when ``PTX_CTRL.TEST_PATTERN`` (synchronized by
  ``vg_cdc_sync2``) is set (scrambled-idle test pattern; the FIFO is still read so that the core
  keeps its cadence), then scrambles the 64 payload bits with G(x) = 1 + x^39 + x^58, one block
  per slot, in parallel form: out[i] = in[i] ^ s[i-39] ^ s[i-58], where s[] are the scrambled
  bits, taken from the 58-bit state of earlier blocks for negative indices and substituted once
  more inside the block (at most five inputs per output bit). The sync header passes
  unscrambled. The state holds the last 58 scrambled bits and advances only in block slots.
* P1 shifts the 66-bit scrambled block left by its phase (0..62, even) into a 128-bit word, a
  logarithmic shifter of five 2:1 levels (by 2, 4, 8, 16 and 32), and in a block slot registers
  ``pma_tx_data`` = shifted[63:0] OR remainder and remainder = shifted[127:64] (phase + 2 bits
  used); in slot 32 ``pma_tx_data`` = remainder (64 bits) and the remainder clears. The barrel
  shift has this stage to itself; the OR adds one gate level.

BASE-R FEC
----------

With ``HAS_FEC`` the unit holds the FEC encoder ``vg_fec_enc`` (``doc/uarch/fec.rst``) after the
P0 register. ``PTX_CTRL.FEC_EN`` (quasi-static, changed only under ``MAC_CTRL.SOFT_RST``) crosses
to ``clk_tx_pma`` through ``vg_cdc_sync2``; while it is set the P1 line register of
``vg_pcs_tx_gbx`` takes the encoder's FEC word instead of the gearbox word and the gearbox
remainder holds zero. Everything before P1 (FIFO, read decision, idle insertion, test pattern,
scrambler, slot pattern, timestamp records and column enable) is unchanged; the record phase is
the bit position of the block's first bit: 2k without FEC, k with FEC. ``ptx_fec_en``
(``clk_core``) gives the register level to the time-stamp unit. With FEC off the encoder's
registers hold.

Latencies
---------

By construction (stage counts):

* Core: a word on ``txfr_xgd`` in a ``ptx_col_en`` cycle is in S0 at the edge ending that cycle,
  in S1 at the next ``ptx_col_en`` edge, and S2 writes its block into the FIFO at the one after
  (two ``clk_core`` cycles from the S0 edge to the write edge at 25G, about five at 10G).
* FIFO: ``rd_empty`` falls 3 (sometimes 4) ``clk_tx_pma`` edges after the write; a block then
  waits behind the blocks already stored: with equal clocks or the PMA clock faster the true
  level is about 5 to 6 blocks (set by the low mark, see above), with the core clock faster
  about 7 to 8 (set by ``VG_PTX_COLEN_HI``). ``ptx_ts_depth`` reports the level the marked
  block found.
* PMA: a block popped at a P0 edge is scrambled and registered at that edge and is in
  ``pma_tx_data`` one ``clk_tx_pma`` edge later (P1); its first bit is at bit
  ``ptx_ts_phase``.

Cut-through express latency budget, gateway at 25G (the requirement: at most 32 core cycles from
the first AXI4-Stream beat to the first 66-bit block), edge to edge, in ``clk_core`` cycles:

==============================================  ==================  ===========================
step                                            cycles              source
==============================================  ==================  ===========================
host edge of the first beat to the first edge   12 to 14            TX queue manager page
that samples ``txq_exp_valid`` with the sof                         (tsel's cycle included)
word (txq, tsel)
to the first ``txmm_valid`` with it (txmm)      2                   TX MAC merge page
to the first /S/ word on ``txfr_xgd`` (txfr)    4                   TX framer page
to the FIFO write of the start block (S0, S1,   2                   this page
S2)
FIFO write to the pop (crossing, blocks ahead)  about 5.5 to 6.5    this page, equal clocks;
                                                                    1 to 2 more with the core
                                                                    clock faster
pop to the PMA edge that samples the word with  1.94 (2 PMA edges)  this page
its sync header (P0, P1)
**total, design**                               **27.5 to 30.5**
==============================================  ==================  ===========================

Measured by ``make test-tx_ct_latency`` (host edge of the first beat to the PMA edge that samples
the word with the start block's sync header, 48 frames on an idle line at every clock phase,
``TXQ_CT_THRESH`` one line, equal clocks; on the RTL of fb5f7b5): seed 1 27.63 to 29.11 cycles
(average 28.28),
seed 2 27.63 to 29.35 (average 28.46), seed 3 27.48 to 28.93 (average 28.26); the
``PTX_STATUS`` level read before each frame was 8 to 9 blocks. The target is met at equal
clocks; no make target runs that test with the core clock faster, where the design estimate
above is 1 to 2 cycles more.

Crossings
---------

=========================  ====================  =============================================
signal                     cell                  notes
=========================  ====================  =============================================
blocks                     vg_async_fifo         82 bits, 16 entries
PTX_CTRL.TEST_PATTERN      vg_cdc_sync2          quasi-static level
PMA insertion count        vg_cdc_sync2 (8)      Gray coded, changes by one per PMA cycle
timestamp records          vg_cdc_handshake      49 bits: two 24-bit records and a second-valid
                                                 bit, after a 4-entry ``vg_sync_fifo``
marked-pop count           vg_cdc_sync2 (3)      Gray coded, one step per marked block
event deltas               vg_cdc_handshake      three 16-bit deltas (idle inserts, underflows,
                                                 timestamp record drops)
=========================  ====================  =============================================

Event deltas: the PMA side accumulates idle insertions, underflows and timestamp record drops
in three 16-bit saturating accumulators; whenever the handshake source is ready and an
accumulator is non-zero it sends all three and restarts them from the events of that cycle.
The core adds each delta to its 32-bit saturating counter and pulses ``ptx_irq_ev[0]`` when an
underflow delta is non-zero (one pulse per delta word, not per underflow).

Timestamp records: ``ptx_ts_idles`` is the insertion count at the pop minus the count the core
saw (through ``vg_cdc_sync2``, about three ``clk_core`` cycles late) when the block was written,
so an idle inserted within that delay before the write is counted as ahead of the block.
``ptx_ts_depth`` is ``wr_level``, which is never below the true level (it can be high by the
read-pointer crossing delay). Records enter a 4-entry staging FIFO; two pack slots take one
record per cycle from it while the handshake is busy, and each handshake word (one per about 12
cycles) carries both slots, so two records cross per handshake cycle, more than one marked block
per about 10 blocks (back-to-back minimum-size frames, all timestamped, at 25G). The core side
receives the two records of a word in consecutive cycles. A record that finds
the staging FIFO full (the return handshake busy with earlier records) is dropped; each drop is
a one-cycle event in ``clk_tx_pma`` that crosses with the other event deltas and counts in
``PTX_TS_DROPS``. By the rates above a drop needs marked blocks less than about 6 PMA cycles
apart on average, which frames of 64 octets or more do not give. A dropped record is missing
from ``ptx_ts_valid``: the records that follow it then pair with the wrong marked blocks in
marker order, so software must treat a non-zero ``PTX_TS_DROPS`` as invalidating the TX
timestamps taken since it was last read.

Record presentation (``vg_pcs_tx_tsdly``): the handshake return takes a variable time (the
pack slots, a busy handshake), so the core side presents each record at a fixed time after
its block's pop instead, for the time-stamp unit to time the pop. The P0 edge that pops a marked
block steps a 3-bit marked-pop count, whose Gray copy is registered at that edge; each record
carries the count its block made. ``vg_cdc_sync2`` brings the Gray count to ``clk_core``, where
the value of a free-running 8-bit cycle counter in the cycle in which a step comes out of the
second flop is kept in the entry (one of eight) of the new count. Arriving records wait in an
8-entry ``vg_sync_fifo``; the head leaves when its entry is ``VG_TSU_TX_REC_CYC`` = 40 cycles old,
and ``ptx_ts_valid`` is registered from that: high 42 cycles after the first core edge that
follows the pop edge, so the pop edge lies 42.5 cycles before the start of the
``ptx_ts_valid`` cycle (+-``T_c/2``), at either speed and whatever the FIFO level, the idles
inserted and the return's own delay. The return's latency is below the delay: a record waits
at most for one handshake cycle in progress (about 12 cycles) and its own (about 12, then two
synchronizer edges and the unpack), about 30 cycles (a design estimate). The bound checker
``vg_pcs_tx_tsdly_sva`` (every top-level build) asserts that every record is taken at most
``VG_TSU_TX_REC_CYC`` + 1 core edges after the first core edge that follows its pop, and that
it is presented 42 cycles after that edge; with back-to-back 64-octet frames, all timestamped,
at -100 and +100 ppm, the worst return measured was 8 core cycles at 25G and 12 at 10G
(``make test-ptp_ts_ret_25g``, ``make test-ptp_ts_ret_pma_fast_25g``, ``make
test-ptp_ts_ret_10g``, ``make test-ptp_ts_ret_pma_fast_10g``, seed 1, on the RTL of ed9f045).
A head that arrives later than the delay leaves at once and its time is late by
the excess. The hold never fills: marked blocks are at least eight blocks apart (7.7 core
cycles at 25G), so at most six are in the delay and the return. A synchronizer flop that
resolves late (a pop close to a core edge, in silicon only) makes that record one cycle late.
The records keep ``ptx_ts_depth`` and ``ptx_ts_idles``; the time-stamp unit no longer needs
them.

Register window (0x1000)
------------------------

=======  ================  ====  ============================================================
offset   name              acc   implementation
=======  ================  ====  ============================================================
0x000    PTX_CTRL          RW    [0] TEST_PATTERN, [1] FEC_EN (``HAS_FEC`` only), reset by
                                 ``rst_core_n``
0x004    PTX_STATUS        RO    [7:0] ``wr_level`` (0..32)
0x010    PTX_ERR_BLOCKS    RC    error blocks sent by S3
0x014    PTX_IDLE_INSERTS  RC    idle blocks inserted by P0 (deltas from the PMA side)
0x018    PTX_UNDERFLOWS    RC    underflows inside a frame (deltas from the PMA side)
0x01C    PTX_TS_DROPS      RC    timestamp records dropped at a full staging FIFO (deltas
                                 from the PMA side)
=======  ================  ====  ============================================================

Counters are 32 bits, saturate, clear on ``dp_rst_core_n`` and on a write (a delta arriving in
the cycle of the write is kept: the counter takes the delta). The ack is registered, one cycle
after the request; other offsets give ``ptx_rb_err``.
