Time-stamp unit ``vg_tsu``
==========================

Folder ``rtl/tsu`` (file list ``rtl/tsu/tsu.f``), implementation constants in
``rtl/include/vg_tsu_impl.vh``, register offsets and fields in ``rtl/include/vg_regmap.vh``
(window 0xA). The unit runs the PTP clock of IEEE 1588 (seconds, nanoseconds and a fraction,
with a frequency trim, a set and an atomic signed step), drives the PTP time bus, the PPS
output and the capture input, predicts the egress time of the word in the framer's PTP stage,
computes the two-step TX timestamp from the PCS TX phase return, writes TX completions into an
asynchronous FIFO towards ``m_axis_cpl`` and computes the RX timestamp of every start of frame
from the rate-adapter depth and the gearbox phase. Everything runs in ``clk_core`` except the
read side of the completion FIFO (``clk_host``).

Time reference points
---------------------

All TX and RX timestamps name the 66-bit block that carries the /S/ of the frame (for a start
in lane 0 it also holds the SFD or SMD octet; for a start in lane 4 the SFD is in the next
block, one block time later). UI is a 64th of the nominal PMA word period: 2.56/66 ns at 25G,
6.4/66 ns at 10G; ``T_p`` = 64 UI is the nominal PMA period, ``T_b`` = 66 UI the block time
(2.56 ns, 6.4 ns), ``T_c`` = 2.56 ns the nominal core period.

* TX departure: the time of the ``clk_tx_pma`` edge at which the SerDes takes from
  ``pma_tx_data`` the word that holds the block's first sync-header bit (the edge after the
  one that registers the word), plus b UI, b the bit position of that bit in the word.
* RX arrival: the time of the ``clk_rx_pma`` edge at which pcs_rx registers (its R0 stage) the
  PMA word that holds the block's first sync-header bit, plus p UI, p its bit position.
* PTP time of an instant: the value ``tsu_time_*`` holds in the core cycle that contains the
  instant, plus the increment times the elapsed part of that cycle. The value shown in a
  cycle is the time of the edge that starts the cycle.

TX timestamps carry ``TSU_EGRESS_LAT`` added, RX timestamps ``TSU_INGRESS_LAT`` subtracted
(the PMA/PMD delays outside the block).

Ports
-----

=============================  ===  =====  ========================================================
port                           dir  width  meaning
=============================  ===  =====  ========================================================
**clocks and resets**
clk_core                       in   1      core clock
rst_core_n                     in   1      register reset: registers, PTP clock, PPS, capture
                                           (a soft reset does not disturb the time)
dp_rst_core_n                  in   1      datapath reset: TX and RX timestamp state,
                                           completion FIFO write side
clk_host                       in   1      host clock
dp_rst_host_n                  in   1      datapath reset, completion FIFO read side
**configuration**
pwr_speed_25g                  in   1      word and bit times of the active speed
**PTP time bus**
tsu_time_sec                   out  48     seconds, registered
tsu_time_ns                    out  30     nanoseconds below 10^9, registered
tsu_time_step                  out  1      registered: first cycle of a set or stepped time
**timing**
pps_out                        out  1      registered, high for ``TSU_PPS_WIDTH`` cycles from
                                           the first cycle of every new second
capture_in                     in   1      asynchronous level
**TX line section**
ptx_col_en                     in   1      the TX line section advances (pcs_tx port copy)
ptx_fifo_level                 in   6      registered PCS TX FIFO write-side level (below)
txfr_ts_mark                   in   1      the word on ``txfr_xgd`` carries a marked /S/
tsu_tx_egress_sec              out  48     egress estimate of the word in the PTP stage
tsu_tx_egress_ns               out  30
tsu_tx_egress_fns              out  16     fraction in 2^-16 ns
txfr_ts_req                    in   1      SFD/SMD-S word of a timestamped frame in the PTP
                                           stage
txfr_ts_cmd                    in   2      its command (two-step, one-step or origin)
txfr_ts_id                     in   8      its ID
txfr_ts_pmac                   in   1      MAC of the request or the end
txfr_ts_end                    in   1      that MAC's timestamped frame has ended
txfr_ts_status                 in   2      ``VG_TXTS_*`` with the end
ptx_ts_valid                   in   1      phase return record, ``VG_TSU_TX_REC_CYC`` + 2 core
                                           cycles after the first core edge that follows the
                                           marked block's pop edge (PCS transmit page)
ptx_ts_phase                   in   7      bit position of the marked block's first bit
                                           (0..62 even; with FEC 0..31, the slot)
ptx_fec_en                     in   1      ``PTX_CTRL.FEC_EN`` (quasi-static level)
ptx_ts_idles                   in   8      idle blocks inserted ahead of it (not used)
ptx_ts_depth                   in   6      write-side level when the marked block was written
                                           (not used)
**RX line section**
ra_col_en                      in   1      RX word valid on ``ra_xgd``/``ra_xgc``
ra_xgd                         in   64     data
ra_xgc                         in   8      control
ra_sof_depth                   in   8      FIFO delay of the word carrying /S/, core cycles
                                           (rate-adapter page)
ra_sof_phase                   in   7      gearbox phase of that /S/ block (with FEC: the
                                           FEC decoder's arrival code)
prx_fec_en                     in   1      ``PRX_FEC_CTRL.FEC_EN`` (quasi-static level)
rxm_ts_take                    in   1      the last /S/ started a frame of MAC ``rxm_ts_pmac``
rxm_ts_pmac                    in   1
tsu_rx_ts_exp                  out  80     RX timestamp of the express MAC (sec [79:32], ns)
tsu_rx_ts_pre                  out  80     RX timestamp of the preemptable MAC
tsu_rx_ts_en                   out  1      ``TSU_CTRL.RX_TS_EN``
**completions, clk_host**
m_axis_cpl_tvalid              out  1      completion valid
m_axis_cpl_tready              in   1
m_axis_cpl_tdata               out  96     timestamp [79:0], ID [87:80], status [95:88]
m_axis_cpl_tlast               out  1      constant 1
**events**
tsu_irq_ev                     out  2      [0] CPL_OVERFLOW, [1] TSU (capture or overrun)
tsu_st_valid                   out  1      statistics event: a completion dropped
tsu_st_len                     out  14     0
tsu_st_class                   out  3      0
tsu_st_flags                   out  16     ``VG_STS_CPL_DROP`` (the statistics unit counts it)
tsu_st_vec                     out  8      0
**register bus**
rb_req_tsu                     in   1      request to this window
rb_wr, rb_addr, rb_wdata       in          as on the interface page
rb_lock                        in   1      configuration lock (``TSU_EGRESS_LAT``,
                                           ``TSU_INGRESS_LAT``)
tsu_rb_ack                     out  1      one cycle after the request
tsu_rb_rdata                   out  32
tsu_rb_err                     out  1      undefined offset, a value out of range, or a write to
                                           a locked register
=============================  ===  =====  ========================================================

Structure
---------

::

   rb_* -> vg_tsu_regs -> increment, set, offset, PPS width, latencies, control
   vg_tsu_clk:   sec/ns/frac register, parallel candidates -> tsu_time_*, PPS
   vg_tsu_cap:   capture_in -> vg_cdc_sync2 -> edge -> time minus delay -> TSU_CAP_*
   vg_tsu_txest: ptx_fifo_level, pop tracker, phase prediction -> six stages -> tsu_tx_egress_*
   vg_tsu_txts:  txfr_ts_req/mark/end, ptx_ts_* -> per-MAC entries -> two-step time
                 (vg_tsu_txcalc) -> completion word -> vg_async_fifo -> m_axis_cpl (clk_host)
   vg_tsu_rxts:  ra_* /S/ -> four stages -> result -> rxm_ts_take -> tsu_rx_ts_*
   vg_tsu_txcalc: departure time from a level sample (estimate) or a record time (two-step)
   vg_tsu_tnorm: time plus a signed offset, normalized (txcalc, rxts, cap)
   vg_tsu_cmul:  product with a constant as shifts and adds

Each module checks at elaboration the constants it depends on (an unmet check instantiates an
undefined module); next-state logic sits in combinational blocks apart from the registers;
control state has the asynchronous reset and datapath registers load only with their enables.
Delays are added in one fixed-point format: signed nanoseconds with 16 fraction bits
(``VG_TSU_DW`` = 40 bits); a count of unit intervals is turned into nanoseconds by a
constant multiply written as shifts and adds over the set bits of ``VG_TSU_UI25_Q24``
(2.56/66 ns in 2^-24 ns, rounded), and at 10G by 2.5 times that (one shift left plus one
shift right). No divide, modulo or variable multiply is used.

PTP clock (``vg_tsu_clk``)
--------------------------

State: seconds (48 bits), nanoseconds (30 bits, below 10^9), fraction (32 bits, 2^-32 ns),
reset to zero by ``rst_core_n`` only. The increment is ``TSU_INCR`` (8 bits of nanoseconds,
24 bits of fraction in 2^-24 ns, placed at bits [31:8] of the 32-bit fraction add); its reset
value 0x028F5C29 is 2.56 ns within 2^-24 ns.

Every cycle the clock adds the increment. To fit one 2.56 ns period the carry chain is cut by
precomputation: a registered adder constant ``A`` (the increment's nanoseconds, plus the signed
offset in the cycle of a step) is expanded one cycle ahead into eight registered 33-bit
two's-complement constants ``A + c + j 10^9`` (c = 0, 1; j = -1, 0, +1, and -2 for a step); the
clock stage adds each to the nanoseconds in parallel with the 32-bit fraction add, then the
fraction carry selects the ``+1`` set and the signs (bit 32) select one result (carry into
seconds, none, borrow from seconds; two carries only in a step). With both nanosecond values
below 10^9 the raw sum ``ns + A + c`` of a step lies in [-(10^9 - 1), 2 10^9 + 255], so its
candidate ``raw - 2 10^9`` reaches -3 10^9: 33 bits hold every candidate's sign. The seconds use
four parallel 48-bit adds with registered constants (-1, 0, +1 in normal counting; the offset
seconds minus one, plus zero, one or two in a step cycle). No select precedes an adder: the
stage depth is one 48-bit add and the selects (fraction carry, three sign levels, the set).
Selecting the constant by the fraction carry before the nanosecond add, and the seconds constant
before the seconds add, put three adds in series (fraction, nanoseconds, seconds), a path at -9
ps in the gateway synthesis at the slow corner.

* Set (``TSU_CMD.SET``): in the third cycle after the write's request the time becomes
  ``TSU_SET_*`` with fraction zero and ``tsu_time_step`` is high in that cycle.
* Step (``TSU_CMD.STEP``): in the third cycle after the request the time becomes the previous
  cycle's time plus the increment plus the signed offset (``TSU_OFS_*``: magnitude below 10^9
  ns in the nanoseconds register, ``TSU_OFS_SEC_HI.NEG`` for the whole offset), with the carry
  or borrow into seconds in the same cycle; ``tsu_time_step`` is high in that cycle. A set and
  a step in one write: the set wins.
* Timestamps near a step or set: a TX or RX timestamp whose reference point is less than 71 ns
  (25G) or 103 ns (10G) before a step or set may be in the time scale after it (its time is
  computed after the step from a record of the earlier departure or arrival).
* Frequency trim: a write of ``TSU_INCR`` is used from the second cycle after the request on
  (the constant expansion takes one cycle). It does not raise ``tsu_time_step``.
* Read: a read of ``TSU_TIME_NS`` returns the nanoseconds of one cycle and latches the
  seconds and the fraction of that same cycle; ``TSU_TIME_SEC_LO``, ``TSU_TIME_SEC_HI`` and
  ``TSU_TIME_FRAC`` return the latched values (0 after the register reset, before the first
  such read). Software reads ``TSU_TIME_NS`` first.
* PPS: in the cycle in which the seconds advance by normal counting (not by a set or step)
  ``pps_out`` is loaded high if ``TSU_CTRL.PPS_EN``, and a down-counter loads
  ``TSU_PPS_WIDTH`` (0 acts as 1); the output stays high for that many cycles. So
  ``pps_out`` is high from the first cycle whose time bus shows the new second; the rollover
  instant lies within one increment before that cycle's start edge.

Capture input (``vg_tsu_cap``)
------------------------------

``capture_in`` passes ``vg_cdc_sync2`` (two flops); a register holds the last synchronized
level and the edge select ``TSU_CTRL.CAP_EDGE`` (0 off, 1 rising, 2 falling, 3 both) qualifies
a change. Delay: a change before core edge ``E1`` is taken by the first flop at ``E1`` (or one
edge later when it resolves late), by the second at ``E1 + T_c``; the change is seen in the
cycle after that edge and the time register value of that cycle, ``PTP(E1 + T_c)``, is taken
at its end. The capture register stores that value minus two increments (``2 x TSU_INCR``, a
shift), ``PTP(E1 - T_c)``. The change happened within the cycle before ``E1`` when the first
flop resolved it at ``E1``, or within the cycle before that when the flop resolved late and
``E1`` is the edge after the one that first saw it, so the stored time is the middle of the
two possible cycles (+-1 ``T_c``). The subtraction and the borrow into seconds take two more
cycles (``vg_tsu_tnorm``). A capture while ``TSU_STATUS.CAP_VALID`` is set is not stored: it
sets ``CAP_OVERRUN``. Each stored capture and each overrun pulses ``tsu_irq_ev[1]``. Software
reads ``TSU_CAP_*`` and writes 1 to ``CAP_VALID`` to free the register.

TX egress estimate (``vg_tsu_txest``)
-------------------------------------

``ptx_fifo_level`` (pcs_tx, registered): in cycle u it is the FIFO level after the pushes up
to the edge ``U`` that starts cycle u, with the read pointer as the write side saw it in the
previous cycle, so it counts every pop before ``U - 3 T_c`` and none after (the read pointer
register is sampled by the first synchronizer flop at ``U - 3 T_c``; the second flop, the
``wr_level`` register and this register follow). Derivation of the departure of a block that
is pushed later:

* Pops happen at ``clk_tx_pma`` edges in slots 0..31 of the 33-slot pattern (slot 32 has
  none); a block popped in slot k at edge ``e`` is scrambled and registered at ``e`` (P0),
  put on ``pma_tx_data`` at ``e + T_p`` (P1), taken by the SerDes at ``e + 2 T_p``, and its
  first bit is at bit 2k. Departure = ``e + 2 T_p + 2k UI``.
* 25G, free sample: counted from the first PMA edge after the cut ``U - 3 T_c`` (on average
  ``T_p / 2`` after it; this is the quantization of the level, +-``T_p/2``), the block's pop
  edge comes after ``n`` earlier pops, ``n`` being the level plus the blocks still to be
  pushed before it, and after ``s32`` = [k < n] slot-32 edges (the earlier pops are the slots
  k-1, k-2, ..., going back across slot 32 when k < n; ``n`` stays below 32). When k = n the
  edge just before the first uncounted pop is the slot-32 edge, which can lie on either side
  of the cut: the first pop then comes on average ``T_p`` after the cut (+-``T_p``), and the
  formula adds 32 UI more. Departure = ``PTP(U) - 3 T_c + UI x (64 (n + s32 + 2) + 32 + 32
  [k = n] + 2k)``.
* 10G, pop reference: the core clock is 2.4 times the PMA clock and the level steps by one at
  each pop, so the unit finds the last pop the level shows: in cycle u a level below
  ``level(u-1) + push(u-1)`` shows a pop at an edge in ``[U - 4 T_c, U - 3 T_c)``, that is at
  ``U - 3.5 T_c`` +-``T_c/2``. With ``a`` the cycles since the cycle that showed it (0 to 7,
  saturating), that pop was at ``PTP(U) - (a + 3.5) T_c``; the level counts exactly the
  blocks left after it. The block's pop is then the ``n + 1``-th pop after it, with one more
  PMA edge when the slot-32 edge lies between, which is the case when k <= n (the reference
  was slot ``k - n - 1`` modulo the pattern). Departure = ``PTP(U) - (a + 3.5) T_c + UI x
  (64 (n + s32 + 2) + 64 + 64 [k = n] + 2k)``. The k = n case is exact here: the last event
  before the cut is always the slot-31 pop. The 10G level does not reach the PMA side's low
  mark (the core writes far faster than the PMA reads, so the level sits at
  ``VG_PTX_COLEN_HI``), so no idle block is inserted between the reference and the block.

The PTP stage is ``VG_TXFR_PTP_LEAD`` (L) column enables ahead of ``txfr_xgd``; a word on
``txfr_xgd`` is in S0 after the enable that ends that cycle, in S1 after the next one and is
written into the FIFO at the third. A word in the PTP stage therefore is written at the
``L + 3``-th enable edge, with ``L + 2`` words ahead of it still to be written. The estimate
uses the inputs of cycle ``t - 6`` for the output register loaded at the edge that starts
cycle t, so the word in the PTP stage in cycle t had ``L + 3 + c`` enables to go in cycle
``t - 6``, c the number of cycles among ``t - 6 .. t - 1`` with ``ptx_col_en`` high; hence
``n = ptx_fifo_level + L + 2 + c``. Adding c to both n and k adds exactly ``c T_b`` to the
formula through the gearbox (n + c stays below 32; when k + c passes 31 the slot-32 edge adds
64 UI and the slot wraps by -64 UI), so the pipeline computes with c = 0 and adds ``c T_b``
where each enable becomes known. With BASE-R FEC the k term is k UI: a late block adds 65 UI,
and the one late block that moves the slot from 31 to 0 adds 32 UI more (the slot-32 edge,
+64 UI, against the wrap, -32 UI: the parity word). The pipeline registers, with the sample,
the number ``32 - k0`` of late blocks to that crossing (only k0 >= 26 can cross, c being at
most 6) and adds the 32 UI with the block that reaches it: with the c1 blocks in E4, and
through the step delays of E5 and E6, which are chosen from registered bits (the crossing at
the first or second block of the stage, decided a cycle earlier) among constants, so the
late enables still only select. The two latest enables (cycles t-2 and t-1) are known only in the
cycle of their stage: each stage forms its sum with and without one block time and the live
enable only selects (``vg_tsu_tnorm``), so no adder lies on the path from ``ptx_col_en``.

==========  ====================================================================================
stage       work (cycle relative to the output cycle t)
==========  ====================================================================================
E1 (t-6)    registers ``PTP``, ``n0 = level + L + 2``, ``k0 = k_base + push count + L + 2``,
            ``H`` (half core cycles to the reference: 6 at 25G, ``2a + 7`` at 10G)
E2 (t-5)    ``s32 = k0 < n0``, UI count ``X = {n0 + s32 + 2, k0, 0} + cut + edge [k0 = n0]``
            (32 and 32 at 25G, 64 and 64 at 10G)
E3 (t-4)    ``Y = X x UI`` and ``H x T_c/2`` (shift-add constant multiplies), ``G =
            TSU_EGRESS_LAT - H x T_c/2``
E4 (t-3)    ``d = Y`` (x 2.5 at 10G) ``+ G + c1 T_b``, c1 = enables in t-6 .. t-4 (registered);
            with FEC ``T_b`` = 65 UI, plus 32 UI when c1 reaches the crossing
E5 (t-2)    ``r = ns.fns + d + c2 T_b``, c2 = enables in t-3 (registered) and t-2 (live, select);
            seconds +1 and -1 in parallel
E6 (t-1)    ``r + c3 T_b`` and its ``-10^9`` and ``+10^9`` forms in parallel, both with and
            without ``T_b``; select by sign, then by the live enable of t-1; output register
==========  ====================================================================================

Gearbox phase prediction: k of a future block is not known from the level. The unit counts
FIFO pushes (5-bit push count: every ``ptx_col_en`` cycle after the first two after the
datapath reset) and keeps ``k_base = k - push index`` (mod 32) of the last marked block whose
phase record has returned; the block with push index i is then predicted at slot
``k_base + i`` (mod 32). The datapath reset sets ``k_base`` to 0, which is exact: pcs_tx
reads the first block written after the datapath reset in slot 0 (PCS transmit page, P0
read decision), so block i leaves in slot i mod 32 until the PMA side inserts an idle, and the
one-step times before the first record are as good as those after it. An idle block inserted
by the PMA side after the reset or after a record moves every later block by one slot: the
prediction is then 2 UI (1 UI with FEC) early per insertion (the s32 term keeps the lattice),
until the next record.

The estimate does not see idle blocks that the PMA side will insert after the cut; each
moves the block one ``T_b`` later than predicted. The PMA side inserts only between frames
while its level is below the low mark (PCS transmit page), that is with the PMA clock the
faster one at 25G or after a reset.

TX completions (``vg_tsu_txts``)
--------------------------------

Each MAC has 8 entries, allocated in order at ``txfr_ts_req`` (``VG_TSU_TX_ENTRIES``), with
the ID, the command, the estimate latched in the request cycle (the same value the framer
latches) and flags. Marks, phase records and ends pair as follows.

* Requests, marks and records are in line order across both MACs: a 16-deep order FIFO of MAC
  bits is written at each request, read by the mark tracker, and a second one by the record
  pairing.
* Mark tracker: a word with ``txfr_ts_mark`` on ``txfr_xgd`` in a ``ptx_col_en`` cycle is
  followed through two flags that load on ``ptx_col_en`` (S0, S1); in the cycle in which
  ``ptx_col_en`` is high with the S1 flag set the block is written into the FIFO, and the unit
  stores the push index of that write in the next unmarked entry of the MAC named by the order
  FIFO (for the phase prediction).
* Record pairing: each ``ptx_ts_valid`` belongs to the oldest marked entry without a record
  (records return in marker order). pcs_tx presents each record ``VG_TSU_TX_REC_CYC`` + 2 core
  cycles after the first core edge that follows the marked block's pop edge ``e`` (the
  block's Gray-coded pop count through two synchronizer flops, then a fixed count of cycles;
  PCS transmit page), so with ``V`` the start of the record cycle ``e = V -
  (VG_TSU_TX_REC_CYC + 2.5) T_c`` +-``T_c/2`` at either speed, whatever the FIFO level, the
  idle insertions and the return's own delay were. Its two-step time goes through
  ``vg_tsu_txcalc`` in its record form: ``PTP(V) - (VG_TSU_TX_REC_CYC + 2.5) T_c + UI x (128
  + 2k)`` with ``k = ptx_ts_phase / 2``, plus ``TSU_EGRESS_LAT`` and half a nanosecond, so that
  the whole nanoseconds of the completion are the time rounded (the estimate keeps its
  fraction for the framer and is not rounded). ``ptx_ts_depth`` and ``ptx_ts_idles`` are not
  needed. The result is written into the entry 5 cycles later; the record also sets
  ``k_base`` for the estimate. A synchronizer flop in pcs_tx that resolves late (a pop edge
  within its resolution window of a core edge, in silicon only) makes that timestamp one
  core cycle early.
* Lost record: the PCS TX staging FIFO drops a record when its return is busy
  (``PTX_TS_DROPS``); the records after it then belong to later blocks and pair with the wrong
  entries in marker order (the earlier entry gets the next frame's time), while the traffic
  continues. When the oldest marked entry has waited ``VG_TSU_REC_TIMEOUT`` = 1024 cycles for
  its record (a record returns within about 100 cycles of the write) it is given up: its
  completion has no VALID and the ``NO_RECORD`` status bit, and ``TSU_TS_NO_RECORD`` counts it.
  So a drop shifts the pairing until the line carries no timestamped frame for 1024 cycles;
  software treats a non-zero ``PTX_TS_DROPS`` as invalidating the TX timestamps taken since it
  was last read.
* Ends: ``txfr_ts_end`` closes the oldest open entry of its MAC and appends the MAC bit to a
  16-deep end-order FIFO. The completion writer takes the head of that FIFO; the entry it names
  is ready when it is one-step (value: its estimate), or aborted or not a PTP event (no time
  needed), or its two-step time has arrived, or it was given up. One-step means either
  one-step command: ``VG_TSCMD_ONE_STEP`` (correctionField update) or ``VG_TSCMD_ORIGIN``
  (originTimestamp of a Sync); the tsu treats them alike. Then the completion is
  written and the entry freed (per MAC in order).
* Completion word: timestamp = seconds [79:32], nanoseconds [31:0] (two-step: rounded to the
  nearest nanosecond; one-step: the seconds and nanoseconds of the estimate the framer
  latched, its fraction dropped, so up to 1 ns early; with the origin command they are exactly
  the originTimestamp the framer wrote into the Sync, and the fraction is in its
  correctionField); ID; status
  ``VALID`` (no ``VG_TXTS_ABORTED``, no ``VG_TXTS_NOT_PTP``, and a time: one-step, or a
  paired two-step record), ``ONESTEP`` (one-step command without ``NOT_PTP``), ``LOST``
  (completions were dropped since the last one written),
  bit 3 ``ABORTED``, bit 4 ``NOT_PTP``, bit 5 ``NO_RECORD`` (all six in ``vg_sideband.vh``,
  ``VG_CPL_ST_*``).
* FIFO: ``vg_async_fifo`` (96 bits, 16 entries), write ``clk_core``/``dp_rst_core_n``, read
  ``clk_host``/``dp_rst_host_n``; ``m_axis_cpl_tvalid`` is the read side's not-empty, the
  output register is the FIFO's, a beat pops on ``tvalid && tready``. A completion that finds
  ``wr_full`` is dropped: ``TSU_STATUS.CPL_OVERFLOW`` (sticky) is set, ``tsu_irq_ev[0]`` and
  ``tsu_st_valid`` (``VG_STS_CPL_DROP``) pulse, the statistics unit counts it (the window has
  no counter of its own), and the next completion written carries ``LOST``.
* Entry overflow: a request while its MAC has 8 entries open is not stored; it counts as a
  dropped completion (as above, with ``LOST`` on the next one). Its mark, record and end then
  pair with the next frames, as after a lost record, until the unit drains. Entries are freed
  when their completion is written or dropped, so they are held only from the request to the
  later of the end and the record return: at line rate with 64-octet frames a MAC has at most
  about 6 entries open (a record returns within about 100 cycles). Not reached by any test.

RX timestamps (``vg_tsu_rxts``)
-------------------------------

On a cycle with ``ra_col_en`` high and /S/ (control, 0xFB) in lane 0 or 4 of ``ra_xgd`` the
word was popped from the rate-adapter FIFO at the edge ``E`` that starts the cycle; the time
register value is ``PTP(E)``. Derivation of the arrival:

* The rate adapter times each start through its FIFO itself (rate-adapter page, "Start
  timing"): the write side steps a Gray-coded start count at the edge ``t_e`` that ends the
  start word's W2 cycle; the read side keeps the cycle count of the cycle in which the step
  comes out of its two synchronizer flops, and ``ra_sof_depth`` is the number of cycles from
  that cycle to the start word's R0 slot, the cycle before ``E``. The first synchronizer edge
  ``c1`` is therefore ``E - (depth + 2) T_c`` and ``t_e`` lies in the cycle before it:
  ``t_e = E - (H/2) T_c`` with ``H = 2 depth + 5`` (+-``T_c/2``) at either speed. Idle
  insertion on the read side, the 10G cadence and the FIFO level are all inside the measured
  delay.
* ``t_e`` is a fixed number of ``clk_rx_pma`` edges after pcs_rx registered the block: the
  word left pcs_rx (stage O) at ``t_e - 4 T_p`` (rate adapter W0, W1, W2; a /S/ column that
  then waits in the W3 hold register does so after ``t_e``). pcs_rx registers the word 7
  edges after R0 registers the word that completes the block, 8 when the block is the last
  before the slot without a block (phase 61 or 62: ``h_e`` = 1). The block's first bit is in
  the word before the completing one (phase 63: two words before, taken as phase -1).
* Arrival = ``E - (H/2) T_c - (12 + h_e) T_p + p UI`` (p the phase, -1 for 63;
  ``VG_TSU_RX_PMA_EDGES`` = 12, ``VG_TSU_RX_SYNC_HALF`` = 5).

==========  ====================================================================================
stage       work (cycles after the /S/ cycle c)
==========  ====================================================================================
R1 (c)      registers ``PTP(E)``, H, and the unit-interval count ``64 (12 + h_e) - p`` (times
            2.5 at 10G, kept in half unit intervals)
R2 (c+1)    ``d = H x T_c/2 + count x UI + TSU_INGRESS_LAT - 1/2 ns``: both constant
            multiplies as shifts and adds and the sum in one adder tree (the half nanosecond
            rounds the whole nanoseconds of the result)
R3 (c+2)    ``PTP(E) - d``, seconds - 1 and + 1 in parallel (``vg_tsu_tnorm`` stage A)
R4 (c+3)    the sum and its ``+10^9`` form in parallel, select: result register at c+4
==========  ====================================================================================

The result register holds the last start. ``rxm_ts_take`` (4 to 12 cycles after the /S/)
loads ``tsu_rx_ts_exp`` or ``tsu_rx_ts_pre`` in the next cycle; they hold until the next take
of their MAC. Two starts less than 12 cycles apart (runts only) can give the first frame the
second start's time. A synchronizer flop in the rate adapter that resolves late (a step
within its resolution window of a core edge, in silicon only) makes that timestamp one core
cycle early.

With BASE-R FEC (``doc/uarch/fec.rst``, "Timestamps")
-----------------------------------------------------

The reference points stay: the word holding the first bit of the block (its transcode bit) plus
its bit position.

* TX, ``ptx_fec_en`` set: the FEC encoder puts block k (slot k) at bit k of FEC word k, in the
  line register at the same edge as the gearbox word of slot k. The record's ``ptx_ts_phase`` is
  k; the record form is ``PTP(V) - (VG_TSU_TX_REC_CYC + 2.5) T_c + UI x (128 + k)`` and the slot
  for ``k_base`` is ``ptx_ts_phase`` itself (not its half). The estimate's term ``2k`` becomes
  ``k`` for the predicted slot; the slot pattern, the s32 rule and the pop timing are those of
  the gearbox.
* RX, ``prx_fec_en`` set: the unit-interval count of R1 is ``64 x VG_TSU_RX_PMA_EDGES_FEC +
  VG_TSU_RX_FEC_OFS - ra_sof_phase`` = ``64 x 72 + 33 - code`` (the FEC decoder's arrival code,
  which already holds the block's word and the extra H edge of block 31); the 61/62/63 phase
  rules do not apply. The count's wider range widens the R1 and R2 operands (15 bits before
  the speed scale).

Error budget
------------

By the derivations above (design bounds, before the rounding of the whole nanoseconds, which
adds +-0.5 ns = +-0.2 ``T_c``):

==================  ========================================================  =================
timestamp           terms                                                      bound
==================  ========================================================  =================
TX two-step         pop edge seen in ``clk_core``: +-``T_c/2``                 +-0.5 ``T_c``
TX one-step, 25G    free cut +-``T_p/2`` (+-``T_p`` at k = n), plus an idle    +-0.5 ``T_c``
                    inserted after the estimate (+``T_b``), 2 UI per idle      (+-1 at k = n)
                    since the last record (or the reset; 1 UI with FEC)
TX one-step, 10G    last pop seen in ``clk_core``: +-``T_c/2``, with or        +-0.5 ``T_c``
                    without FEC, from the first frame after a datapath reset
RX                  start step seen in ``clk_core``: +-``T_c/2``               +-0.5 ``T_c``
==================  ========================================================  =================

Measured (seed 1 of each test, the make targets named; worst absolute error in core cycles,
including the rounding): see the README's results table, which carries the figures of the
tree it describes.

The requirement (TX and RX timestamps within one core cycle of the model at every gearbox
phase) is met by these bounds for two-step TX and RX at both speeds and for one-step at 10G.
The one-step estimate at 25G keeps the free-cut form: at k = n its bound is one core cycle
plus the rounding, and an idle block that the PMA side inserts after the estimate (25G with
the PMA clock the faster one) moves the block by one block time; a pop reference at 25G
would need the PMA insertions seen live in ``clk_core``, which the unit does not have.

Checks
------

The unit's FIFOs are the common cells (``vg_sync_fifo`` for the three order FIFOs,
``vg_async_fifo`` for completions), whose bound checkers ``dv/sva/common_bind.sv`` attaches to
every instance. No bound checker of the unit's own invariants (entry counts, record pairing,
the one-to-one pairing of requests and ends) is written yet.

Register window (0xA000)
------------------------

As in the register map. The window answers one cycle after the request. Writes of
``TSU_SET_NS`` or ``TSU_OFS_NS`` with nanoseconds of 10^9 or more, and writes of
``TSU_EGRESS_LAT`` or ``TSU_INGRESS_LAT`` while ``rb_lock``, give ``tsu_rb_err`` and change
nothing.
