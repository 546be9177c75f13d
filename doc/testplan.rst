Test plan
=========

This page maps the features and targets of the specification to the tests registered under
``dv/tests``: for each feature the tests, what they check, the cover points that belong to it
and the ``METRIC`` lines the tests print, with the specification's target figure where it gives
one. It is written from the make fragments (``dv/tests/*/*.mk``), the header comments of the
test files they name and, where those left a doubt, the test code. Every test that
``make list-tests`` prints is in one row below. The page gives no results: the pass/fail status
of the last ``make test``, the measured figures (each with the make target that measured it)
and the known-issue list belong in ``README.md``.

How the tests run
-----------------

A test is registered by a make fragment (``TESTS += <name>`` with ``<name>_TOP``, ``_FILES``,
``_ARGS``, ``_SEEDS`` and optional ``_PLUSARGS``; see ``dv/tests/README.rst``).
``make test-<name>`` runs one test on each of its seeds, ``make test`` runs all of them. Every
run is built by ``dv/scripts/run_test.sh`` with ``--assert``, ``--x-initial unique`` and
``--x-assign unique`` and run with ``+verilator+rand+reset+2`` (random initial state); every
bench has a cycle watchdog that fails the test. A run passes only if the simulator exits with
status 0 and the log holds ``TEST PASSED`` and none of ``TEST FAILED``, ``%Error`` or
``Assertion failed``; a bound checker that fires fails the run.

Expected values come from the transaction-level reference model (``dv/model``), the
independent Clause 49 model (``dv/model/pcs``), models written in the test from the
specification, or zlib's crc32 (DPI-C and Python), never from the design. The Scapy frame sets
are in ``dv/tests/cases``.

Figures are printed as ``METRIC <name> <value> <unit>``. Three lines have another form:
``tx_ct_latency`` prints ``METRIC tx_ct_latency_cycles max <value> cycles`` (the word ``max``
before the value), and ``preempt_latency_25g`` prints ``METRIC preempt_express_latency_cycles
min=<v> avg=<v> max=<v>`` and ``METRIC preempt_offsets_reached <reached>/<word offsets>
offsets``. The PCS and rate-adapter benches also print ``PHASE <configuration>
<phase> PASSED`` or ``FAILED`` per phase. In the tables, ``<cfg>`` stands for the configuration
prefix that a bench puts in front of its figures (named in each row) and ``<REGISTER>`` for
the name of a register the bench reads back and prints as a ``count`` figure. A figure without
a target in the specification is printed for diagnosis; a row says which figures a test checks.

Known issues: a make fragment marks a known issue per seed, with the reason
(``<name>_KNOWN_ISSUE_<seed>``) and the expected failure, a pattern that each failure line of
that seed's log must match (``<name>_KNOWN_FAIL_<seed>``; "Tests", "Pass and fail").
``dv/scripts/run_all.sh`` lists such a run as ``KNOWN`` and does not count it as failed; any
other failure of the test, on that seed or another, counts as failed, and the test stays in
the suite. The marked tests of this tree are ``fec_reset_25g`` and ``fec_uncorr_25g``, seed 2
each.

Targets of the specification
----------------------------

The targets are those of the gateway configuration at 25G.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - target
     - make target
     - METRIC line
     - state
   * - Full line rate, TX and RX at once, back-to-back frames of 64 to 9216 octets with the
       minimum average IPG.
     - ``make test-tx_linerate_25g``, ``make test-rx_linerate_25g``,
       ``make test-loopback_linerate``, ``make test-pcs_linerate_25g``
     - ``tx_linerate_util`` (target 1), ``tx_ipg_avg_octets`` (target 12), ``rx_linerate_util``
       (target 1), ``tx_line_avg_ipg`` (target 12), ``pcs_tx_blocks_per_slot`` and
       ``pcs_rx_blocks_per_slot`` (target 1)
     - Checked in parts: TX alone (``tx_linerate_25g``); RX with TX running, on the RX side
       (``rx_linerate_25g``: the TX line utilisation of that phase is printed, not checked);
       TX and RX at once through the loopback by the gap bounds and no RX loss
       (``loopback_linerate``: utilisation printed, not checked); the PCS alone
       (``pcs_linerate_25g``).
   * - Cut-through express latency at most 32 core cycles from the first AXI4-Stream beat to
       the first 66-bit block.
     - ``make test-tx_ct_latency``, ``make test-tx_ct_latency_cg_25g``
     - ``tx_ct_latency_cycles``, ``tx_ct_latency_cg_cycles`` (``max``, target at most 32
       cycles)
     - Checked for every frame, with gating off (``tx_ct_latency``) and with gating on as
       ``vg_init`` sets it, each frame into an idle port with every gate closed
       (``tx_ct_latency_cg_25g``: 29.142 at worst on commit ``bc1c6c9``, seed 1; "TX path").
   * - An express frame queued while a 1518-octet preemptable frame is on the line starts
       within 40 core cycles.
     - ``make test-preempt_latency_25g``
     - ``preempt_express_latency_cycles`` (``max=``, target at most 40 cycles),
       ``preempt_offsets_reached`` (target: every word offset, 191 of 191)
     - Checked for every step of a sweep over every word offset of the preemptable frame,
       store-and-forward express frames, ``ADD_FRAG_SIZE`` 0 (``preempt_latency_25g``); the
       test fails unless every offset is reached. A cut-through express frame (eligible when
       the threshold is reached) is not measured.
   * - TX and RX timestamps match the model within one core cycle at every gearbox phase.
     - ``make test-ptp_ts_25g``, ``make test-ptp_ts_10g``, ``make test-sensor_ptp_ts_10g``
     - ``ts_tx_err_max_cycles``, ``ts_rx_err_max_cycles`` (target at most 1 core cycle)
     - Checked for every timestamp over all 32 TX gearbox phases and all 66 SerDes bit offsets
       with the PMA clocks 100 ppm off the core clock ("Time stamping"). The time-stamp unit
       page gives a design error bound above one core cycle at 10G.
   * - On idle, all units except the PCS and the timer clock-gated within 64 cycles; a
       quiesce request accepted within one maximum frame time plus 100 cycles.
     - ``make test-pwr_gate_idle_25g``, ``make test-pwr_quiesce_25g``, ``make
       test-pwr_cg_soft_rst_25g``, ``make test-sensor_pwr_cg_soft_rst_10g``
     - ``cg_off_cycles_max``, ``pwr_cg_soft_rst_close_<gate>`` (after a soft reset) (target
       at most 64 core cycles), ``quiesce_accept_cycles_max``
       (target one maximum frame time plus 100 core cycles)
     - Met on idle in ``pwr_gate_idle_25g`` (30, 29 on commit ``233d2b9``; "Power", runs)
       and ``sensor_pwr_gate_idle_10g`` (29, not rerun there); accept 194 / 233 of 293 cycles
       at 25G (``pwr_quiesce_25g``), 514 of 581 at 10G (``sensor_pwr_quiesce_10g``) on commit
       ``233d2b9``; the quiesce tests' idle gaps are judged and pass since the gating monitor
       counts the request falling and received frames in the RX path (known-issue marks
       removed). After a soft reset of an idle port every gate closes within 32.8 core cycles
       of the release write on the gateway and 32.7 on the sensor port
       (``pwr_cg_soft_rst_25g``, ``sensor_pwr_cg_soft_rst_10g`` on commit ``bc1c6c9``, seed 1;
       "Power").

Common cells
------------

Unit tests of ``rtl/common`` (``dv/tests/common``), seeds 1, 2 and 3, written from the common
cells microarchitecture page; ``dv/tests/README.rst`` describes each bench in full. None of
them prints a ``METRIC`` line and none has a cover point; the specification gives them no
target figure.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - feature
     - test
     - checks
   * - reset synchronizer
     - ``common_cdc_rst_sync``
     - STAGES 2, 3 and 4: asynchronous assertion (output low 1 ps after the input falls),
       release at the STAGES-th rising edge, pulses shorter than the time to the next edge,
       re-assertion during the release count; output changes only at an edge or with the input.
   * - level synchronizer
     - ``common_cdc_sync2``
     - ``q`` equals ``d`` sampled STAGES edges earlier; ``RESET_VAL`` in reset and for the first
       edges after it; reset in the middle of traffic.
   * - pulse synchronizer
     - ``common_cdc_pulse``
     - Three clock pairs: never more events out than in, every event delivered before
       ``src_busy`` falls, equal counts at the end, reset with a pulse in flight.
   * - handshake
     - ``common_cdc_handshake``
     - Three clock pairs: order, no loss or duplication, reset of both sides in traffic, hold
       rules. The throughput is printed as a plain line (cycles of the slower clock per word),
       not as a ``METRIC`` line, and not checked (the specification says "about 6 to 8").
   * - asynchronous FIFO
     - ``common_async_fifo``
     - Four configurations: order, no loss, levels never past the true level, a word visible
       within SYNC_STAGES + 2 read edges, both resets in the middle of traffic.
   * - synchronous FIFO
     - ``common_sync_fifo``
     - DEPTH 5 and 8, POP_WHEN_FULL 0 and 1: level, full, empty and read data compared every
       cycle with a queue model; reset in traffic.
   * - skid buffer
     - ``common_skid_buf``
     - One transfer per cycle over 1000 cycles, random gaps and stalls, a stall filling both
       entries, order, registered outputs, reset in traffic.
   * - single-port RAM wrapper
     - ``common_ram_sp``
     - Every mapping (flops, macro banks), OREG 0 and 1: read data compared every cycle with an
       associative-array model.
   * - 1R1W RAM wrapper
     - ``common_ram_1r1w``
     - Flops and ``fakeregfile_128x64``, OREG 0 and 1: read data in the cycle after the read,
       old word on a collision; other cycles are not compared (not specified).
   * - clock gate
     - ``common_clk_gate``
     - Behavioural model: ``clk_out`` equals ``clk_in`` while ``en | test_en`` sampled at the
       rising edge is 1 and is low otherwise, rises and falls only at the allowed edges, edge
       count against the model.

Not checked by these tests: the ASAP7 cell behind ``vg_clk_gate``, the elaboration errors of
the RAM wrappers for unsupported sizes, metastability.

PCS and rate adapter (unit benches)
-----------------------------------

Benches in ``dv/tests/pcs`` on ``vg_pcs_tx``, ``vg_pcs_rx`` and ``vg_rxra`` through the Clause
49 model in ``dv/model/pcs``, seeds 1, 2 and 3 (``rxra_link_long_loss``: seed 1). No covergroup
is compiled into these benches: their cases are counted by the benches themselves and printed
as ``PHASE`` verdicts and ``METRIC`` lines.

.. list-table::
   :header-rows: 1
   :widths: 13 14 43 30

   * - feature
     - test
     - checks
     - METRIC lines (target)
   * - encoder and decoder
     - ``pcs_codec``
     - 25G and 10G, encoder into decoder: every block format of the "Code Groups" table with
       every control character, /T/ in every lane, random frames; each of the fifteen type
       fields and the data block seen on the line and decoded; the line stream equal to the
       model transmit state machine; scrambled payload against a serial scrambler; decoded
       words, ``prx_sof`` and ``prx_sof_phase`` against the model receive state machine; the
       transmit error blocks (22, counted by hand from the transmit state diagram) and the
       counters ``PTX_ERR_BLOCKS``, ``PRX_ERR_BLOCKS``; undefined register offsets answer with
       an error.
     - ``<cfg>`` ``codec_25g``, ``codec_10g``: ``<cfg>_type_<tt>_line``,
       ``<cfg>_type_<tt>_decoded`` (per type field), ``<cfg>_tx_blocks``,
       ``_tx_model_blocks``, ``_tx_idle_inserts``, ``_tx_fill_blocks``, ``_scrambler_bits``,
       ``_rx_words_compared``, ``_rx_sof_checked``, ``_rx_err_words``,
       ``_rx_lock_skew_words``, ``_tx_err_blocks_model``, ``<cfg>_<REGISTER>``. No target.
   * - PCS at line rate
     - ``pcs_linerate_25g``
     - 25G, encoder into decoder, frames of 64 to 1518 octets with some of 9216, then
       64-octet frames: encoder words per PMA block slot 1 within the FIFO swing (16 blocks
       over the window), decoder words per block slot 1 within 2 blocks; every block on the
       line in order, every frame out of the decoder intact; descrambler continuity across
       idle insertion with the core clock 1000 ppm slow.
     - ``pcs_tx_blocks_per_slot``, ``pcs_rx_blocks_per_slot`` (also ``_mixed``, ``_64``):
       target 1 (the PCS part of full line rate), checked. ``linerate_25g_frames``,
       ``_idle_inserts``, ``_idle_inserts_decoded``, ``_scrambler_checked_insertions``,
       ``_rx_words_compared``, ``linerate_25g_<REGISTER>``: no target.
   * - PCS TX line side
     - ``pcs_tx_line``
     - 25G: one word per block time at nominal clocks, no loss; core clock 1000 ppm slow: idle
       blocks inserted only outside frames, every payload bit against the serial scrambler;
       1000 ppm fast: no insertion, FIFO level at most 14; core clock stopped inside a frame:
       error blocks inside the frame only; ``PTX_IDLE_INSERTS``, ``PTX_UNDERFLOWS``,
       ``PTX_ERR_BLOCKS`` and the ``PCS_TX_UFLOW`` and ``TX_ERR_BLOCK`` pulses against the
       model; the scrambled-idle test pattern.
     - ``tx_line_25g_colen_in_window``, ``_block_slots_in_window``,
       ``_colen_per_block_ppm``, ``_fifo_level_max``, ``_blocks``, ``_idle_inserts``,
       ``_underflow_blocks``, ``_scrambler_bits``, ``_scrambler_checked_insertions``,
       ``tx_pattern_25g_idle_blocks``, ``_blocks_after``, ``tx_line_25g_<REGISTER>``,
       ``tx_pattern_25g_PTX_CTRL``. No target.
   * - RX decoder with corrupted blocks
     - ``pcs_rx_decode``
     - 25G and 10G: sync headers 00 and 11, unknown type fields, invalid control and O codes,
       /E/ codes in idle blocks, swapped headers, each at least 10 times; every decoded word
       against the model, headers 00 and 11 give /E/; ``PRX_ERR_BLOCKS``, ``PRX_INVALID_SH``,
       ``PRX_BER_COUNT`` against the model; no lock loss, no hi_ber.
     - ``<cfg>`` ``rx_decode_25g``, ``rx_decode_10g``: ``_rx_words_compared``,
       ``_rx_sof_checked``, ``_rx_err_words``, ``_inj_sync_header``, ``_inj_type``,
       ``_inj_ctrl_code``, ``_inj_o_code``, ``_inj_e_code``, ``_inj_header_swap``,
       ``<cfg>_<REGISTER>``. No target.
   * - RX decoder, every invalid block
     - ``pcs_rx_invalid``
     - 25G and 10G: each of the 241 type fields the "Code Groups" table does not list, between
       idle blocks and inside a frame; headers 00 and 11 on every block kind; the word of each
       invalid block is the all-/E/ word (value from the reference) and every word equals the
       model; counters, no lock loss, no hi_ber.
     - ``<cfg>`` ``rx_invalid_25g``, ``rx_invalid_10g``: ``_words_compared``,
       ``_invalid_types_gap``, ``_invalid_types_frame``, ``_invalid_headers``,
       ``_model_err_words``, ``<cfg>_<REGISTER>``. No target.
   * - block lock
     - ``pcs_rx_lock``
     - Lock from every bit offset 0..65 (only after 64 valid headers, by the checker); lock lost
       at 16 consecutive invalid headers, kept at 15 in a window and at 8 + 8 across two
       windows, lost at the 16th of 16 spread over one window (block from the model lock state
       machine); signal detect; ``PRX_LOCK_LOSSES`` against the model.
     - ``<cfg>`` ``rx_lock_25g``, ``rx_lock_10g``: ``_lock_time_max``, ``_lock_time_mean``,
       ``_lock_fall_latency``, ``_lock_fall_b5_offset``, ``_sigdet_fall_latency``
       (``pma_cycles``), ``_offsets_words_compared``, ``_offsets_sof_checked``,
       ``_phaseb_words_compared``, ``_phaseb_stretches``, ``<cfg>_<REGISTER>``. No target.
   * - BER monitor
     - ``pcs_rx_ber``
     - 25G and 10G with small register thresholds and timers: hi_ber set at the threshold and
       not before, cleared after the timer periods, kept below the threshold, rise and clear
       against the model BER monitor (within 2 and 8 cycles), cleared by a lock loss, never set
       with threshold 0; local-fault words while hi_ber; ``PRX_HI_BER_EVENTS``,
       ``PRX_BER_COUNT``, ``PRX_INVALID_SH`` against the model.
     - ``<cfg>`` ``rx_ber_25g``, ``rx_ber_10g``: ``_hi_ber_s1_duration``,
       ``_hi_ber_rise_latency``, ``_hi_ber_clear_vs_model``, ``_model_rise_vs_dut``,
       ``_model_clear_vs_dut`` (``pma_cycles``), ``_words_compared``, ``_lf_words``,
       ``<cfg>_<REGISTER>``. No target.
   * - rate adapter at +-100 ppm
     - ``rxra_ppm``
     - 25G and 10G, PMA clock 100 ppm fast and slow: frames intact; each gap follows from the
       one written by whole-column deletions and insertions and keeps /T/ plus one whole
       column; /S/ on lane 0 or 4; ``ra_sof_phase``; ordered sets intact and at least 3 gaps
       with an ordered set that lose (fast) or gain (slow) an idle column; local-fault stretch
       (sequence deletion, fault state, remote fault sent); cadence; link bit;
       ``RA_IDLE_DEL``, ``RA_IDLE_INS``, ``RA_SEQ_DEL`` against the model, ``RA_OVERFLOW`` and
       ``RA_UNDERFLOW`` zero.
     - ``<cfg>`` ``rxra_25g_p100ppm``, ``rxra_25g_m100ppm``, ``rxra_10g_p100ppm``,
       ``rxra_10g_m100ppm``: ``_frames``, ``_words_in``, ``_ordered_sets``,
       ``_idle_del_model``, ``_idle_ins_model``, ``_seq_del_model``, ``_min_gap``,
       ``_os_gaps_with_deletion``, ``_os_gaps_with_insertion``, ``_colen_cycles``,
       ``_idle_words_link_low``, ``<cfg>_<REGISTER>``. No target.
   * - rate adapter during a loss of the link
     - ``rxra_link``, ``rxra_link_long_loss``
     - Same four configurations: the link bit carried through the FIFO (OR of the bits of the
       two columns of a word), frames not cut by the loss intact, no overflow or underflow and
       no ``RA_ERR`` pulse during a loss of 20000 words (``rxra_link_long_loss``: 150000) inside
       a frame and of 150000 words in a gap, fault state at the end of each loss. The relock and
       hi_ber timing of pcs_rx are not part of it (the LBLOCK_R words are driven straight in).
     - ``<cfg>`` ``rxra_link_25g_p100ppm`` and the other three: ``_words_link_low``,
       ``_words_written_link_low``, ``_local_fault_runs``, ``_frames``, ``_frames_cut``,
       ``_idle_del``, ``_idle_ins``, ``_seq_del``, ``_min_gap``, ``_RA_OVERFLOW``,
       ``_RA_UNDERFLOW``, ``_RA_ERR_pulses``. No target.

Top level
---------

Tests of ``vg_tsn_mac`` in ``tb_vg_top`` with the top-level test package
(``dv/tests/top``), plus the agent self-test. ``CFG`` 0 is the gateway wrapper, 1 the
sensor-port wrapper, 2 ``vg_tsn_mac`` with parameters set by ``-G``. The cover points named in
a row are the ones ``make coverage`` checks for that feature (see "Cover points"); the merged
coverage of all top-level runs counts, not one test's.

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - testbench agents
     - ``dv_agents_selftest``
     - No design: AXI4-Stream master to slave with gaps and back-pressure, APB master against a
       small responder (wait states, PSLVERR, time-out), link-partner encoder through the SerDes
       model into the TX line monitor, bit-error injection seen, 64b/66b round trip of every
       block format, zlib CRC known answers, the scoreboard's own error detection.
     - none
     - none
   * - register map
     - ``apb_regs`` (gateway), ``sensor_apb_regs`` (sensor port)
     - Every register of the map: reset values, RW patterns under the writable mask, range
       edges of MAX_FRAME_LEN and JABBER_LEN (out of range: PSLVERR, value kept), RO, RC, W1C,
       W1S; PSTRB other than all ones gives PSLVERR; every offset of the built windows,
       samples of the unbuilt (0xA000, 0xB000) and undefined windows give PSLVERR, read 0 and
       change nothing (the former offsets of the per-frame counters in the txq, txmm, txfr,
       rxmac, rxcls and tsu windows among them); the pwr window's power registers; an aborted
       host frame raises TX_DROP (cause, pending, irq pin) and counts one in the statistics
       counter TX_ABORT_DROPS; soft reset keeps the configuration and the statistics counters,
       and a counter access during it gives PSLVERR; CFG_LOCK.
     - ``cg_reg.x_acc_op``, ``cg_reg.cp_err``
     - ``apb_max_wait_states``, ``apb_accesses``. No target.
   * - random initial state and reset
     - ``reset_random_init`` (gateway), ``sensor_reset_random_init`` (sensor port)
     - From random initial state, all four resets released in random order: every checked
       output known and idle in and after reset (no RX or completion TVALID, irq, quiesce
       accept and deny, wake and PPS low, APB outputs known); the TX line monitor locks to the
       line, finds valid blocks and no frame (that the gaps hold only idles or fault ordered
       sets, as the header says, is not checked separately); ID, VERSION,
       CONFIG and every fixed reset value. Then all resets under traffic (at a random time or,
       on half the seeds, during a host RX transfer): outputs idle, reset values, traffic
       passes afterwards.
     - ``cg_reset.x_kind_traffic``
     - none
   * - reset values from random initial state
     - ``reset_values`` (gateway), ``sensor_reset_values`` (sensor port); seeds 1 to 4
     - After power-on from random initial state, SerDes silent, 2000 core cycles after the
       resets: every register with a reset value in the register map and the psfp unit
       page's register map (a table of address, reset value and compared bits typed from
       their reset columns; ``GCL_STATUS`` 0, ``PSG_STATUS`` 0x00000003 for every gate, the
       operational, ConfigChangeTime and read-back registers, the page counts from the page
       information registers) read and compared. Not compared: registers whose reset column
       is "-", the counters of line events a silent line may give (``PRX_ERR_BLOCKS``,
       ``PRX_INVALID_SH``, ``PTX_IDLE_INSERTS``, ``RA_IDLE_DEL``, ``RA_IDLE_INS``,
       ``RA_SEQ_DEL``), the link-change causes of ``IRQ_CAUSE``, the statistics counters (no
       reset).
     - none
     - ``reset_values_checked`` (no target)
   * - 10G main path
     - ``loopback_10g``, ``loopback_10g_ppm``, ``sensor_loopback_10g``, ``dw64_loopback_10g``
     - Host TX to queues, selector, merge, framer, PCS TX, SerDes loopback (random bit
       offset), PCS RX, rate adapter, RX MAC, classifier, host RX. Random frames of every class
       (tagged and untagged, unicast, multicast and broadcast, padded, jumbo; 2000 octets at
       most with a 4 KB TX buffer), 3 % aborted, TVALID gaps and TREADY back-pressure. Line
       scoreboard (SFD, preamble, FCS by zlib crc32, per-class order, strict priority across
       classes), host RX scoreboard (frames missing only as counted tail drops), the TX and RX
       statistics counters against the model (frames, octets, broadcast, multicast, unicast,
       size bins with the padded frames in the 64-octet bin, drops by kind, frames on the line
       plus drops equal to the frames offered). ``_ppm``: both PMA clocks a random -100..100 ppm off
       nominal. Sensor port: both classes. ``dw64``: ``vg_tsn_mac`` with the gateway parameters
       and a 64-bit host bus.
     - ``cg_frame.cp_size``, ``cg_frame.cp_class``, ``cg_frame.x_speed_dir``
     - none
   * - 25G main path
     - ``loopback_25g``, ``loopback_25g_ppm``
     - As the 10G main path, gateway at 25G.
     - ``cg_frame.cp_size``, ``cg_frame.cp_class``, ``cg_frame.x_speed_dir``
     - none
   * - TX and RX at line rate through the loopback
     - ``loopback_linerate``
     - Gateway at 25G, 300 back-to-back frames of 64 to 9216 octets, no host gaps and no
       back-pressure, TX buffer loaded with TX_EN low first. Checks: both scoreboards (strict
       priority not checked here), no RX tail drop, no gap under 5 octets, gaps summed minus 8
       octets per PCS idle insertion at most 12 per gap plus 4, no more gaps over 15 octets
       than idle insertions. Figures from the 9th frame on.
     - ``cg_frame.cp_size``
     - ``tx_line_avg_ipg`` (target 12 octets, checked as above), ``tx_line_max_ipg``,
       ``tx_line_gaps_over_15``, ``tx_pcs_idle_inserts``; ``tx_line_data_throughput``,
       ``tx_line_utilization``, ``host_rx_throughput`` (full line rate: printed, not checked).
   * - frame sets
     - ``frame_sets_10g``
     - Gateway at 10G: the Scapy VLAN set (802.1Q with every PCP, 802.1ad outer tag, untagged
       broadcast) and PTP set (IEEE 1588 v2 over Ethernet, untagged and tagged) through the
       loopback, each file's FCS (Python zlib) equal to the DPI-C zlib value, scoreboards with
       class, VLAN status and match kind. The PFC set is read and its FCS checked, not sent.
     - ``cg_ptp.x_msg_tag``
     - none
   * - PCS RX lock and BER at the top level
     - ``pcs_rx_errors_10g``
     - Gateway at 10G, link partner: 15 invalid sync headers every second block: lock kept,
       PRX_INVALID_SH and PRX_BER_COUNT 15; 16 every second block: lock lost (PRX_LOCK_LOSSES
       1, BLOCK_LOCK cause), relock; 20 invalid headers one every 100 blocks: no lock loss,
       hi_ber (LINK_STATUS, PRX_HI_BER_EVENTS 1, HI_BER cause), cleared within two timer
       periods; frames intact afterwards. The invalid headers of the first two steps span 30
       and 32 blocks from a point not aligned to the 64-block lock window, so whether they fall
       in one window (as the header says) depends on the window phase.
     - none
     - ``serdes_bit_errors_injected``. No target.
   * - RX path at 10G
     - ``rx_filter_10g``
     - Gateway at 10G, link partner a random -100..100 ppm off nominal: random filter settings
       (BCAST_EN, MCAST_ALL, DEFAULT_CLASS, PCP map, unicast table, hash bins) and frames
       (unicast hit and miss, multicast, broadcast, untagged, 802.1Q, 802.1ad), bad frames
       (FCS, runt, oversize, jabber over JABBER_LEN 2000, /E/); model predicts delivery, class,
       status and octets; RX MAC and classifier counters per kind.
     - ``cg_frame.cp_filter``, ``cg_frame.cp_vlan``, ``cg_frame.cp_err``,
       ``cg_rx_class.cp_match``, ``cg_rx_class.cp_tag``, ``cg_rx_class.cp_pcp``
     - none

TX path
-------

Tests of ``vg_tsn_mac`` in ``tb_vg_txpath`` (``dv/tests/txpath``): the top-level agents with
the TX-path model (cut-through rules, drop counters), host monitor, line scoreboard and an
independent start-block probe; RX_EN stays low. Gateway at 25G unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 12 14 44 15 15

   * - feature
     - test
     - checks
     - cover points
     - METRIC lines (target)
   * - TX line rate
     - ``tx_linerate_25g``
     - Passes of 64, 65..127, 1518, 9216 and a mix of 64..9216 octets, all eight classes, a
       backlog loaded with TX_EN low and the host sending back to back: every frame against the
       model, every class on the line; each gap against a deficit idle count model written from
       the TX framer page (a waiting frame must start exactly at the DIC position: a later
       start is a bubble); the gaps of a pass sum to 12 per gap minus 0..3; line utilisation 1
       within the line monitor's resolution; TX counters; buffer empty after each pass.
       ``+DIC_OFF`` is a negative self-check (not a registered run).
     - ``cg_frame.cp_size``
     - ``tx_linerate_util`` (lowest pass; target 1, full line rate, checked),
       ``tx_ipg_avg_octets`` (target 12, the minimum average IPG, checked within 12 - 3 *
       passes / gaps .. 12), ``tx_linerate_max_gap_waiting_octets`` (at most 15, checked);
       per pass ``tx_linerate_<group>_avg_ipg``, ``_min_ipg``, ``_max_ipg``, ``_gaps``,
       ``_gaps_waiting``, ``_gaps_not_as_dic_model``, ``_max_gap_waiting``, ``_util``,
       ``_throughput``; ``tx_linerate_pcs_idle_inserts``.
   * - TX line rate under a running schedule
     - ``tx_linerate_sched_25g``
     - Every pass, check and target of ``tx_linerate_25g`` with the gate control list running a
       12-entry list, every gate open in every entry, entries of 1, 2, 3, 6 and 8 ns among
       entries of 500 to 2000 ns, the guard band active at its reset margin and the four
       shapers on classes 4..7 at an idleSlope of the port rate: since no gate ever closes, the
       guard band must never hold a frame back (a 9216-octet frame included), so the line stays
       full; after the passes ``GCL_STATUS`` shows the list running, ``GCL_LATE`` reads 0 and
       each shaper's credit lies within [-loCredit, hiCredit].
     - ``cg_frame.cp_size``
     - as ``tx_linerate_25g`` (``tx_linerate_util`` target 1, ``tx_ipg_avg_octets`` target 12,
       both checked); ``tx_linerate_sched_gcl_late`` (target 0, checked).
   * - cut-through express latency
     - ``tx_ct_latency``
     - TXQ_CT_EN for every class, all express, TXQ_CT_THRESH 32 octets, idle line before each
       frame: latency from the host clock edge of the first beat to the TX PMA edge that samples
       the word with the sync header of the start block (independent decoder), in core cycles;
       fails above 32; frames of 512 octets or more must start before TLAST; the
       store-and-forward reference must start after TLAST; TREADY never low; every frame
       against the model.
     - ``cg_tx_mode.x_mode_outcome``
     - ``METRIC tx_ct_latency_cycles max <value> cycles`` (target at most 32 core cycles,
       checked per frame); printed only: ``tx_ct_latency_max``, ``_min``, ``_avg``,
       ``_launch_max``, ``_ptx_fifo_level_min``, ``_ptx_fifo_level_max`` and the same for
       ``tx_ct_latency_thresh64`` (64-octet threshold) and ``tx_sf_latency``
       (store-and-forward).
   * - strict priority
     - ``tx_priority``
     - All express, store-and-forward: a backlog released by TX_EN, a backlog loaded behind a
       9216-octet frame of class 0 and of class 3 (many 64-octet heads), four 64-octet frames of
       every class (7777 ... 0000 on the wire), both MACs (classes 0..3 preemptable,
       MERGE_EN): classes in non-increasing order, express first at every frame boundary, per
       class in host order, every frame against the model. The merge has no preemption.
     - ``cg_tx_prio.cp_hi``, ``cg_tx_prio.cp_lo``
     - ``tx_priority_tx_en_blocked_inversions``, ``_long_frame_blocked_inversions``,
       ``_long_frame_short_heads_inversions``, ``_short_frames_blocked_inversions``,
       ``_two_macs_blocked_inversions`` (checked zero). No target figure.
   * - class-to-MAC map change
     - ``tx_map_change``
     - TSEL_PMAC_MAP rewritten under traffic of both MACs (MERGE_EN): every frame once with its
       octets and FCS, its MAC one the map gave its class between its TLAST and its start,
       per-class order across map changes (any reordering fails the run; the counts are
       printed), counters and buffer; grant rules in the bound
       checkers ``vg_if_tsel_grant_sva`` and ``vg_tsel_sva`` (grant mask, no class in flight in
       both contexts, eligibility and priority); with ``+TSEL_SVA_REQUIRE`` the run fails when
       ``vg_tsel_sva`` counted none of one of these events: a map change of a class in flight,
       one in the grant cycle of the class, one in the grant cycle of its queue's last frame, a
       cycle in which the mask held back a class of the other MAC, a grant to the other
       context at the earliest cycle.
     - ``cg_tx_smd.cp_smd``
     - ``tx_map_change_reorder_to_express``, ``tx_map_change_reorder_to_preemptable`` (checked
       zero), ``tx_map_change_map_writes``.
   * - TX aborts and oversize
     - ``tx_abort_oversize``
     - MAX_FRAME_LEN 1518, TXQ_CT_THRESH 64: store-and-forward aborts and oversize frames
       dropped; cut-through aborts dropped before the start or ended with /E/ after the octets
       before the abort; cut-through oversize truncated and ended with /E/; a random mix; good
       frames between them unchanged; the statistics counters TX_ABORT_DROPS,
       TX_OVERSIZE_DROPS, TX_CT_TRUNC, TX_CT_UNDERRUNS (aborts of started cut-through frames),
       TX_FRAMES_OK/ERR, TX_FRAMES (frames accepted from the host; with the drops it equals the
       frames offered), the size bins (padded frames in the 64-octet bin), IRQ_CAUSE.TX_DROP
       against the model.
     - ``cg_tx_mode.x_mode_outcome``, ``cg_frame.cp_err``
     - none
   * - TX back-pressure
     - ``tx_backpressure``
     - Host below line rate: TREADY never falls. Buffer full with TX_EN low: TREADY falls not
       before the first beat that needs a page beyond the buffer and within 16 + 3 beats after
       it, TXQ_FREE 0, TXQ_FILL per class; drain intact and in order. TXQ_LIMIT[3] = 10: falls
       at the 11th page. TXQ_LIMIT[2] = 3: a 4-page frame dropped (TX_LIMIT_DROPS), an abort
       before the 4th page counted as an abort drop.
     - ``cg_tx_bp.cp_class``
     - ``tx_backpressure_space_tready_low_cycles`` (checked zero),
       ``tx_backpressure_buffer_full_beats_before_tready_low``, ``_beats_that_fit`` and the
       same for ``queue_limit`` (checked as above). No target figure.
   * - TX reset under traffic
     - ``tx_reset_traffic``
     - Eight rounds with frames in flight: soft reset (configuration kept), each external reset
       alone, all four together, soft and core reset with the buffer full and TREADY low;
       TREADY low during the datapath reset. The host stops mid-frame at the reset: one in
       reset itself (host reset, all four) drops TVALID at once; any other keeps the
       AXI4-Stream rule, presents no new beat and holds a presented one until it transfers
       after the release (interface page, "Host TX stream"); ``a_stim_hold`` checks the hold
       up to the cycle in which the datapath reset reaches ``clk_host`` (it is off in that
       reset). No corrupted frame before the reset; after it the buffer empty,
       ``STATS_STATUS.INIT_DONE`` set and every statistics counter of both banks zero
       with no ``STATS_CMD.CLEAR`` (every round's reset is a datapath reset, which clears them:
       statistics unit page, "Initialization after reset"; the round counted frames before
       it), the host's frame tail discarded (TX_TAIL_DROPS 1; a held beat that was its frame's
       first starts a frame after the reset instead, sent whole and checked on the line, the
       buffer-empty check then made once it has drained, except after a core reset, where the
       configuration's soft reset cuts that frame and the rest is a tail; a held beat with
       TLAST is the whole tail; seeds 1 to 3 reach neither case), a new burst complete and in
       order, every TX counter against the model counted from that zero.
     - ``cg_reset.x_kind_traffic``
     - none
   * - resets at sub-cycle points
     - ``tx_reset_async`` (seeds 1, 2)
     - The rounds and checks of ``tx_reset_traffic`` (soft reset, a host reset, the core, TX
       PMA and RX PMA resets, a second host reset, a soft reset with the buffer full), each
       reset asserted while a write of ``TSU_SET_SEC_LO`` is under way: a host reset inside
       that write's one-cycle request in ``clk_core`` (found by the tsu request probe), every
       other reset at a random point of a ``clk_host`` cycle (half within 2 % of a rising
       edge), never on an edge (``vg_clk_rst_gen.assert_reset_in_cycle``). The host's APB
       master drops a write cut by its own reset. After the reset ``SCRATCH`` and
       ``TSU_PPS_WIDTH`` keep their values (their reset values after the core reset) and
       ``TSU_SET_SEC_LO`` holds the old or the new value; the edge checker
       (``vg_clk_edge_sva``, "Checkers") fails the run if ``s_axis_tx_tready`` or another
       host-side output changes between ``clk_host`` edges or ``rb_req`` between ``clk_core``
       edges. On commit ``a1ee19e`` the edge checker fires (``s_axis_tx_tready`` at the soft,
       core, TX PMA and RX PMA resets, ``rb_req`` at both host resets, ``host_tx_space`` from
       the bring-up's soft reset on); without it the run passes there. On commit ``bc1c6c9``
       (``run_all.sh`` as ``make test`` runs it, with coverage): seeds 1 and 2 pass.
     - none
     - none
   * - cut-through latency with clock gating
     - ``tx_ct_latency_cg_25g`` (seed 1)
     - The measurement of ``tx_ct_latency`` with gating on as ``vg_init`` sets it
       (``PWR_CG_HOLD`` 0x10, ``PWR_CG_EN`` 0x1FF): 120 single frames of 200 to 1500 octets,
       each sent once ``PWR_CG_STATUS`` reads every gate stopped; fails above 32 core cycles
       from the host beat taken to the PMA edge of the frame's /S/ block. TREADY is low while
       TXQ_HOST is closed (the run mask), so the count of low cycles is printed, not checked.
       Every frame against the model. On commit ``a1ee19e`` seed 1 fails: 32.139 cycles at
       worst, 3 of 120 frames above 32 (seeds 2 and 3, run apart: 32.143 and 32.508). On
       commit ``bc1c6c9`` (``run_all.sh`` as ``make test`` runs it, with coverage): passes,
       29.142 at worst.
     - none
     - ``METRIC tx_ct_latency_cg_cycles max <value> cycles`` (target at most 32 core cycles,
       checked per frame); printed only: ``tx_ct_latency_cg_max``, ``_min``, ``_avg``,
       ``_launch_max``
   * - sensor-port TX
     - ``tx_sensor_10g``
     - Sensor port at 10G, 64-bit host bus, class 0 preemptable, class 1 express: with MERGE_EN
       class-0 frames start with SMD-S0..S3 in turn, class 1 with the SFD, TXMM_STATUS count
       against the model; without MERGE_EN the SFD; the sequence continues; a backlog of both
       classes: no class-0 frame starts while a class-1 frame waits. Seeds 1, 2, 3 and 5.
     - ``cg_tx_smd.cp_smd``
     - ``tx_sensor_class0_before_waiting_class1`` (checked zero). No target figure.

RX path
-------

Tests of ``vg_tsn_mac`` in ``tb_vg_top`` with the RX-path test package (``dv/tests/rxpath``): a
link partner (DIC framer, 64b/66b encoder, scrambler, gearbox) drives the RX PMA input; host RX
frames go to the environment's scoreboard against the reference model. Gateway at 25G unless the
row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 12 14 44 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - RX address filter and class
     - ``rx_filter``
     - Every outcome of the address filter and class rule: 16 unicast entries (hits on every
       valid entry, misses on invalid entries, random DAs and one-bit-off DAs), hash hits and
       misses, broadcast with BCAST_EN on and off, MCAST_ALL, PROMISC, 802.1Q and 802.1ad with a
       new PCP map per phase, untagged to DEFAULT_CLASS, the Scapy VLAN set; class, status and
       octets per frame; the statistics counters RX_FILTER_DROPS, RX_FRAMES_OK, RX_BCAST,
       RX_MCAST and the class tail drops per phase.
     - ``cg_frame.cp_filter``, ``cg_frame.cp_vlan``, ``cg_rx_class.cp_match``,
       ``cg_rx_class.cp_tag``, ``cg_rx_class.cp_pcp``
     - ``rx_filter_frames``. No target.
   * - RX line rate, with TX at once
     - ``rx_linerate_25g``
     - Partner sends back-to-back frames of 64 to 9216 octets with the minimum average IPG
       (checked: average 12 within 0.1, gaps 9..15, utilisation at least 0.99), every filter
       outcome and tag kind, a fifth preemptable (SMD-S), TREADY high. Phases: RX alone; RX
       with the host TX sending back-to-back 64..9216-octet frames of every class (TX frames
       checked on the PMA side by the line scoreboard); the same with PROMISC off; 64-octet
       frames only; runts mixed with 64-octet frames. Every accepted frame delivered intact
       and in order, no tail drop, no rate-adapter overflow or underflow, counters.
     - ``cg_frame.cp_size``
     - ``rx_linerate_util`` (frames delivered over offered with TX running; target 1, checked);
       per phase ``rx_linerate_<phase>_delivered_ratio`` (checked 1),
       ``_partner_avg_ipg``, ``_line_utilization`` (stimulus, checked as above),
       ``_host_data_throughput``; ``tx_linerate_rxtx_line_avg_ipg``,
       ``_line_utilization`` and the same for ``filter`` (TX side at full line rate: printed,
       not checked).
   * - RX back-pressure and tail drop
     - ``rx_backpressure``
     - RXC_LIMIT per class, TREADY low: RXC_FILL at the limit, the first frames of each class
       survive, the class tail drops (statistics) exact, RX_DROP cause and irq pin, highest
       class first after release. Random limits and random TREADY at line rate: survivors
       intact and in order, tail drops equal to the missing frames, fill never above the limit.
     - ``cg_rx_tail.cp_class``
     - ``rx_backpressure_random_frames``, ``rx_backpressure_random_tail_drops``. No target.
   * - RX errors
     - ``rx_errors`` (25G), ``rx_errors_10g`` (10G)
     - From random initial state; FCS errors by one line bit, runts, oversize, jabbers, /E/
       inside a frame (random /E/ kept out of the word that holds /T/), dropped (FWD_BAD 0) or
       forwarded with status (FWD_BAD 1); directed /E/ in the /T/ word: the next frame is lost
       uncounted when its /S/ is in lane 4 of the next word (the PCS stays in RX_E on that S
       block) and received when a later word carries its /S/; PRX_ERR_BLOCKS equal to the /E/
       words plus the lost start blocks; signal detect
       lost mid-frame (LINK_ERR, BLOCK_LOCK cause, relock); a slip mid-frame; hi_ber with the
       last invalid header mid-frame; soft reset and all external resets under traffic (after
       each: ``INIT_DONE`` set and every statistics counter of both banks zero with no clear,
       nothing counted for the frames the reset cut or lost, the frames after it counted from
       that zero); every counter zero at power-on before any ``STATS_CMD.CLEAR``; the RX statistics
       counters per kind by the RMON rules of the statistics unit page, all zero after the
       power-on clear.
     - ``cg_frame.cp_err``, ``cg_frame.cp_size`` (runt), ``cg_rx_link.cp_when`` (in frame),
       ``cg_reset.x_kind_traffic``
     - none
   * - RX clock offset
     - ``rx_ppm`` (25G), ``rx_ppm_10g`` (10G)
     - Partner PMA clock +100 then -100 ppm off the core clock, long back-to-back runs with
       sequence ordered sets in 40 % of the gaps: every frame intact and in order, no tail drop,
       RA_OVERFLOW and RA_UNDERFLOW zero, idle deletion at +100 ppm and insertion at -100 ppm
       accounting for the word difference, RA_SEQ_DEL at most the identical pairs sent, no
       link-fault state.
     - ``cg_rx_clock.x_speed_ppm``, ``cg_rx_os.cp_regime``
     - ``rx_ppm_plus100_idle_del``, ``_idle_ins``, ``_seq_del``, ``_ordered_sets_sent``,
       ``_frames`` and the same for ``minus100``. No target.
   * - sensor-port RX
     - ``rx_sensor_10g``
     - Sensor port at 10G: both classes (PCP map and default class clamped to class 1),
       64-bit host bus; class limit of 3 pages with exact class tail drops; a 3952-octet frame
       delivered, 3953 and 9216 octets tail-dropped; random TREADY: drops per class, RX_DROP,
       survivors intact and in order.
     - ``cg_rx_tail.cp_class``
     - ``rx_sensor_pressure_tail_drops``. No target.
   * - host RX reset
     - ``rx_soft_reset_host``
     - MAC_CTRL.SOFT_RST while a frame waits on TREADY and while one is partly transferred,
       rst_host_n alone mid-frame: TVALID low while the reset is held, the cut frame not
       counted as a drop (statistics RX_BAD_DROPS, RX_FILTER_DROPS and tail drops 0; the good
       frames received before the reset counted once as stored, one more allowed at the RX MAC
       for a frame ended just before the reset), nothing from before the reset afterwards,
       buffer empty, configuration kept, 40 frames intact, the first from the first beat after
       the reset.
     - ``cg_reset.x_kind_traffic``
     - none

Frame preemption
----------------

Tests of ``vg_tsn_mac`` in ``tb_vg_top`` with the preemption test package
(``dv/tests/preempt``), written from IEEE 802.3 Clause 99 (MAC merge sublayer), the
requirements, the architecture, the "Unit-to-unit interfaces" page, the txmm and rxmac windows
of the register map and the TX MAC merge, TX framer and RX MAC pages. All run through the
SerDes model (loopback, a link partner that sends crafted mPackets, or a silent line) with
assertions on and random initial state.

Checkers common to these tests:

* ``vg_mpkt_checker`` (``dv/scoreboard``), between the PMA TX monitor and the line scoreboard
  in every build of ``vg_env``: every mPacket on the TX line is classified by its SFD/SMD.
  Non-final fragments end with the mCRC (zlib crc32 of the frame octets so far XOR 0xFFFF0000
  in the zlib form: the Clause 99 XOR 0x0000FFFF written with x^31 first), the final one with
  the FCS of the whole frame (zlib crc32). Rules: a non-final fragment at least
  64 x (1 + ``ADD_FRAG_SIZE``) octets with its mCRC; the final fragment of a cut frame at least
  64 octets with its FCS; no cut and no SMD-C while preemption is inactive (``MERGE_EN`` low,
  or verification enabled and not succeeded, from the reference model); no SMD-S while a frame
  is open, no SMD-C without one; SMD-C frame count equal to that of the frame's SMD-S,
  frag_count 0, 1, 2, 3, 0, ... per frame; SMD-S frame counts 0, 1, 2, 3, 0, ... in line order;
  verify and respond mPackets of 60 zero octets and their mCRC; preamble octets; at least 9
  octets from the end of an mPacket (/T/ included) to the next /S/ (the 12-octet minimum less
  the deficit idle count's 3). Reassembled frames go to the line scoreboard, which compares
  them with the model's prediction (octets, FCS by zlib crc32, SFD or SMD-S, per-class order).
  In loopback the host RX scoreboard compares every reassembled frame with the model's RX
  prediction (status PMAC).
* ``vg_if_mmctl_sva`` and ``vg_if_fcsrc_sva`` (``dv/sva/if``, bound into ``vg_tsn_mac`` by
  ``dv/sva/if/mm_bind.sv``, in every top-level build): merge control (``rxm_verify_rx`` and
  ``rxm_respond_rx`` one-cycle events, never together; ``txmm_exp_done`` / ``txmm_pre_done``
  one pulse per ended frame, never more than frames ended or granted, at most two ended frames
  without their pulse (no time bound: the interface page and the TX MAC merge page place the
  pulse differently); no cut while ``txmm_preempt_active`` is low; no preemptable mPacket in
  progress or starting while ``txmm_hold_active``; no new preemptable frame after 40 cycles of
  ``tsel_hold_req`` with preemption active) and the MAC control frame source (valid/ready
  hold, frame structure, no gap once started, 60 octets, ``txmm_fc`` only on an express,
  final mPacket with the SFD and never more than control frames taken).

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - express start behind a preemptable frame
     - ``preempt_latency_25g`` (seed 1)
     - Gateway at 25G, class 0 preemptable, class 7 express, ``MERGE_EN`` with ``VERIFY_DIS``,
       ``ADD_FRAG_SIZE`` 0, store-and-forward. A 1518-octet preemptable frame, then a 64-octet
       express frame whose TLAST is placed one core cycle further into the preemptable frame
       at each step, from before its start to past its end (every word offset at least once;
       missed offsets tried again, then a failure). From word offset 10 on the TLAST is aimed
       from the preemptable frame's start block as observed at the PMA interface (the next
       missing offset that a host edge falls into when none falls into the wanted one), before
       that from the calibrated time from its TLAST to its start block, with retries moved by
       up to two core cycles; each step starts at a random host cycle. Sixteen more steps
       alternate between the first offset of the second half that left the preemptable frame
       uncut and the offset before it. Latency from the clk_host edge that
       transfers the express TLAST to the clk_tx_pma edge that samples the PMA word with the
       sync header of its start block (independent block decoder), in core cycles: every step
       at most 40. An express frame that waited behind an uncut preemptable frame (remainder
       under the minimum fragment) starts at most 15 octets after its /T/. Both scoreboards,
       ``MM_FRAG_TX`` (statistics) against the continuations on the line, at least one cut.
     - none
     - ``preempt_express_latency_cycles min=.. avg=.. max=..`` (target: max at most 40,
       checked per step); ``preempt_offsets_reached`` (every word offset, 191 of 191);
       ``preempt_express_idle_latency_min`` (idle line, printed only)
   * - random mixes, holds, fragment sizes
     - ``preempt_mix_25g``, ``preempt_mix_10g`` (gateway), ``sensor_preempt_10g`` (sensor
       port: class 0 preemptable, class 1 express), seeds 1 and 2
     - Verification in the loopback first (SUCCEEDED, ``MM_VERIFY_OK``, at least one verify and
       one respond mPacket on the line). Eight phases, each ``ADD_FRAG_SIZE`` value with
       store-and-forward and with cut-through express classes (``TXQ_CT_EN``), a random class
       map with classes of both MACs (gateway), 30 random frames of 64..2000 octets with TVALID
       gaps (store-and-forward phases only: a host pause inside a cut-through frame is an
       underrun; on the sensor port's 4 KB buffer the cut-through phases hand the frames over
       one at a time at the line's pace, so that TREADY never falls inside one) and host RX
       back-pressure (50..100 %), aborts in store-and-forward phases, ``HOLD``
       set and cleared at random times (six phases), then a 1518-octet preemptable frame with
       an express frame queued in its middle, which must be cut; a phase with ``VERIFY_DIS``
       and one with ``MERGE_EN`` clear (no cut, SFD). Checks: mPacket checker, both
       scoreboards (reassembled frames, frames missing at host RX only as counted tail drops,
       statistics tail drops per class), no preemptable mPacket starting from 2.5 us (25G) or 6 us
       (10G) after ``HOLD`` is written until it is cleared, ``HOLD_ACTIVE`` read as 1 then,
       the statistics counters ``MM_HOLD`` equal to the holds, ``MM_FRAG_TX``,
       ``MM_VERIFY_TX`` and ``MM_RESPOND_TX`` equal to the mPackets on the line,
       ``TX_CT_UNDERRUNS`` 0, the
       verify state of
       ``TXMM_STATUS`` against the model in each phase, cuts in all nine phases with
       preemption active.
     - none
     - none
   * - software hold and the selector's effective hold
     - ``preempt_sw_hold_25g`` (gateway: classes 0..3 preemptable), ``sensor_preempt_sw_hold_10g``
       (sensor port: class 0 preemptable); seeds 1, 2
     - Verification in the loopback (SUCCEEDED), then preemptable classes backlogged (64..1518
       octets) and express frames at random while ``TXMM_CTRL.HOLD`` is set for 3..10 us and
       cleared for 2..8 us (doubled at 10G), 200 us (400 us) with no schedule and as long with
       a running gate control list (two 5 us Set-Gate-States entries, every gate open), so that
       both the direct mask and the guard band's time to hold of the selector page's effective
       hold act. Checks: no preemptable mPacket (SMD-S or SMD-C) starts from 40 core cycles
       (25G; 100 at 10G) after the write that sets ``HOLD`` has completed until the write that
       clears it is issued (40 cycles: the express latency target, host beat to PMA, bounds the
       merge-to-line path of a frame the merge had started; at 10G that path is paced by words
       of 2.5 cycles and the test allows 100, a figure of the test, not of the specification:
       seed 1 saw a start 106 ns after the write with the 40-cycle bound); a preemptable
       mPacket in flight when the hold takes effect ends within 144 octet times of it (cut at
       its first legal word: a 64-octet fragment, or a remainder under 64 octets that cannot
       be cut, a word and the mCRC); express frames start in at least
       half of the holds; a preemptable mPacket within 5 us (12 us) of every release;
       ``HOLD_ACTIVE`` read 1 in every hold; ``RUNNING`` in the schedule phase and
       ``GCL_LATE`` 0; mPacket checker, line scoreboard (reassembled frames, per-class
       order) and host RX scoreboard (nothing lost).
     - none
     - ``sw_hold_pre_starts_in_hold``, ``sw_hold_not_cut`` (must be 0),
       ``sw_hold_express_in_hold`` (no target)
   * - verify and respond
     - ``preempt_verify_10g`` (gateway at 10G), seeds 1 and 2
     - ``TXMM_MS_CYCLES`` 4000. Loopback: SUCCEEDED, ``MM_VERIFY_OK``, exactly one verify and one
       respond mPacket, the statistics counters ``MM_VERIFY_TX``, ``MM_RESPOND_TX``,
       ``MM_VERIFY_OK``, ``MM_VERIFY_RX``, ``MM_RESPOND_RX`` 1, a frame cut afterwards. Silent
       line (``RA_CTRL.FAULT_REACT`` 0), ``MERGE_EN`` cleared and set: INITIAL and no verify
       mPacket while the link is down. Then a link partner that sends idles and never
       answers: the link comes up, ``MERGE_EN`` cleared and set 2 us later, exactly
       ``VERIFY_LIMIT`` (3) verify mPackets,
       ``VERIFY_TIME`` x ``MS_CYCLES`` apart within 0.5 us, still VERIFYING 5 us before the
       third one's wait ends and FAILED 10 us after, ``MM_VERIFY_FAIL``,
       statistics ``MM_VERIFY_FAIL`` 1, no cut afterwards, no verify after FAILED. Link partner: its
       verify answered by exactly one respond within 5 us (in FAILED), its verify with a
       corrupted mCRC not answered, its respond in FAILED changes nothing, a new verification
       answered by the partner's respond: SUCCEEDED after one verify (passes, seeds 1 and 2,
       on the merge with the link-failure restart).
     - none
     - none
   * - verify restart after a link return and a soft reset
     - ``preempt_verify_ret_10g`` (gateway at 10G), ``sensor_preempt_verify_ret_10g`` (sensor
       port); seeds 1 and 2
     - A link partner that never answers; ``TXMM_MS_CYCLES`` 2000, ``TXMM_VERIFY_TIME`` 1,
       ``TXMM_VERIFY_LIMIT`` 3, ``MERGE_EN``. After setting ``MERGE_EN`` and after each of six
       events in a shuffled order (signal detect low for 0.3 to 6 us, twice; receive bit
       errors at a rate of 0.3 for 3 us, twice; ``MAC_CTRL.SOFT_RST`` for 300 ns with
       ``MERGE_EN`` kept, twice): exactly three verify mPackets, one verify time (5.12 us)
       apart within 0.5 us, the first within one verify time of the link being seen up,
       VERIFYING before the third one's wait ends, FAILED 5 us after, no fourth.
     - none
     - ``verify_ret_rounds`` (no target)
   * - receive side: reassembly and error discard
     - ``preempt_rx_errors_25g`` (gateway at 25G, link partner), seeds 1 and 2;
       ``sensor_preempt_rx_errors_10g`` (sensor port at 10G, the same cases with
       ``PRX_BER_TIMER_10G`` shortened to 2000 cycles), seeds 1 and 2
     - Crafted mPackets (fragments with the mCRC of the frame so far, the final one with the
       FCS): a three-fragment frame with an express frame between its fragments (delivered,
       PMAC); a dropped fragment; a corrupted mCRC on a first fragment; an unknown SMD between
       fragments; SMD-C with no open reassembly; SMD-S while one is open; SMD-C of another
       frame count; a first fragment of 44 octets with its mCRC; loss of block lock inside a
       continuation (40 invalid sync headers), its last fragment after the relock; hi_ber
       between the fragments of an open reassembly (an invalid header every fifth block, 20 in
       all, ``PRX_BER_TIMER_25G`` 5000), its last fragment after hi_ber clears. Each case is
       followed by whole express and preemptable frames. The host RX scoreboard expects
       exactly the delivered frames (no octet of a discarded one); the statistics counters
       ``MM_ASM_OK``, ``MM_ASM_ERR``, ``MM_SMD_ERR``, ``MM_FRAG_RX`` and the sum of the two
       error counters from the event table of the RX MAC page; ``PRX_LOCK_LOSSES`` and
       ``PRX_HI_BER_EVENTS`` at least 1;
       hi_ber set and block lock kept after the spaced headers.
     - none
     - none
   * - receive side: link failures and an unknown SMD inside an open reassembly
     - ``preempt_rx_link_25g`` (gateway at 25G), ``sensor_preempt_rx_link_10g`` (sensor port
       at 10G), link partner, seeds 1 and 2
     - Crafted mPackets as in ``preempt_rx_errors_25g``. Loss of block lock (40 invalid sync
       headers) starting 10 blocks into a middle continuation fragment and into a final one;
       hi_ber (``PRX_BER_THRESH`` 8, one invalid header every fifth block, the BER timer at its
       reset period) with every invalid header inside a middle or a final continuation; hi_ber
       whose last invalid header lies 10 blocks into a continuation (the other seven in the
       idle before it, the reassembly open, ``LINK_STATUS`` read without hi_ber before it). In
       each case ``LINK_STATUS`` must show the lock lost or hi_ber while the partner is still
       sending that fragment, and block lock kept in the hi_ber cases. An unknown SMD (0xAB)
       between two fragments followed by the expected frag_count, right after the first
       fragment and between two continuations (the RX MAC page: an SMD error that leaves the
       open reassembly as it was, so the frame is delivered), and followed by the next
       frag_count (the reassembly discarded). Continuations sent after the link returns (no
       reassembly: SMD error). Every case is followed by a good three-fragment frame and whole
       express and preemptable frames. Host RX scoreboard in order with no skip (nothing of a
       discarded frame delivered); ``MM_ASM_OK``, ``MM_ASM_ERR``, ``MM_SMD_ERR``,
       ``MM_FRAG_RX`` exactly; ``PRX_LOCK_LOSSES`` at least 2, ``PRX_HI_BER_EVENTS`` at least 3.
     - none
     - none
   * - RX classifier command FIFOs under stress
     - ``preempt_rx_cmd_25g`` (gateway at 25G), ``sensor_preempt_rx_cmd_10g`` (sensor port at
       10G), link partner, seeds 1 and 2
     - At the minimum IPG: minimum express frames (64 octets), preemptable frames in minimum
       fragments (64 octets with the mCRC) with a minimum express frame between fragments,
       reassembly discards (a skipped frag_count; an SMD-S while a reassembly is open),
       express runts of 40 octets and express frames with a bad FCS; ``RXC_LIMIT`` of every
       class 8 pages and the host RX stalled (TREADY low) for every other pair of 60-item
       chunks, so that classes fill and frames are tail-dropped. Bound checkers on every cycle:
       ``vg_rxcls_cmd_sva`` (bound to every write context ``vg_rxcls_wctx`` at its command FIFO:
       no push into a full FIFO, each FIFO at most its depth less one, both together at most 3
       on the gateway and 2 on the sensor port, the RX classifier page's bounds; no pop of an
       empty FIFO) and ``vg_rxcls_sva``. Host RX scoreboard in order per class with tail drops
       allowed (no mismatch, nothing unexpected); ``RX_TAIL_DROPS`` of each class at least
       its frames not delivered, in all at most those plus the frames sent to be dropped anyway
       (the RX classifier page: one record per dropped frame, tail drop before discard and
       bad); ``MM_ASM_OK`` and ``MM_ASM_ERR`` exactly; at least one tail drop; the checker must
       have seen command pushes. A last phase (host running) loses block lock inside an
       express frame eight times while a reassembly is open, then twelve times aimed at the
       blocks just after a good 64-octet express frame's /T/, so that the express frame's end
       (EOF, two grants) and the reassembly's discard marker come in consecutive words of the
       RX MAC stream; an aimed frame is expected and allowed among the frames not delivered.
     - none
     - ``rxc_cmd_sum_max``, ``rxc_cmd_level_max_exp``, ``rxc_cmd_level_max_pre`` (commands;
       the page's bound: 3 on the gateway, 2 on the sensor port)
   * - receive side: hi_ber inside a fragment (requirements' corner case)
     - ``preempt_rx_hiber_frag_25g`` (gateway at 25G, link partner), seeds 1 and 2
     - The crafted mPackets of ``preempt_rx_errors_25g``: a first fragment of a 1400-octet
       frame, then 15 invalid sync headers one in five blocks while the reassembly waits
       (``PRX_BER_THRESH`` 16, ``PRX_BER_TIMER_25G`` 20000; hi_ber checked clear), then the
       continuation with the 16th invalid header 20 blocks into it, so that hi_ber rises inside
       the fragment; the frame discarded (no octet at the host), a good three-fragment frame
       and whole frames after the link returns; ``PRX_HI_BER_EVENTS`` 0 before the case and
       exactly 1 after it, the statistics counters as in ``preempt_rx_errors_25g`` (passes,
       seeds 1 and 2; ``c_hi_ber_in_frag`` hit in both).
     - none
     - none
   * - express start in the other modes
     - ``preempt_latency_ct_25g``, ``preempt_latency_afs1_25g``, ``preempt_latency_afs2_25g``,
       ``preempt_latency_afs3_25g`` (seed 1 each)
     - The sweep of ``preempt_latency_25g`` (every word offset of the 1518-octet preemptable
       frame, the same aiming, retries and edge steps, the same scoreboards, mPacket checker
       and ``MM_FRAG_TX``). ``ct``: class 7 cut-through (``TXQ_CT_EN`` bit 7, ``TXQ_CT_THRESH``
       at reset), ``ADD_FRAG_SIZE`` 0; latency and offset from the clk_host edge of the
       express frame's first beat; every step at most 40 core cycles. ``afsN``:
       store-and-forward, ``ADD_FRAG_SIZE`` N, from the TLAST; the bound at word offset o is
       40 + max(0, 8 x (1 + N) - max(o, 8)) core cycles (the requirement's 40 holds the wait
       for the 8 words of the ``ADD_FRAG_SIZE`` 0 minimum; the longer minimum of 64 x (1 + N)
       octets adds the words the fragment has not yet sent, one per core cycle at 25G; the
       fragment at the merge is at least o words long then, so this bounds the TX MAC merge
       page's table from above). Shown to fire: ``preempt_latency_ct_25g`` on an earlier
       tree (41.62 cycles at offsets 150 and 151, where the frame is left uncut; the read
       context then held a two-line cut-through frame as a store-and-forward one); a run of
       ``preempt_latency_afs2_25g`` with ``+LAT_TARGET=20`` (a deliberate test bug, not a CI
       run: every bound lowered by 20 cycles) failed with 216 errors.
     - none
     - ``preempt_express_latency_<ct|afsN>_cycles min=.. avg=.. max=..`` (target: ct at most
       40; afsN at most the bound of each step's offset), ``preempt_offsets_reached_<tag>``
       (every word offset), ``preempt_express_latency_<tag>_over_bound_max`` (largest latency
       less its bound; negative within), ``preempt_express_idle_latency_<tag>_min`` (printed)
   * - express wait behind verify and respond
     - ``preempt_vr_wait_25g`` (seed 1)
     - Gateway at 25G, loopback, class 7 express (64 octets, store-and-forward), no
       preemptable traffic. Each step clears and sets ``MERGE_EN`` (verification on): the
       verify mPacket leaves, comes back, the respond follows. The express TLAST is aimed at
       word offsets -40 to +12 core cycles of the verify's (first sweep) or the respond's
       (second sweep) start block at the PMA interface, from the calibrated time after the
       register write; the offsets reached are counted. Checks: every step at most 40 +
       87 / 8 = 50.875 core cycles (the requirement's figure plus one verify or respond
       mPacket with preamble, mCRC and the longest IPG: the TX MAC merge page's rule that
       such an mPacket, once started, runs to its end); an express frame eligible 30 or more
       cycles before the mPacket's start block starts before it (the page: a request waits
       while an express frame is ready); at least one step per sweep that waited behind the
       mPacket; every verification SUCCEEDED; mPacket checker, both scoreboards, merge
       counters. Shown to fire (deliberate test bugs, not CI runs): one run with
       ``+LAT_TARGET=20`` (bound 30.875) and ``+VR_EARLY=5`` (the express-first check from 5
       cycles before the start block) failed on 18 steps over the bound and 33 steps of the
       express-first check. On the RTL before the merge's verify/respond change (a pending
       request went ahead of a ready express frame at a boundary) the sweep passed too
       (respond maximum 37.65 cycles, with an earlier version of the waited-step count): on
       an idle line the two rules differ by a few cycles only, within the bound.
     - none
     - ``preempt_vr_wait_<verify|respond>_latency_cycles min=.. avg=.. max=..`` (target: max at
       most 50.875), ``preempt_vr_wait_<kind>_waited`` (steps)
   * - verification restart on a link failure
     - ``preempt_link_25g``, ``preempt_link_10g`` (gateway), seeds 1 and 2
     - Loopback, classes 0 to 3 preemptable, ``MERGE_EN`` with verification (SUCCEEDED first),
       preemptable frames of 300 to 1518 octets back to back with bursts of three express
       frames. Twice each, injected right after a cut on the TX line: loss of block lock
       (SerDes bit errors at a rate of 0.3 for 3 us), hi_ber (rate 0.03 for 4 us,
       ``PRX_BER_TIMER`` 5000 / 2000), remote fault (the SerDes's link-partner encoder sends
       remote-fault ordered sets for 4 us; the switches of the stream also cost block lock
       twice); then on an idle line ``MERGE_EN`` cleared and set and ``VERIFY_DIS`` set and
       cleared. Checks: the failure in ``LINK_STATUS``; ``TXMM_STATUS`` INITIAL with
       ``PREEMPT_ACTIVE`` low during it; a verify mPacket on the TX line after it; SUCCEEDED
       again; no cut on the TX line from the link's return (or the write) to the block's
       respond mPacket; a cut within 20 us after; a frame suspended when the failure was seen
       ended on the line by one word as a continuation with /E/ (never finished with an FCS)
       and counted in ``MM_LINK_ABORT``; every other frame on the TX line intact (zlib FCS);
       every frame at the host RX intact and in order; frames missing at the host RX at most
       those on the TX line during the failures; ``MM_VERIFY_TX``, ``MM_RESPOND_TX``,
       ``MM_VERIFY_OK``, ``MM_VERIFY_FAIL``; the mPacket checker's rules (with preemption
       taken as active: the cut rule is judged by the windows above). Shown to fire: on the
       RTL before the merge's link input (seed 1 at 25G): ``TXMM_STATUS`` never INITIAL
       during a failure, no verify mPacket after it, a cut before the new verification, the
       suspended frame continued instead of ended, ``MM_LINK_ABORT`` undefined (PSLVERR); and
       the mPacket checker on the 8-octet gap after every end with /E/ (the framer counted the
       gap from a /T/ that the encoder's error block removes from the line; the framer now
       counts it from the end of that block, TX framer page, "Slot scheduler and line rate").
     - none
     - ``preempt_link_reverify_cycles_max`` (printed), ``preempt_link_aborted`` (frames)
   * - link failures during preemption, random moments and kinds
     - ``sensor_preempt_link_rand_10g`` (sensor port at 10G: class 0 preemptable, class 1
       express), ``preempt_link_rand_25g`` (gateway at 25G: classes 0 to 3 preemptable, 4 to 7
       express); seeds 1 and 2
     - Loopback, ``MERGE_EN`` with verification (SUCCEEDED first), ``ADD_FRAG_SIZE`` 0,
       ``MAX_FRAME_LEN`` 2000 (sensor port, 16 of its 32 pages) or 9216. Rounds on a drained
       line until 15 to 24 failures: a preemptable frame P of 64 (128 where a cut is needed) to
       1518 octets, one in seven a jumbo frame up to ``MAX_FRAME_LEN``, 0 to 2 express frames
       ahead of it, bursts of 1 to 24 express frames of 64 to 1518 octets right behind it or
       after a host gap, 1 to 4 frames of both MACs behind them; TVALID gaps in one round in
       five, back-to-back beats otherwise. The failure is aimed before any cut (the express
       frames are queued once ``LINK_STATUS`` shows it), at the cut word, while P is suspended,
       while a continuation is on the line, at the resume, or right after P was ended (a
       second failure from 0 to 80 % of the line time of P's unsent rest after the aborting
       continuation); each aim twice in the first 12 rounds. Kinds, each at least twice:
       signal detect low (0.6 to 2 us), local-fault and remote-fault ordered sets from the
       SerDes's link-partner encoder (2 to 4 us), lock loss by bit errors (rate 0.3, 1 to 3
       us), hi_ber by bit errors (rate 0.03, 4 us at 25G, 8 us at 10G, ``PRX_BER_TIMER``
       shortened). ``RA_CTRL.FAULT_REACT`` 0 or 1 per round. Checks:
       every bound checker (``a_no_gap_known_len`` of ``vg_if_txq_ctx_sva`` on both read
       contexts among them) and the watchdog; per failure the ``LINK_STATUS`` bit of its kind,
       ``TXMM_STATUS`` INITIAL with ``PREEMPT_ACTIVE`` low, a verify mPacket after it,
       SUCCEEDED again, no cut from 150 ns (25G) or 250 ns (10G) after ``LINK_STATUS`` showed
       it to the next respond mPacket, a cut within 20 us (50 us) of the success. On the TX line
       (the monitor's mPackets): the only mPacket with a line error is a continuation of at most
       one word, during a failure and before the verify mPacket after it; no verify or respond
       mPacket while a frame is suspended; a frame suspended on the line when ``LINK_STATUS``
       showed the failure whose next mPacket comes later than the guard above is ended by it;
       after each ended frame the next preemptable mPacket is an SMD-S (a new frame) whose
       frame reaches its FCS without a line error; when it starts is not checked (the merge reads
       no more of the ended frame, so the pages bound it by nothing the line shows); no frame
       ended in a round aimed before any cut, at most one in the others (two with a second
       failure). TX buffer after the bring-up, after every round once the line has drained and
       at the end (TX queue manager page, "Frames the merge ended early"): ``TXQ_FREE`` equal to
       the pages of ``TXQ_PAGE_INFO``, every ``TXQ_FILL`` 0, every class's ``TXQ_TX_SPACE`` bit
       set, ``IRQ_CAUSE`` ``TX_CT_UNDERRUN`` and ``TX_DROP`` clear, ``TX_CT_UNDERRUNS`` 0. Line
       scoreboard (``vg_pre_link_sb``), mPacket checker, host RX scoreboard (intact, in order;
       frames missing only as frames on the TX line from 1 us before an injection to 2 us after
       the link was seen up); ``MM_LINK_ABORT`` and
       ``MM_FRAG_TX`` (the aborting continuations included) against the line, ``MM_VERIFY_TX``,
       ``MM_RESPOND_TX``, ``MM_VERIFY_OK`` (from the successes seen to those plus the second
       failures: a verification may succeed between the two), ``MM_VERIFY_FAIL`` 0,
       ``TX_CT_UNDERRUNS``, ``TX_ABORT_DROPS``, ``TX_OVERSIZE_DROPS`` and ``TX_LIMIT_DROPS`` 0;
       at least two frames ended and one seen suspended at the failure. The test sees the line,
       the registers and the counters only: the merge's pulses to the read context are the bound
       checkers' (``vg_if_txq_ctx_sva``, ``vg_if_mmctl_sva``).
       Run on the RTL of 655d32d (the merge sends the aborting word, pulses ``txmm_pre_abort``
       and reads no more of the frame; the same results on 023f140 before it) with the checkers
       that know ``txmm_pre_abort``:
       ``make test-sensor_preempt_link_rand_10g`` 2 passed, 0 failed (5 and 3 frames ended, 2
       and 3 seen suspended at the failure); ``make test-preempt_link_rand_25g`` 2 passed, 0
       failed (7 and 9 frames ended, 4 and 5 seen suspended); the TX buffer idle with every page
       free at each of its 16 to 20 checks. Shown to fire on the RTL of bbb8968 (the merge
       reading the rest of an ended frame at one word per cycle, no ``txmm_pre_abort``): with
       these checkers the bench does not compile there (the binds connect ``txmm_pre_abort``);
       with their two ``txmm_pre_abort`` connections tied to 0 in the work tree (not kept),
       ``make test-sensor_preempt_link_rand_10g`` 0 passed, 2 failed, both seeds stopped by
       ``a_pre_pace`` of ``vg_if_mmctl_sva`` (four words ahead of ``txfr_ready``) at the first
       end; with the checkers of bbb8968 it failed seed 1 (``a_no_gap_known_len`` on the
       preemptable read context) and passed seed 2 (3 frames ended). Nothing on the line or in
       the registers shows the merge reading the rest, so only the bound checkers tell that RTL
       from the final one.
     - none
     - ``preempt_link_rand_failures``, ``preempt_link_rand_aborted``,
       ``preempt_link_rand_suspended_at_seen``, ``preempt_link_rand_successors`` (frames, no
       target), ``preempt_link_rand_reverify_cycles_max`` (printed)
   * - end of a frame at a link failure, its rest discarded by the read context
     - ``sensor_preempt_link_disc_10g`` (sensor port), ``preempt_link_disc_10g``,
       ``preempt_link_disc_25g`` (gateway), seeds 1, 2 and 3
     - Loopback, ``MERGE_EN`` with verification SUCCEEDED, ``TSEL_PMAC_MAP`` with one class
       preemptable and the others express (sensor port: class 0 and class 1; gateway: a pair
       drawn per seed), ``RA_CTRL.FAULT_REACT`` 0, the PTP clock set. Each round: a
       1514-octet preemptable frame, right behind it 24 express frames, then one more
       1514-octet preemptable frame, all with a two-step timestamp request, from the host at
       its full rate. The first express frame cuts the first frame; at an offset inside the
       time the express frames keep the line (stratified over the rounds) the link fails.
       Phase A: ``pma_rx_signal_detect`` low for 800 ns; phase B: the SerDes's link-partner
       encoder sends local-fault or remote-fault ordered sets for 2.5 us (the stream switches
       also cost block lock); both with 200-octet express frames; phase C: the same failures
       with 1514-octet express frames (on the sensor port the cut falls at about 970 octets).
       Three rounds per phase (``+ROUNDS=``). Checks: every bound checker, among them the
       read-context stream checker on ``txq_pre`` (no-gap rule, ``txmm_pre_abort`` rules) and
       the merge-control checker (pace, done and grant accounting); the frame cut and ended on
       the line by a continuation of at most one word with /E/, never delivered; no cut from
       the failure to the first respond mPacket after the link's return; every other frame on
       the TX line and at the host RX intact (zlib FCS), the next preemptable frame after the
       end included; frames missing at the host RX at most those on the line during the
       failures. The end, from a probe bound into ``vg_tsn_mac``
       (``dv/tests/preempt/vg_pre_disc_if.sv``), in the first cycle of the aborting word in
       the merge's output register (the frame's eof word not taken before it):
       ``txmm_pre_abort`` and ``txmm_pre_done`` in that cycle, ``txmm_pre_ready`` low in it;
       the words of the frame taken from the context at least the first fragment's and the
       aborting word and at most one more (the word left in the lane); after it no word of the ended
       frame presented on ``txq_pre`` (valid only with sof until the next frame) and the next
       frame read to its eof; one ``txmm_pre_abort`` per frame ended, none outside an aborting
       word's cycle, no ``txmm_pre_drop``; the interface page's pace (at most three words more
       than cycles with ``txfr_ready`` high, restarting at a drop, return or abort) over each
       end's window and the whole run; an express frame started on the line after the
       aborting word. After each round and at the end: ``TXQ_FREE`` back to all pages
       (``TXQ_PAGE_INFO``), every ``TXQ_FILL`` 0, ``TXQ_TX_SPACE`` set for every class;
       ``IRQ_CAUSE`` ``TX_CT_UNDERRUN`` and ``TX_DROP`` clear.
       ``MM_LINK_ABORT`` equal to the frames ended, ``MM_FRAG_TX``, ``MM_VERIFY_TX``,
       ``MM_RESPOND_TX``, ``MM_VERIFY_OK``, ``MM_VERIFY_FAIL`` 0, ``TX_CT_UNDERRUNS``,
       ``TX_ABORT_DROPS``, ``TX_OVERSIZE_DROPS``, ``TX_LIMIT_DROPS``, ``TX_CT_TRUNC``,
       ``TX_TAIL_DROPS`` and ``TS_CPL_DROPS`` 0; TX frame, octet, OK, error, unicast, size-bin
       and class counters from the frames on the line (an ended frame as its fragments and the
       aborting word); ``RX_FRAMES_OK`` and the per-class stored frames equal to the frames at
       the host RX, no RX tail drop; one timestamp completion per frame in the order the
       frames ended on the line (ID, VALID, ABORTED for the ended frame only, the two-step
       time within one core cycle of the PTP time of its /S/ block at the PMA interface). Not
       checked: the RX error counters of the frames cut by the failures (where the lock loss
       cuts a frame is not modelled); the case of an ended frame whose eof word is already in
       the lane (no pulse then) does not occur in this sequence (1514-octet frames, first
       fragments of at most about 1000 octets).
       With the RTL of ``bbb8968`` (the merge reading the rest at one word per cycle; that RTL
       has no ``txmm_pre_abort``, so for the run the three bind connections of it, in
       ``dv/sva/if/if_bind.sv``, ``dv/sva/if/mm_bind.sv`` and
       ``dv/tests/preempt/vg_pre_disc_bind.sv``, were tied to 0 in the work tree, then
       restored), ``VG_COVERAGE=0``: ``make test-sensor_preempt_link_disc_10g`` 0 passed, 3
       failed, each stopped in phase A round 0 by ``a_pre_pace`` (``vg_if_mmctl_sva``, "pre
       words 4 ahead of txfr_ready"). Runs of that build with the stop lifted
       (``+verilator+error+limit+100000``, diagnostics, not make targets), seeds 1 to 3:
       ``a_no_gap_known_len`` on ``txq_pre`` ("gap inside a frame of known length") 15, 18
       and 23 times; in every round no ``txmm_pre_abort``, no ``txmm_pre_done`` with the
       aborting word, ``txmm_pre_ready`` high, two lane words taken beyond the aborting word,
       66 to 171 cycles presenting words of the ended frame, pace excess 46 to 117; nothing
       else failed.
       On the RTL of ``655d32d`` (``txmm_pre_abort``; an empty lane takes one word while an
       end is pending), ``VG_COVERAGE=0``:
       ``make test-sensor_preempt_link_disc_10g``, ``make test-preempt_link_disc_10g`` and
       ``make test-preempt_link_disc_25g`` 3 passed, 0 failed each: 9 frames ended and 9
       pulses per seed, in every round one lane word of the frame taken beyond the first
       fragment and the aborting word, no word of it presented after the pulse, pace excess at
       most 2 in the ends' windows and 3 over the run.
     - none
     - ``preempt_link_disc_ended`` (frames), ``preempt_link_disc_abort_pulses``,
       ``preempt_link_disc_lane_words_max`` (words beyond the first fragment and the aborting
       word), ``preempt_link_disc_pace_max`` (words), ``preempt_link_disc_next_sof_cycles_max``
       (core cycles from the aborting word to the next preemptable frame's first word)
   * - line rate with preemption
     - ``preempt_linerate_25g`` (seed 1)
     - Gateway at 25G, loopback, classes 0 to 3 preemptable, 4 to 7 express, ``MERGE_EN`` with
       verification SUCCEEDED, 1200 random frames (64 to 1518 octets, a third express,
       store-and-forward) back to back from the host, which outruns the line. Every mPacket on
       the TX line from the PMA TX monitor with its octet positions; utilization from the
       20th mPacket to the last: each mPacket's octets (preamble and SFD/SMD or SMD-C and
       frag_count, data, FCS or mCRC) plus 12 octets of IPG, over the octets from the first to
       the last /S/ of the window. Checks: at least 0.999; at least 50 cut frames; mPacket
       checker, both scoreboards, ``MM_FRAG_TX``. Shown to fire: ``+HOST_GAP_PCT=40`` (TVALID
       gaps in the host stream, a deliberate test bug, not a CI run) with 400 frames measured
       0.78561 and failed.
     - none
     - ``preempt_linerate_util`` (target at least 0.999), ``preempt_linerate_gaps_over_15``,
       ``preempt_linerate_cut_frames``

Not checked by these tests: the selector's hold request (``tsel_hold_req``, GCL
Set-And-Hold-MAC) with traffic (only the bound property; the register hold is tested), a gate
closing or a GCL switch while a fragment is in flight, MAC control frames (PAUSE/PFC) between
fragments, express latency at 10G, a cut of a frame that ends with /E/, lane-4
starts of continuations in the partner stream (the partner framer puts every start on lane 0
or 4 by its own rule, not by choice), ``TXMM_STATUS`` fields other than the verify state,
``PREEMPT_ACTIVE`` and ``HOLD_ACTIVE``, the merge statistics event records.

Flow control
------------

Tests of ``vg_tsn_mac`` in ``tb_vg_top`` with the flow-control test package (``dv/tests/fc``),
written from IEEE 802.3 Clause 31 and Annex 31B (PAUSE), IEEE 802.1Q Clause 36 (PFC, from IEEE
802.1Qbb), the requirements, the architecture, the "Unit-to-unit interfaces" page, the rxmac,
rxcls, txfr and stats windows of the register map and the RX MAC, RX classifier, TX framer and
statistics pages. They run with assertions on and random initial state, through the RX-path
link partner (``vg_fc_partner``: the RX-path partner that also reports when the last bit of a
frame's FCS block reached the PMA RX input) or the SerDes loopback. The station address
(``RXM_STATION``) and the framer's SA (``TXFR_FC_SA``) are random unicast addresses in every
test; the statistics counters are cleared by ``STATS_CMD.CLEAR`` after power-up.

Reaction time (``vg_fc_model::reaction_quanta``): a station does not begin a new frame of a
paused class later than this after the last bit of the PAUSE or PFC frame was received; a
frame already on the line finishes. IEEE 802.3 Annex 31B, "Timing considerations for PAUSE
operation" (table of PAUSE reaction timing): 60 pause_quanta at 10 Gb/s (30,720 bit times,
3072 ns) and 80 pause_quanta at 25 Gb/s (40,960 bit times, 1638.4 ns); the same figures for
PFC by IEEE 802.3 Annex 31D, "Timing considerations for PFC operation", which IEEE 802.1Q
Clause 36 points to. The standard's table itself was not available here; both figures are as
two public documents quote it: the "E-tile Hard IP User Guide" (Intel, register "PFC Holdoff
Quanta", whose bound for 10G and 25G links subtracts 60 quanta and names the Annex 31B limits)
and "How to Compute Headroom for Lossless Ethernet Links (Part 2)" (section "Worst-case delay
components": receiver response 30,720 bit times at 10 GbE, 40,960 at 25 GbE). The 25G figure
is confirmed by them; the 10G figure was corrected from 67 to 60 quanta. No IEEE 802.1Qbb
delay figure was found in the text read; the PHY delays of the integration guide's examples
(8192 and 6144 bit times, "interface delay") come from the same headroom article. A
difference changes only that function.
The tests measure at the block's PMA interfaces (no PMA or PMD delay is added) and count from
the PMA word that carries the last bit of the block holding the frame's last FCS octet (link
partner) or from the last octet of the block's own PFC frame on the TX line (loopback, earlier
than its reception, so the figure is not smaller than the true one). A pause_quanta is 512 bit
times: 20.48 ns at 25G (8 core cycles), 51.2 ns at 10G (20 core cycles).

Checkers of these tests (``dv/model/vg_fc_model.svh``, ``dv/scoreboard``):

* ``vg_fc_model``: builds PAUSE and PFC frames (64 octets, zlib FCS) and judges a received
  frame: FCS wrong: no action; Ethertype 0x8808 with another opcode: unsupported (counted, any
  length and DA); PAUSE or PFC: acts only with 64 octets and DA 01-80-C2-00-00-01 or the station
  address, and only in its mode (``RXM_CTRL.PFC_MODE``).
* ``vg_pause_checker`` on the PMA TX side: for each pause event (class, reception time t,
  quanta q) no data frame of the class starts in [t + reaction, t + q x 512 bit times), cut
  short by a later event of the class, less one quantum (the RX MAC's prescaler, RX MAC page);
  every start of the class inside the pause is a reaction observed, and the worst is printed
  and fails above the figure; resume: while the TX line has been idle for the reaction time, a
  class with a frame queued at the host (TLAST more than 1 us earlier) must have a pause that may
  still be in force (quanta expired no longer than the reaction time plus one quantum ago, no
  quanta 0 more than the reaction time ago); otherwise the class is held without a pause. The
  rule runs at every idle check: the tests' host obeys the paused-class rule of the TX buffer
  (integration guide, "Flow control": ``TXQ_LIMIT`` of the TX pages shared out equally, a
  frame presented only when it fits in its class's limit; ``host_frames_fit``), so no accepted
  frame waits for a page in the host-to-core FIFO behind a paused class. The number of idle
  checks is printed.
* ``vg_fc_gen_checker`` on the block's own control frames on the TX line: 64 octets, zlib FCS,
  SFD, DA 01-80-C2-00-00-01, SA ``TXFR_FC_SA``, Ethertype, the opcode of ``TXFR_FC_CTRL.PFC_MODE``,
  reserved octet and padding zero, quanta of disabled classes zero; per class a sequence of
  XOFF (``TXFR_FC_XOFF_QUANTA``), refreshes and XON (quanta 0, only after an XOFF); each refresh
  before the previous pause lapses and within ``TXFR_FC_REFRESH`` quanta plus one maximum frame,
  the control frame and 300 ns; every frame carries the enable bit of every class that is XOFF
  (TX framer page: the vector is ``tgt | sent``).
* The line scoreboard on every data frame (per-class order; strict priority is not checked,
  pauses reorder classes), the host RX scoreboard with the reference model (MAC control frames
  are dropped by the classifier unless ``RXC_CTRL.FWD_MAC_CTRL``: ``vg_ref_model``).

Settings of the automatic flow control: the worked examples of the integration guide ("Flow
control"), exactly (``fc_example`` in ``vg_fc_test_base``). Gateway: ``MAX_FRAME_LEN`` 1518,
class 6 lossless (XOFF 44, XON 22 pages), the other classes ``RXC_LIMIT`` 10 pages, a link
response of 2279.92 ns at 25G (15 m of cable, two PHY delays, the reaction time). Sensor port:
``MAX_FRAME_LEN`` 112, class 0 lossless (XOFF 4, XON 2), class 1 ``RXC_LIMIT`` 4, a link
response of 600 ns (the example's user's rule). Both: TX queue limits of the paused-class rule,
XOFF quanta 1000, refresh 600 quanta, PFC mode, ``AUTO_EN``. The test redoes the guide's
headroom arithmetic (METRIC ``fc_example_headroom_pages``) and fails when the settings leave less.

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - per-class TX space status
     - ``fc_tx_space_25g`` (gateway, seeds 1, 2)
     - ``TXQ_LIMIT`` 32 pages a class; the host presents random frames of every class only
       in a cycle in which ``host_tx_space`` of the class is 1 and no frame of the class is
       uncounted (the integration guide's rule, W = 41 host cycles), skipping classes whose
       bit is 0; the partner holds classes 2 and 5 with PFC (65535 quanta, refreshed every
       20 us) for 160 us, then releases them. Every presented frame from first beat to TLAST
       in at most its beats + 8 host cycles (no frame waits behind a paused class); frames
       of the other classes on the line in every 10 us of the pause; the paused classes'
       bits fall; pause checker and line scoreboard.
     - none
     - ``tx_space_present_wait_max``, ``tx_space_paused_bit_low`` (no target)
   * - PAUSE and PFC reception at line rate
     - ``fc_rx_pause_25g`` (PAUSE mode), ``fc_rx_pfc_25g`` (PFC mode), ``fc_rx_pause_10g``
       (gateway at 10G), ``fc_sensor_rx_pfc_10g`` (sensor port, two classes)
     - First the Scapy frame set ``dv/tests/cases/pfc_frames.hex``: its FCS against the DPI
       zlib value, ``vg_fc_model`` rebuilds each frame octet for octet from the fields it parses,
       and the frames of the test's mode are sent, each released by quanta 0. Then the host
       sends back-to-back random frames of every class (64 to 1518 octets, no gaps; under the
       paused-class rule, ``TXQ_LIMIT`` of the TX pages shared out equally) while the
       partner sends PAUSE or PFC frames 0.3 to 12 us apart for 250 us (200 us at 10G):
       quanta 0 in a fifth, 1 to 400 in most, 400 to 3000 in the rest, one in ten followed at
       once by a second frame that replaces it, one in five to the station address; PFC vectors
       random or (a third) all classes; a few data frames for the host in between. Pause,
       reaction and resume by ``vg_pause_checker``; every data frame on the line intact and in
       class order; the partner's data frames at the host and no control frame;
       the statistics counters ``RX_PAUSE``, ``RX_PFC``, ``RX_FC_UNSUP`` and the per-class PFC
       counters against the
       frames sent. Seeds 1, 2 (``fc_rx_pfc_25g``: 1, 2, 3).
     - none
     - ``pause_reaction_worst_pause_25g_bits``, ``_cycles``; ``pause_reaction_worst_pfc_25g_*``;
       ``pause_reaction_worst_pause_10g_*``; ``pause_reaction_worst_pfc_10g_*`` (sensor port):
       target at most 40,960 bit times at 25G, 30,720 at 10G, checked.
   * - grants around the return of paused frames
     - ``fc_grant_ret_25g`` (gateway, seeds 1, 2, 3)
     - ``RXM_CTRL`` PFC mode; every class backlogged with frames of 64 to 204 octets with FCS
       (paused-class rule); the partner sends PFC frames pausing 0x55 or 0xF0 for 20 quanta one
       a microsecond for 100 us with clock gating off, then 100 us with gating on
       (``PWR_CG_EN`` every gate, ``PWR_CG_HOLD`` 0x10) and a second stream pausing every class
       for 1 to 40 quanta every 100 to 1500 ns. Checks: the grant interface checker
       (``vg_if_tsel_grant_sva``: no grant while ``txq_X_busy``) and every other bound checker
       silent; every data frame on the line as the reference model predicts (line scoreboard);
       pause checker; PFC receive counters against the frames sent.
     - none
     - ``pause_reaction_worst_grant_ret_25g_bits``, ``_cycles``: target at most 40,960 bit
       times, checked
   * - malformed MAC control frames, forwarding
     - ``fc_rx_malformed_25g``
     - With the host TX at line rate (under the paused-class rule), in PAUSE or PFC mode
       (``RXM_CTRL`` set per frame), frames
       with quanta 3000 that must not act: wrong FCS, length 65, 68 or 128, opcodes 0x0000,
       0x0002, 0x0003, 0x0100, 0x0102, 0xFFFF (unsupported), a wrong DA (unicast, or a multicast
       other than 01-80-C2-00-00-01), the other mode's frame; positive controls that act (to the
       reserved DA and to the station address), released by quanta 0. A pause where none is
       due shows as a class held on an idle line. No control frame at the host;
       the control frames dropped as ``RX_FILTER_DROPS`` (the classifier's statistics flag
       FILTER, promiscuous), FCS errors (``RX_CRC_ALIGN`` + ``RX_FRAGMENTS``), the
       PAUSE/PFC/unsupported statistics counters (per class). Then ``FWD_MAC_CTRL`` set: every
       good-FCS control frame at
       the host with MAC_CTRL status as the reference model predicts, bad FCS dropped.
     - none
     - ``pause_reaction_worst_malformed_25g_bits``, ``_cycles`` (positive controls only; target
       as above, checked).
   * - automatic PFC from the RX fill
     - ``fc_tx_xoff_25g`` (gateway example), ``fc_sensor_tx_xoff_10g`` (sensor-port example)
     - The settings of the integration guide's example. The partner sends tagged frames (half 64
       octets, most of the rest 65 to 300, some up to the example's longest: 1518 gateway, 112
       sensor port) at line rate, four in five of the lossless class, the rest of the other
       classes; it honours the block's PFC frames as late as the example allows (it stops
       starting frames of the class the example's link response less two of its longest frames
       after the PFC frame's last octet, and resumes at quanta x 512 bit times or on quanta 0);
       the host RX holds TREADY low and high in phases of 4 to 20 us; the host TX sends frames
       of every class of three quarters of the longest and up under the paused-class rule, so
       that PFC frames wait behind data frames on the TX line. First a burst at the worst page
       use: 64-octet frames of the lossless class back to back with the host RX stalled until
       the partner has stopped; the highest modelled fill at most XOFF plus the example's
       headroom. Control frames by
       ``vg_fc_gen_checker``; the fill rule against a fill model (pages of the frames received
       less those the host has taken; ceil(L / line octets) + 1 lines a frame, 8 lines a
       page): an XOFF only when the model came within 6 pages of XOFF in the last two longest
       frame times plus 500 ns, an XOFF open when the model has stayed 6 pages above XOFF that
       long, an XON when it has stayed 6 pages below XON; every XOFF closed at the end; no tail
       drop of the lossless class (every frame of it at the host intact and in order; other
       classes may drop at their ``RXC_LIMIT``); the statistics RX counters and per-class tail
       drops against the frames missing at the host; the data frames on the TX line (line
       scoreboard); the statistics ``TX_PFC`` and per-class counters against the control frames
       on the line. 1500 partner frames at 25G, 2500 at 10G.
     - none
     - ``fc_example_headroom_pages`` (the guide's headroom, recomputed: 140 at 25G, 22 on the
       sensor port); ``fc_xoff_burst_fill_pages`` (at most XOFF plus the headroom, checked);
       ``fc_xoff_tail_drops`` (frames of the lossless class tail-dropped: zero,
       checked); ``fc_xoff_other_class_drops``, ``fc_xoff_fill_max_class<c>_pages`` (highest
       modelled fill of the lossless class; for diagnosis, no target).
   * - refresh of an XOFF that stays on
     - ``fc_sensor_tx_refresh_10g`` (sensor-port example, seed 1)
     - ``fc_sensor_tx_xoff_10g`` with ``+FC_REFRESH_HOLD``: after the burst the host RX stays
       stalled for three refresh intervals (``TXFR_FC_REFRESH`` 600 quanta) plus the checker's
       tolerance, so the lossless class stays XOFF; at least two refresh frames in the hold
       (the third may wait for a data frame on the TX line past the hold), the class still
       XOFF at its end, every refresh within the interval and before the pause lapses
       (``vg_fc_gen_checker``), then the rest of ``fc_sensor_tx_xoff_10g``. The other tests
       above end their XOFF episodes before one refresh interval (no refresh frame in
       ``fc_sensor_tx_xoff_10g``), so they do not show that the refresh timer runs.
     - none
     - as ``fc_sensor_tx_xoff_10g``
   * - the block pauses itself
     - ``fc_loopback_pfc_25g`` (gateway example), ``fc_sensor_loopback_pfc_10g`` (sensor-port
       example)
     - SerDes loopback with the settings of the integration guide's example: the host sends
       tagged frames (64 octets to the example's longest) at line rate under the paused-class
       rule, of the lossless class and (a quarter as many) of the other classes; the host RX
       alternates TREADY low and high (4 to 20 us); the RX fill raises XOFF, the framer's PFC
       frames come back, the RX MAC decodes them and the selector pauses the class. Each own
       PFC frame is a pause event for ``vg_pause_checker``, whose worst reaction must also be
       within the example's link response (600 ns on the sensor port: the block as its own
       partner keeps the example's rule); control frames by ``vg_fc_gen_checker``; no tail drop
       of the lossless class, every frame of it at the host intact and in order, the looped-back
       control frames not at the host; the statistics tail-drop counters per class; sent and
       received PFC counters (statistics unit, per class) against the frames on the line.
     - none
     - ``pause_reaction_worst_loopback_25g_bits``, ``_cycles``;
       ``pause_reaction_worst_loopback_10g_*`` (target as above, checked, and the example's link
       response); ``fc_example_headroom_pages``; ``fc_loopback_tail_drops`` (zero, checked).
   * - MAC control frames on the preemptable MAC
     - ``fc_rx_pmac_ctl_25g``
     - The RX MAC page's rule ("MAC control frames and quanta timers": a good PAUSE or PFC frame
       acts whichever MAC received it). ``MERGE_EN`` with verification: the block's verify
       mPacket answered by the partner (``TXMM_STATUS`` SUCCEEDED within 10 us), a partner
       verify answered by exactly one respond mPacket within 5 us (mPacket checker on the TX
       line). With the host TX at line rate under the paused-class rule, twice in each mode a
       PAUSE (PAUSE mode) or PFC frame (PFC mode, every class) with SMD-S and quanta 3000,
       released 8 to 12 us later by an express frame with quanta 0, then an SMD-S control frame
       with opcode 0x0002; pause, reaction and resume by ``vg_pause_checker`` (the SMD-S frames
       are pause events, the unsupported one must not pause); statistics ``RX_PAUSE``,
       ``RX_PFC``, ``RX_FC_UNSUP``, per-class PFC counters and ``RX_FILTER_DROPS`` (every
       control frame dropped by the classifier); no control frame at the host. Then
       ``FWD_MAC_CTRL`` set, host TX stopped: an SMD-S PAUSE and an SMD-S PFC frame with quanta
       0 at the host with MAC_CTRL and PMAC status as the reference model predicts.
     - none
     - ``pause_reaction_worst_pmac_ctl_25g_bits``, ``_cycles`` (target as above, checked).
   * - PAUSE/PFC frame on a register request
     - ``fc_reg_request_25g``
     - With the host TX at line rate (1000 to 1518 octets, every class), 24 requests 1.5 to 6 us
       apart: ``TXFR_FC_CTRL.PFC_MODE`` random, ``TXFR_FC_SEND`` with random quanta and vector.
       Every octet of the requested frame equals the model's (SA, opcode, vector, the quanta for
       each enabled class and zero for the others, zlib FCS); it is on the line before the second
       data frame that starts after the write completed, never inside a frame (line monitor,
       line scoreboard); the statistics counters ``TX_PAUSE``, ``TX_PFC`` and per class
       against the requests.
     - none
     - ``fc_request_wait_worst_ns`` (write completed to the frame's /S/, for diagnosis; the
       specification gives no figure).
   * - pause of a preemptable class with granted and suspended frames
     - ``fc_granted_25g``, ``fc_granted_10g`` (gateway), ``fc_sensor_granted_10g`` (sensor
       port), seeds 1 and 2
     - Link partner; ``MERGE_EN`` with the block's verify answered by the partner's respond
       (SUCCEEDED and ``PREEMPT_ACTIVE`` read). Gateway: class 3 paused (P) and class 1 (Q)
       preemptable, class 6 express (``TSEL_PMAC_MAP`` 0x0f); sensor port: class 0 P, class 1
       express. Four phases, PAUSE and PFC (vector: P), each with ``PWR_CG_EN`` 0 and all
       gates (the driver's gating enable at the reset hold), four episodes each: granted (an
       express backlog, two P and two Q frames, more express frames: a P frame is granted and
       waits behind the express traffic) and suspended (a P frame alone, cut by 64-octet
       express frames; two P and two Q frames of 64 to 200 octets, each behind six 64-octet
       express frames, and a feed of 64-octet express frames keep it suspended; at least one
       episode must have it suspended when the pause is sent). The pause (quanta 4000 at 25G,
       2000 at 10G) arrives 0.2 to 1 us after the P and Q frames entered; express frames keep coming
       until the reaction time plus 1.5 us after it; the test releases with quanta 0 when the
       express frames have left plus 3 us (PFC) or 4 us after the feed stopped (PAUSE).
       Checks: no frame of the paused class starts later than the reaction time after the
       pause frame's last bit at the PMA RX input (``vg_pause_checker``); PFC on the gateway:
       both Q frames started before the release; the suspended frame finished before the
       release; per-class order and no loss (line scoreboard, every frame after the release,
       zlib FCS); the mPacket checker; ``RX_PAUSE``, ``RX_PFC`` and per-class PFC counters.
       Shown to fire: on the RTL before the merge's pause change, frames of the paused class
       started up to 7063.8 ns after the PFC frame at 25G (and 19.3 us at 10G), failing the
       reaction check; deliberate test bugs (not CI runs), ``fc_granted_25g`` with two
       episodes per phase: ``+FC_SELFCHECK_OFF`` (the RX MAC ignores the pauses, the checker
       expects them) failed with 72 errors; ``+GRANTED_SELFCHECK`` (the PFC vector pauses Q
       too while the test expects Q to flow, and the suspended frame is checked at the pause,
       before it can have resumed) failed on the Q check and the suspended-frame check.
     - none
     - ``pause_reaction_worst_granted_<pause|pfc>_cg<0|1>_[sensor_]<speed>_bits`` and
       ``_cycles`` (target: 40,960 bit times at 25G, 30,720 at 10G, checked)

Not checked by these tests: PAUSE mode of the automatic generator (``PFC_MODE`` 0 with
``AUTO_EN``); a change of ``PFC_MODE`` or ``FC_EN`` with timers running; control frames
between fragments of a preempted frame, and a preemptable MAC control frame longer than 64
octets; the gateway example at 10G and the sensor-port variant with 368-octet frames on the
other class (integration guide); a register request while an automatic frame is due (the order
of the two); the
``SEND_PEND`` and ``BUSY`` status bits and ``RXM_FC_STATUS`` / ``RXC_FC_STATUS``; ``FC_EN``
low (only the self-check below uses it); quiesce racing with a PFC pause. The reaction figure
is measured at the PMA interfaces of the block, not at an MDI. The fill model of
``fc_tx_xoff_*`` counts a tail-dropped frame until a later frame of its class reaches the host;
only the lossless class, which must not drop, is held to the fill rule. The examples' block
allowance (400 ns for the block's own XOFF path) is not measured on its own.
The reaction observed is the latest start of a paused class inside its pause: a lower bound of
the block's true reaction, taken over the frames that happened to be queued.

Found by these tests: a class paused by PFC can take the whole shared TX buffer (``TXQ_LIMIT``
resets to all pages): in ``fc_rx_pfc_25g`` seed 3 the paused class 0 held 224 of the 256 pages,
and a class-7 frame whose TLAST the host side had accepted waited unlinked while the line stayed
idle: PFC on one class stopped the host TX of every class. The integration guide ("Flow
control", paused classes and the TX buffer) now gives the rule: a per-class ``TXQ_LIMIT`` with
the sum at most the TX pages, and a host that presents a frame only when it fits in its class's
limit (the design does not enforce the second step; one host FIFO in arrival order). Every
flow-control test with received pauses obeys it (``host_frames_fit``), and the resume rule of
the pause checker, formerly skipped while the waiting frames could fill the TX buffer, runs at
every idle check (one run read: 49 idle checks in ``fc_rx_pfc_25g`` seed 3, 6530 in
``fc_loopback_pfc_25g`` seed 1, none skipped, no class held).

Self-check of the pause checker: ``fc_rx_pfc_25g`` with ``+FC_SELFCHECK_OFF`` clears
``RXM_CTRL.FC_EN`` while the checker still expects the pauses; the run must fail. It is not a
registered test; run by hand once (seed 2), it reported 302 starts of paused classes and
failed.

Time stamping
-------------

Top-level tests of the PTP clock, the TX and RX timestamps and the completion stream
(``dv/tests/top``, ``vg_test_ptp_*.svh``), written from the requirements, the architecture,
the "PTP time bus", "TX timestamps", "RX timestamps" and "Completion stream" sections of the
interface page, the tsu window of the register map and the time-stamp unit and TX framer
pages, with IEEE 1588 as the reference for the message formats. All run with assertions on
and random initial state.

Models. The expected times come from three testbench parts, none of which reads the design's
timestamps:

* PMA times. The TX line monitor (``vg_pma_tx_monitor`` with ``track_time``) knows the
  simulated time of every 64-bit word the SerDes model takes from ``pma_tx_data`` (the
  ``clk_tx_pma`` edge) and the stream position of every block it decodes, so the first
  sync-header bit of a block is at that edge plus its bit position times the unit interval (a
  64th of the word period). On the receive side the SerDes model feeds a second monitor with
  every word at the ``clk_rx_pma`` edge at which pcs_rx registers it. These are the reference
  points of the time-stamp unit page ("Time reference points"). In loopback the /S/ block's
  arrival minus its departure is printed per SerDes bit offset; it must be constant for one
  offset (a self-check of the two time sources: it grows by one unit interval per bit of
  offset).
* PTP clock (``vg_ptp_model``): a copy of the clock written from the register page. It takes
  from the design only the cycle of ``tsu_time_step`` (and checks that it is the third cycle
  after the ``TSU_CMD`` request) and the cycle of each register request of the tsu window on
  the register bus; it computes seconds, nanoseconds and the 2^-32 ns fraction of every cycle
  from the values written (set with a zero fraction, signed step with carry and borrow,
  ``TSU_INCR`` used by the addition of the second cycle after its request) and compares the
  time bus on every cycle. A PTP time of an instant is the value of the cycle that holds it
  plus the increment times the elapsed part of the cycle.
* Timestamp checker (``vg_ts_checker``): TX: for every line frame whose host frame (found by
  its source address) had a two-step or one-step command, the expected completion (ID, VALID,
  ONESTEP, ABORTED, NOT_PTP, the PTP time of the departure of the /S/ block plus
  ``TSU_EGRESS_LAT``) in the order the frames ended on the line; RX: every host RX frame must
  carry ``TS_VALID`` and the PTP time of the arrival of its /S/ block minus
  ``TSU_INGRESS_LAT``. The error of a timestamp is (timestamp - expected) / 2.56 ns; the worst
  absolute error per direction is printed and checked against one core cycle, the target of
  the specification. The range of errors per bit phase of the /S/ block in its word is printed
  for diagnosis.

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - timestamps at every gearbox phase and slip offset
     - ``ptp_ts_25g`` (gateway, PMA +100 ppm), ``ptp_ts_10g`` (gateway, PMA -100 ppm),
       ``sensor_ptp_ts_10g`` (sensor port, +100 ppm); seed 1 each (one long sweep)
     - Loopback, PTP clock set to a random time with a random trim of -50..+50 ppm, random
       ``TSU_EGRESS_LAT`` and ``TSU_INGRESS_LAT`` (0..400 ns). For each SerDes bit offset 0..65
       in random order (the PCS RX locks again after each move) ten frames with a two-step
       command: random lengths 60..1514 octets, untagged and tagged, and the Scapy Sync
       frames, back to back or with gaps; before the sweep a burst of ten frames with
       ``TSU_CTRL.RX_TS_EN`` at its reset value 0, whose host RX frames must carry ``TS_VALID``
       low (``TSU_CTRL`` read back as 0 first); then ``RX_TS_EN`` set, and the reference model
       expects ``TS_VALID`` as the register says. Every completion and every host RX frame as
       above; all 32 TX block phases and all 64 RX word phases of /S/ blocks must have been checked;
       at least 600 timestamps per direction; line and host RX scoreboards; the time bus
       against the clock model on every cycle.
     - none
     - ``ts_tx_err_max_cycles``, ``ts_rx_err_max_cycles`` (target at most 1 core cycle)
   * - TX timestamps at the busiest phase-record return
     - ``ptp_ts_ret_25g``, ``ptp_ts_ret_10g`` (gateway, PMA -100 ppm: the core clock faster,
       the PCS TX FIFO at its highest level), ``ptp_ts_ret_pma_fast_25g``,
       ``ptp_ts_ret_pma_fast_10g`` (PMA +100 ppm); seed 1 each
     - Loopback; 40 bursts of 64 back-to-back frames (no host gap), every one with a two-step
       command, three in four of 64 octets (a marked block every 10.5 blocks, so records come
       two to a return handshake word), the others 64 to 140 octets; PTP clock at a random
       time and trim, random ``TSU_EGRESS_LAT``. Every completion within one core cycle of the
       SerDes model's departure time of its /S/ block plus ``TSU_EGRESS_LAT``; all 32 TX gearbox
       phases; ``PTX_TS_DROPS`` zero; line and host RX scoreboards. Bound checker
       ``vg_pcs_tx_tsdly_sva`` (every top-level build, bound to ``vg_pcs_tx_tsdly`` at its
       ports: the marked-pop count, the records from the return, ``ts_valid``): every record
       taken at most ``VG_TSU_TX_REC_CYC`` + 1 = 41 core edges after the first core edge that
       follows its pop (its slot), paired with a pop of its count, and presented on
       ``ts_valid`` exactly 42 cycles after that edge, in order; the test fails unless the
       checker took and presented a record for every frame. Not run on the sensor port
       (whose ``sensor_ptp_ts_10g`` compiles the checker and passes with it); a synchronizer
       flop resolving late (silicon only) is not simulated.
     - none
     - ``ptx_ts_return_max_cycles`` (the slot: 41), ``ptx_ts_return_min_cycles``,
       ``ptx_ts_depth_max`` (blocks), ``ts_tx_err_max_cycles`` (target at most 1 core cycle)
   * - PTP clock
     - ``ptp_clock_25g`` (gateway), ``sensor_ptp_clock_10g`` (sensor port); seeds 1, 2
     - From reset the time bus counts with the ``TSU_INCR`` reset value (0x028F5C29: the bus
       must fit floor(f0 + k x increment) for some start fraction over 4000 cycles); sets to
       random times, below a second boundary and at the top of the 48-bit seconds;
       increments with trims of -100, +100, +1000 ppm, 2.0 and 3.5 ns; steps with carry and
       borrow, with seconds, of 0 and of 10^9 - 1 ns, positive and negative; SET and STEP in
       one write (SET wins); PSLVERR for ``TSU_SET_NS`` and ``TSU_OFS_NS`` of 10^9 or more,
       value kept; atomic read (``TSU_TIME_NS`` first, then seconds and fraction: one cycle
       of the model between the reads); PPS with ``TSU_PPS_WIDTH`` 0 (acts as 1) and random
       widths: high from the first cycle whose bus shows a second reached by counting, for
       exactly the width, none for a second reached by a set or step, none with ``PPS_EN``
       clear; capture from the bench at random times between core edges with ``CAP_EDGE``
       rising, falling, both and off: ``TSU_CAP_*`` at most one increment (plus the dropped
       fraction, 1 ns) before the PTP time of the edge (the time of the cycle before the first
       synchronizer edge; the bench's synchronizer never resolves late), ``CAP_VALID``, ``CAP_OVERRUN`` (register kept), the TSU interrupt cause,
       W1C. Negative steps set ``NEG`` in ``TSU_OFS_SEC_HI``; a refused ``TSU_OFS_NS`` write
       with ``NEG`` set.
     - none
     - ``ptp_clock_cycles_compared`` (no target)
   * - PTP clock steps
     - ``ptp_step_25g`` (gateway), ``sensor_ptp_step_10g`` (sensor port); seed 1
     - Steps against the PTP clock model (the time bus compared on every cycle), for the
       increments 2.56, 0.0625 and 255.99 ns: both signs, offset nanoseconds 0, 1,
       147,483,648, 500,000,000 and 999,999,999, offset seconds 0, 1 and 2^48 - 1, the clock
       just after the start, in the middle and just before the end of a second when the step
       takes effect (the test fails unless both ends were reached for both signs); seconds at
       both ends of the 48-bit range; sets to 0 and 999,999,999 ns; two negative steps with a
       borrow larger than the increment (from 401.000000004 s by -2.5 s, from 404.074 s by
       -0.466075062 s); 40 random steps from random times.
     - none
     - ``ptp_steps_checked`` (no target)
   * - two-step completions and overflow
     - ``ptp_cpl_25g`` (gateway, seeds 1, 2), ``sensor_ptp_cpl_10g`` (sensor port, seed 1)
     - Phase 1: frames loaded with ``TX_EN`` low, then sent at line rate, two thirds with a
       two-step command, completion stream 70 % ready: every completion in departure order
       within one core cycle, no LOST, the statistics counter ``TS_CPL_DROPS`` 0. Phase 2:
       completion stream not
       ready while more timestamped frames leave than the FIFO holds: the dropped completions
       found by their IDs, exactly one completion with LOST (the first written after the
       drops), ``TS_CPL_DROPS`` equal to the number dropped, ``CPL_OVERFLOW`` status (sticky,
       W1C) and interrupt cause, ``irq`` under its mask. Phase 3: no LOST again. Line and
       host RX scoreboards; RX timestamps are checked by ``ptp_ts_*`` only.
     - none
     - ``ts_tx_err_max_cycles`` (target at most 1 core cycle)
   * - one-step (transparent update and Sync origination)
     - ``ptp_onestep_25g`` (seeds 1, 2), ``ptp_onestep_10g`` (seed 1), gateway;
       ``sensor_ptp_onestep_10g`` (the 10G test on the sensor port, seed 1)
     - The Scapy PTP set and the one-step set (``ptp_onestep_frames.hex``: Sync, Delay_Req,
       Pdelay_Req, Pdelay_Resp untagged and 802.1Q with correctionField 0, near the 64-bit
       wrap and negative; an S-tag, two tags, Follow_Up, Delay_Resp, Announce, a non-PTP frame
       and a header cut short) and Syncs cut after 32 to 58 octets (33 and 34 each round: the
       reserved field one octet past the end and just inside), four rounds, each with the PTP
       clock set 1 to 6 us before a seconds boundary, every PTP frame with the transparent
       command (``VG_TSCMD_ONE_STEP``) or the origin command (``VG_TSCMD_ORIGIN``), mixed with
       random frames with either, two-step and no command. The reserved field of every PTP
       host frame carries an ingress time: mostly the PTP time at queueing less 0 to 200 us,
       else a random time in the second, else any 32-bit value (negative addends). The
       timestamp checker compares every frame the framer updates (``vg_ptp_model::
       onestep_hdr``) octet by octet with the model's frame (``vg_ptp_model::onestep_frame``:
       correctionField plus egress minus ingress modulo 10^9 ns, or plus the egress fraction
       with the origin command; reserved field zero; originTimestamp of a Sync with the
       origin command where its octets are frame octets) for the completion's seconds and
       nanoseconds, the only free value being the fraction below 1 ns, which must lie in
       [0, 2^16): so the line equals the completion. Every other frame leaves unchanged (zero
       padding to 60 octets); every FCS by zlib crc32. Completions: VALID and ONESTEP for the
       frames the framer updates, NOT_PTP without VALID for the other one-step and origin
       frames, the timestamp within one core cycle of the /S/ block's PMA departure. The test
       fails unless origin updates, updates with the egress below the ingress time (the
       modulo) and updates whose completion seconds are past the seconds set were checked.
       The line and host RX scoreboards are not fed in this test (``vg_env.line_sb_off``); RX
       timestamps are checked by ``ptp_ts_*`` only.
     - none
     - ``ts_tx_err_max_cycles`` (target at most 1 core cycle); ``onestep_line_frames``,
       ``onestep_origin_frames``, ``onestep_rollover_updates`` (no target)
   * - one-step after a datapath reset
     - ``ptp_onestep_reset_10g`` (gateway), ``sensor_ptp_onestep_reset_10g`` (sensor port),
       10G; seeds 1, 2
     - The first timestamped frame after power-on, ``MAC_CTRL.SOFT_RST`` and each external
       reset alone (``rst_tx_pma_n``, ``rst_rx_pma_n``, ``rst_host_n``; three times each,
       shuffled) is a one-step Sync with the origin or the transparent command, or a two-step
       frame with the one-step Sync right behind it; eight frames with random commands
       follow. Every timestamp within one core cycle plus the rounding of the /S/ block's PMA
       departure plus ``TSU_EGRESS_LAT`` (two-step rounded to the nearest nanosecond, +-0.5
       ns; one-step with its fraction dropped, up to 1 ns early); every one-step line frame
       equal to the model's frame for its completion. ``rst_core_n`` alone is not run (it resets the
       registers and the PTP clock as power-on does).
     - none
     - ``onestep_first_err_max_ns``, ``ts_tx_err_max_cycles`` (target at most 1 core cycle
       plus the rounding)
   * - one-step with BASE-R FEC
     - ``ptp_onestep_fec_25g``, ``ptp_onestep_fec_10g`` (gateway), ``sensor_ptp_onestep_fec_10g``
       (sensor port); seed 1
     - FEC on in both directions, PMA clocks nominal: one-step Syncs and Delay_Reqs (origin and
       transparent commands) among two-step PTP frames and frames of 46 to 1500 octets with
       random commands, back to back and with gaps; every timestamp within one core cycle plus
       the rounding (as in ``ptp_onestep_reset_10g``) of the departure of the first bit of the
       /S/ block; every one-step line
       frame equal to the model's frame; the test fails unless one-step frames were checked at
       all 32 FEC block positions (error range per position printed).
     - none
     - ``onestep_fec_positions`` (target 32), ``onestep_fec_err_max_ns``,
       ``ts_tx_err_max_cycles`` (target at most 1 core cycle plus the rounding)

Not checked by these tests: the egress estimate ``tsu_tx_egress_*`` other than through the
one-step completions; a lost phase record (``PTX_TS_DROPS``, ``NO_RECORD``) and the entry
overflow (eight open entries per MAC); timestamps of preemptable frames (SMD-S) and of
continuation fragments; aborted timestamped frames (``ABORTED``); a soft reset with
timestamps in flight; capture-input metastability (the simulator resolves every sample); the
statistics event of a dropped completion; ``RX_TS_EN`` changed while a frame is received (the
tests change it with the line idle; the reference model takes the register value when it
predicts the frame).

Scheduling
----------

Top-level tests of the gate control list, the guard band and the credit-based shapers
(``vg_test_gcl.svh``, ``vg_test_cbs.svh``, ``vg_test_gcl_preempt.svh``,
``vg_test_gcl_bank_rst.svh``), written from
IEEE 802.1Q (enhancements for scheduled traffic: the list config, cycle timer and list execute
state machines, SetConfigChangeTime and SetCycleStartTime; the credit-based shaper algorithm
and Annex L), the tsel window of the register map and the transmission selector page.

Models. ``vg_gcl_model`` builds the timeline of gate states from what the test wrote: the
config change time (the administrative base time when it is at or after the request plus the
selector's lead of 8192 ns, else the first base time plus a whole number of cycle times at or
after it; the request time is the PTP time of the ``GCL_CTRL`` request cycle on the register
bus), the cycle starts (the next start is the config change time when it is pending and at
most one cycle time plus the extension away, else one cycle time later), the entries of each
cycle cut at the cycle time, and in an extended cycle the gate states in effect at the cycle
time held to the change. The schedule checker (``vg_sched_checker``) takes every frame's
first block and the end of the block holding its last octet at the PMA interface (TX line
monitor with ``track_time``), converts both to PTP time with the clock model, and requires
an express frame (or any frame while preemption is not active) to lie wholly in one open span
of its class's gate: the guard band adds ``GCL_GB_MARGIN`` (256 ns at reset, the selector-to-
line latency by the selector page) to the frame time, so no allowance is made for the
latency. A preemptable frame while preemption is active must start in an open span.

Shaper bounds. With a class backlogged every core cycle either charges a word (credit minus
sendSlope) or accrues idleSlope (the selector page), so over a window of W cycles in which N
words are charged the credit changes by idleSlope x W - 64 N; the credit stays within
[-loCredit, hiCredit], so the magnitude of 64 N - idleSlope x W is at most hiCredit +
loCredit. Frames are counted
whole by their start in the window, which adds one frame's words: the test's bound is
hiCredit + loCredit + 64 x ceil(508 / 8) bits (with the test's 508-octet longest frame), about
7 % of idleSlope x W for the smallest shaped rate (4 % of the line over 300 us) and under 2 %
for the largest. While the gate is closed the credit is frozen, so with the gate open half of
every cycle W counts the open cycles only. Bursts: a frame is granted only at a credit of zero
or more, so the words charged between the first and the last grant of a burst satisfy
64 K <= hiCredit + idleSlope x C (C the cycles between them); the line lags the grants by a
varying latency, so the check allows the words of the frame before the last and 16 words of
pipeline on top.

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - gate control list and guard band
     - ``gcl_sched_25g`` (gateway, seeds 1, 2), ``gcl_sched_10g`` (gateway, seed 1),
       ``sensor_gcl_sched_10g`` (sensor port, 8 entries, seeds 1, 2)
     - Every class backlogged with frames of 60..1514 octets (every length against every
       remaining window). Schedule 1: two entries, base time in the future, cycle time
       extension 5000 ns. Schedule 2: ``GCL_ENTRIES`` entries (256, or 8) with intervals of
       3 ns to 2500 ns, random gate states with one class whose gate never opens, base time in
       the past while schedule 1 runs, its ConfigChangeTime placed 2000 ns after the end of a
       cycle of schedule 1 (that cycle is extended). Schedule 3: one entry, base time in the
       future inside a cycle of schedule 2 (that cycle is cut). Then ``GATE_ENABLE`` 0 and the
       queues drain. Checks: the schedule checker on every frame; ``GCL_CCT_*`` against the
       model; ``GCL_STATUS`` and the operational copies after each switch; ``GCL_CFG_DONE``,
       ``GCL_CFG_ERR`` and ``GCL_CFG_CHANGE_ERR`` (1); ``GCL_LATE`` 0; no frame of the
       never-open class in schedule 2; every window of schedule 1 long enough for the longest
       frame, the margin and 100 ns carries a frame of its backlogged classes; line and host RX
       scoreboards.
     - none
     - none
   * - gate control list switch early in a cycle of the running list
     - ``gcl_switch_early_25g``, ``gcl_switch_early_10g`` (gateway),
       ``sensor_gcl_switch_early_10g`` (sensor port); seed 1
     - Lists of 3 to 6 ns entries with random gate states (the first L - 1 entries at least
       28 ns together), no traffic. The first starts from idle (base time 12 us ahead,
       ``GCL_CTRL`` = 3); then each point writes a new list, clears ``GCL_LATE`` and sets the
       administrative base to a cycle start of the running list at least 10 us ahead plus d ns
       (``GCL_CTRL`` = 3). Points: d = 0 to 20 ns in 1 ns steps and d = cycle - 1, - 2, - 3
       with 8-entry lists and cycle 128 ns, the same with 12-entry lists (gateway), d = 0 to 20
       in 2 ns steps with 8 entries and cycle 129 ns, d = 0 to 20 in 1 ns steps with 12 entries
       (sensor port: 8) and cycle 1000 ns; on the sensor port also 27 switches at d = 12 ns
       with six ``GCL_ACC_ADDR`` writes of the operational bank starting from 40 ns before to
       12 ns after the start of the cut cycle in 2 ns steps (``GCL_RD_GATES`` then holds entry 5
       of the old or the new list), each after a switch at d = 40 to 66 ns that moves the cycle
       starts against the clock edges. Per switch: ``GCL_CCT_*`` against the model;
       ``GCL_STATUS`` read 3 ns after the ConfigChangeTime and in the next seven cycles of the
       new list (16 to 23 ns and 64 ns into the cycle, timed by the read's request on the
       register bus; after the operational-bank accesses, which hold the register bus for
       about 350 ns, the eight reads start in the first cycle of the new list whose first read
       time is still ahead): its entry index one of the entries that the model (``vg_gcl_model``, one
       window per entry) has in effect from 12 ns before to 4 ns after the read, at least two
       reads where the model excludes the last entry, at least two distinct indices, RUNNING
       and OPER_VALID set and CONFIG_PENDING clear from 16 ns after the ConfigChangeTime;
       ``GCL_LATE`` 0 after the reads; the operational copies. A failing switch is followed by
       ``GATE_ENABLE`` 0 and a new start, so every point runs; the log lists the failing points
       (``INFO  failing switch ...``). Then a switch (d = 64 ns) to a 2000 ns cycle with a
       1000 ns window for one class set and the rest of the cycle for another, and 12 frames of
       60 to 400 octets in those classes: the schedule checker on every frame, line and host RX
       scoreboards. Not checked: the gate states on the line in the short entries (no frame
       fits in them; the entry index and ``GCL_LATE`` stand for them), an entry shown up to
       about four core cycles early or late while ``GCL_LATE`` stays 0 (the read tolerance),
       cycle time extensions, base times in the past, the stream gates.
       On commit ``21e6c84`` with these tests added (seed 1, ``VG_COVERAGE=0``) all three fail.
       ``gcl_switch_early_25g`` and ``gcl_switch_early_10g``: 57 of 81 switches each. The list
       stands in its last entry from its second cycle on (``GCL_STATUS`` 0x0007000C, 12 entries
       0x000B000C, in every read from about 140 ns after the ConfigChangeTime; RUNNING set, no
       change pending) at d = 1 to 14 with 8 and with 12 entries (128 ns), at d = 2 to 14
       (129 ns, even d) and at d = 1 to 13 (12 entries, 1000 ns), with ``GCL_LATE`` 1 or 2 at
       most of those points (0 at d = 13 and 14 with 8 entries and 128 ns at 25G, at d = 14 at
       10G, at d = 14 with 129 ns); the index moves but ``GCL_LATE`` reads 1 at d = 15, 16, 17
       and 19 with 12 entries (128 ns) and at d = 14 to 18 (12 entries, 1000 ns). The other
       points pass (d = 0 in every sweep, d = cycle - 1 to - 3, d = 15 to 20 with 8 entries and
       128 ns), and so does the traffic phase (12 frames inside their windows).
       ``sensor_gcl_switch_early_10g``:
       62 of 111 switches; the list stands in its last entry (0x0007000C) at d = 1 to 14
       (128 ns), d = 2 to 12 (129 ns, even d) and d = 1 to 15 (1000 ns), ``GCL_LATE`` 0, 1 or
       2 there, and at all 27 points at d = 12 with the operational-bank reads (``GCL_LATE`` 1,
       0 at four of them); d = 0,
       15 to 20 (128 ns), 14 to 20 (129 ns), 16 to 20 (1000 ns), cycle - 1 to - 3, the 27
       switches at d = 40 to 66 and the traffic phase pass. CPU seconds of these runs
       (``dv/scripts/run_all.sh`` as ``make test-<name>`` runs it, machine load 5 to 7 on
       8 cores): 156, 116 and 110; about half of it is the new start after each failing switch.
       On commit ``7f6cdc2`` (with the selector mends of ``a322d32``; ``VG_COVERAGE=0``)
       ``gcl_switch_early_25g`` and ``gcl_switch_early_10g`` pass (105 and 77 s);
       ``sensor_gcl_switch_early_10g`` failed at one of the 27 operational-bank points with
       every read's entry index inside the model's and ``GCL_LATE`` 0: the first four reads
       came after their times, behind the bus accesses, and fell in the last entry (a fault of
       the test's read timing, mended by the start cycle of the reads above); with it the test
       passes (68 s).
     - none
     - none
   * - time step around a gate control list switch; ConfigChangeError by the request
     - ``gcl_switch_step_25g`` (gateway), ``sensor_gcl_switch_step_10g`` (sensor port); seed 1
     - Written from the selector page ("List config state machine": a time step in the cycle of
       the switch boundary comes first, the change stays pending and is resolved again;
       ConfigChangeError when the administrative base is before the request's time while the
       schedule runs, both taken in the request's cycle; "Cycle timer", "Starts") and the tsu
       window of the register map (a step takes effect in the third core cycle after the
       ``TSU_CMD`` request). Phase 1: an 8-entry list of 3 to 6 ns entries, cycle 128 ns, runs;
       each of 44 points requests a new list of the same kind at T (a cycle start of the
       running list at least 10 us ahead plus 0 to 10 ns, moved from point to point against the
       register-bus edges) and writes a step of +3000 or -7000 ns (alternating) aimed, by the
       issue-to-pulse delay of the step before, so that the bus value of the cycle before the
       step pulse is T - 30 to T + 30 ns in 2 ns steps and T - 6 to T + 6 in 1 ns steps. Per
       point: one step pulse; from the first cycle start of the new list at or after the step's
       time + 8192 + 128 + 64 ns (the page's bound: the lead time and one cycle), eight
       ``GCL_STATUS`` reads (3 ns into that cycle, then one per cycle 16 to 23 ns and 64 ns in)
       with RUNNING and OPER_VALID set, CONFIG_PENDING clear and the entry index one of the
       entries that the model (``vg_gcl_model``, the new list from T: a restart and a
       re-resolved change have the same phase) has from 12 ns before to 4 ns after the read; at
       least two reads away from the last entry and two distinct indices; ``GCL_OPER_*`` of the
       new list. A failing point is followed by ``GATE_ENABLE`` 0 and a start from idle; the log
       lists the achieved offsets and the failing points, and the test fails unless at least one
       point has the cycle before its step pulse within 2 ns of T. Phase 2: six requests
       (administrative base 5000 ns in the past) 280 to 100 ns before the first cycle start of
       a schedule restarted by ``GATE_ENABLE`` (RUNNING clear when read before the request):
       ``GCL_CFG_CHANGE_ERR`` 0 and ``IRQ_CAUSE.GCL_CFG_ERR`` clear; RUNNING read 600 ns after
       the start must be set for at least one of them; then two requests while running, base
       3000 ns in the past: ``GCL_CFG_CHANGE_ERR`` 1 after each and ``IRQ_CAUSE.GCL_CFG_ERR``
       set. Not checked: the gate states on the line (no traffic), ``GCL_LATE`` after a step,
       which exact core cycle is the switch's (the offsets are those of the time bus, so the
       points in the switch cycle are not named), a step that lands during the resolution of a
       request, cycle time extensions.
       On commit ``7f6cdc2`` with these tests added (seed 1, ``VG_COVERAGE=0``; the RTL of the
       selector's list config before its two mends) ``gcl_switch_step_25g`` fails (91 CPU s):
       3 of 44 points, those with the bus value of the cycle before the step pulse at T + 0,
       T + 1 and T + 0 ns (+3000, -7000 and +3000 ns steps), leave the schedule stopped
       (``GCL_STATUS`` 0x00000008 in all eight reads: RUNNING 0, CONFIG_PENDING 0, OPER_VALID
       1, entry 0); the six other points within 2 ns of T and the rest pass; and all six
       requests made 250 to 101 ns before the restart's first start count
       ``GCL_CFG_CHANGE_ERR`` 1 with ``IRQ_CAUSE.GCL_CFG_ERR`` set (RUNNING set after the start at
       every one); the two requests while running count 1 each.
       ``sensor_gcl_switch_step_10g`` fails (57 CPU s) the same way: the same 3 of 44 points
       (T + 0, T + 1, T + 0 ns, ``GCL_STATUS`` 0x00000008) and all six not-running requests
       counted; the running requests count 1 each.
       On commit ``2eb0f69`` (seed 1, ``VG_COVERAGE=0``) both pass: ``gcl_switch_step_25g``
       (74 CPU s) and ``sensor_gcl_switch_step_10g`` (55 CPU s), 44 of 44 points each with 10
       within 2 ns of T, and no count for the six not-running requests.
     - none
     - none
   * - credit-based shapers, line bits
     - ``cbs_25g``, ``cbs_10g`` (gateway: four shapers on classes 6, 5, 4, 3 at 8, 12, 16 and
       4 % of the line), ``sensor_cbs_10g`` (sensor port: one shaper on class 0 at 15 %); seed 1
     - The shapers charge the medium (selector page, "Credit-based shapers"): the test counts
       for each shaped class 8 x (max(D, 60) + 24) line bits per mPacket of D octets before
       its FCS (data, padding, FCS, preamble and SFD, IPG; ``CBS_LINE_OVH`` read at its reset
       value 24). Every shaped class backlogged, an unshaped class above every shaped one (7;
       sensor port 1) sending about 10 % of the line at random (higher-priority interference),
       unshaped classes 0..2 below (gateway). Size phases with their own loCredit (the phase's
       largest frame): 64, 128, 1518, 9216-octet frames (150, 150, 300, 600 us) and a random
       mix of 64..1518 with one frame in twenty of 9216 (300 us); the sensor port's 4 KB TX
       buffer holds no 9216-octet frame, so there 64, 128, 508 and 1518 and a mix of 64..1518.
       Each phase: the line bits of each shaped class within hiCredit + loCredit + one frame
       of idleSlope x W, and the burst bound. Gate phase (300 us, mix up to 1518: a two-entry
       list opening the shaped classes' gates half of every 10 us cycle): the line bits within
       the bound of idleSlope x the open cycles; the schedule checker on every frame. Host
       supply: a class's outstanding frames count from the hand-over to the host driver to the
       match on the line, at most one of above 2000 octets (gateway) or 600 (sensor port), else
       three or, for a shaped class, as many as its idleSlope sends in 2 us. All three pass on
       seed 1.
     - none
     - ``cbs_bw_err_max_pct``, ``cbs_bw_err_pct_<size>``, ``cbs_bw_err_pct_mix`` (no target;
       the check is the bound above)
   * - credit-based shapers, preempted class
     - ``cbs_preempt_25g`` (gateway), ``sensor_cbs_preempt_10g`` (sensor port); seed 1
     - As above with ``MERGE_EN`` and ``VERIFY_DIS``: gateway classes 0..5 preemptable (the
       shaped classes 5, 4, 3 among them, 6 express), the interference class express, so it
       cuts the shaped frames and each fragment is charged its own overhead (a continuation
       counts for the class of the frame it continues). Size phases 1518 and 9216 (sensor port
       508 and 1518) and the mix; no gate phase. Line scoreboard behind the mPacket checker.
       Both pass on seed 1.
     - none
     - as above
   * - credit-based shaper credit bounds and burst
     - ``cbs_credit_25g`` (gateway, seed 1)
     - Shaper 0 on class 6 at 8 %, hiCredit 2.5 x the net charge of a 1518-octet frame,
       loCredit 30000 bits. With ``TX_EN`` low the host queues four class-7 frames of 9216
       octets and eight class-6 frames of 1518 (class 6 waits: credit to hiCredit and held);
       ``TX_EN`` set: class 7 first, then class 6 within 200 ns of its end, in a burst of
       floor(hiCredit / net charge) + 1 = 3 frames (the model of the page's rules; 2.5 keeps
       the count clear of the read context's grant-ahead). Then one 9216-octet class-6 frame
       (credit clamped at -loCredit) and a 1518-octet one, which starts loCredit / idleSlope
       after the first's end (+- 200 ns). ``CBS_CREDIT0`` polled throughout: never outside
       [-loCredit, hiCredit], read exactly at hiCredit and at -loCredit at least once each.
     - none
     - ``cbs_burst_frames``, ``cbs_credit_hi_reads``, ``cbs_credit_lo_reads`` (no target)
   * - gate close and GCL switch with a fragment in flight
     - ``gcl_preempt_25g`` (gateway, seeds 1, 2), ``sensor_gcl_preempt_10g`` (sensor port,
       seed 1)
     - Preemption active (``MERGE_EN``, ``VERIFY_DIS``), long preemptable and short express
       frames backlogged; a 20 us schedule of Set-And-Hold-MAC (express gates), Set-And-
       Release-MAC (all) and the preemptable gates, ``GCL_HOLD_ADV`` and ``GCL_REL_ADV``
       500 ns; a second schedule switched in under traffic. Checks: no frame truncated (line
       scoreboard behind the mPacket checker, host RX scoreboard), the Clause 99 rules of the
       mPacket checker, express frames wholly inside their windows, preemptable frames
       starting inside theirs, some preemptable frames cut.
     - none
     - ``gcl_preempt_fragments`` (no target)
   * - guard band of a frame that wakes the gated selector
     - ``gcl_gb_gated_25g``, ``gcl_gb_gated_10g`` (gateway), ``sensor_gcl_gb_gated_10g``
       (sensor port); seed 1
     - Clock gating as the driver's initialization sets it (``PWR_CG_EN`` every gate,
       ``PWR_CG_HOLD`` 0x10). Two entries, cycle 4000 ns: every gate open 3000 ns, then the last
       class closed 1000 ns. 105 sweep points, one per list cycle: ``PWR_CG_STATUS`` polled
       until the TSEL clock reads stopped, then one frame of the last class (200 to 900 octets
       with FCS) whose last host beat falls at an offset from -900 ns to +36 ns in 9 ns steps
       from the latest start that fits in the open window (the cycle's close less the frame's
       line time with preamble and IPG; ``GCL_GB_MARGIN``, 256 ns, covers the selector-to-line
       latency, so the last ~300 ns of the sweep must wait for the next window); the send
       time is corrected from the host TX monitor's last-beat times. Checks: every frame
       wholly inside an open window of its class (schedule checker); offsets reached from
       -800 ns or less to 0 or more; some frames in the window they arrived in and some in the
       next; ``GCL_LATE`` 0; line and host RX scoreboards.
     - none
     - none
   * - guard band of a preemptable class, with and without a hold
     - ``gcl_preempt_gb_25g``, ``gcl_preempt_gb_10g`` (gateway), ``sensor_gcl_preempt_gb_10g``
       (sensor port); seed 1
     - Class 0 preemptable, ``MERGE_EN`` and ``VERIFY_DIS``, ``GCL_HOLD_ADV`` and
       ``GCL_REL_ADV`` 0. Phase 1: two SetGateStates entries (every gate open 6000 ns, class 0
       closed 4000 ns), 60 frames of class 0 of 1514 octets without FCS. Phase 2:
       Set-And-Release-MAC open 4700 ns, Set-And-Hold-MAC open 1300 ns, SetGateStates class 0
       closed 4000 ns (the hold rises inside a frame at both speeds), 60 more frames. Checks
       on the TX line: every mPacket of class 0 (whole frame, first fragment or continuation)
       starts and ends inside one open window of class 0; some frames cut in phase 2; every
       frame whole at the line scoreboard (behind the mPacket checker) and at the host RX
       scoreboard.
     - none
     - ``gcl_preempt_gb_outside`` (mPackets outside their window; target 0, checked)
   * - loCredit rewritten under a closed gate
     - ``cbs_lo_rewrite_25g`` (gateway), ``sensor_cbs_lo_rewrite_10g`` (sensor port); seed 1
     - Shaper 0 on class 0 at 5 % of the line, hiCredit 12000, loCredit 60000 bits. Two
       entries: every gate open for a 1518-octet frame's line time + ``GCL_GB_MARGIN`` +
       150 ns, then class 0 closed 30 us. One frame of 1514 octets without FCS, queued while
       the gate is closed, ends just before the close; ``CBS_CREDIT0`` read in the closed entry
       must be below -3000 bits; loCredit written 3000, the gate opens 20 us later with the
       class idle. ``CBS_CREDIT0`` polled from 2 us before the opening to 2 us after the next
       close; each read between the model (the page's "Bounds rewritten": frozen until the
       opening, then -loCredit, then min(-loCredit + idleSlope x t, 0) while the gate is open,
       frozen again at the close) at its start with 16 cycles of gate-state latency and at its
       end with none, within 1 bit and an accrual two cycles short or one long (whole cycles,
       no accrual in the clamp cycle); at least five reads inside the open window. The shaper
       checker (``a_recover``, ``a_range``) and every other bound checker on.
     - none
     - none
   * - gate control list banks over a soft reset
     - ``gcl_bank_soft_rst_25g`` (gateway), ``sensor_gcl_bank_soft_rst_10g`` (sensor port, 8
       entries, two classes); seeds 1, 2
     - A bank model from the register map (conventions: a soft reset keeps configuration; tsel
       window) and the selector page ("Gate control list", "Reset"): a list write sets entries
       of the administrative bank, each switch swaps the roles of the banks, a soft reset
       stops the schedule and changes neither the roles nor the entries. Two rounds, each from
       a stopped schedule (power-on; then a soft reset while round 1's list B runs): one list
       switch (round 1) or two (round 2) of lists S (2 to 6 entries, base time in the future,
       ``GCL_CTRL`` = 3), each entry's gate states the complement of list B's entry of the
       same index (random past B's length), intervals of 1000 to 4000 ns unlike B's; then list B (2 to 6 entries of
       random gate states, every class open in one of them, no two neighbours alike, distinct
       intervals of 1500 to 4000 ns, cycle their sum) written with ``GCL_ADMIN_LIST_LEN``,
       ``GCL_ADMIN_CYCLE`` and no change requested; ``MAC_CTRL.SOFT_RST`` for 302 ns with
       ``TX_EN`` and ``RX_EN`` clear, then, as the driver's initialization does,
       ``STATS_STATUS.INIT_DONE`` polled and ``TX_EN``, ``RX_EN`` set; after it only a new
       base time in the future and ``GCL_CTRL`` = 3. Checks: both banks read back
       (``GCL_ACC_ADDR`` BANK 0 and 1, ``GCL_RD_GATES``, ``GCL_RD_INTERVAL``) against the model
       after every switch, before and after every soft reset and while B runs;
       ``GCL_STATUS`` [3:0] 0 after each soft reset; ``GCL_ADMIN_LIST_LEN`` and
       ``GCL_ADMIN_CYCLE`` kept; ``GCL_CCT_*`` against the model; ``GCL_STATUS`` and the
       operational copies after each switch (``GCL_OPER_LIST_LEN`` entries per cycle B's
       length); every class backlogged with frames of 60 to 1000 octets for six cycles of B (at
       least 30 us) and drained while B runs: the schedule checker on every frame, at least 3
       frames of every class; ``GCL_STATUS`` read every 50 to 200 core cycles: running, no
       change pending, its entry index the model's entry at a time from 100 ns before the
       read to 100 ns after it, every entry of B seen so; ``GCL_LATE`` 0; line and host RX
       scoreboards of each round. On commit ``21e6c84`` (``VG_COVERAGE=0``) all four runs
       fail in round 1 and have no error in round 2 (two switches before the reset): after
       the soft reset every administrative entry reads list S's entry (gateway seed 1, entry
       0: gates 0x0d, 1654 ns, where B's 0xf2, 2742 ns was written), and while B should run
       the frames lie outside B's windows ("its gate was not open"): gateway seeds 1, 2: 376
       of 472 and 200 of 247 frames, 63 of 216 and 22 of 122 ``GCL_STATUS`` reads at another
       entry, 3 frames never on the line (seed 2); sensor port seeds 1, 2: 128 of 143 and 40
       of 42 frames, 44 of 228 and 8 of 84 reads. The bank read-backs while B runs and before
       the soft reset between the rounds differ too; after that reset they agree again (the
       roles swapped back).
     - none
     - none

Not checked by these tests: the hold and release advances in time (only their effect on the
frames); a time step while a schedule runs; ``GATE_ENABLE`` set again with a valid
operational list; a config change refused while pending; ``GCL_RD_END`` (``GCL_RD_GATES``
and ``GCL_RD_INTERVAL`` are read by the bank test only) and a software read delaying an entry
(``GCL_LATE`` above 0); a shaper with a
``CBS_LINE_OVH`` other than its reset value; the guard band with cut-through frames of
unknown length; ``CBS_CREDIT`` of shapers other than shaper 0; which frame of several
backlogged classes the selector picks inside a window (strict priority is checked by the
line scoreboard in other tests, not here). In the gated guard-band sweep the offset is that of
the frame's last host beat; the TX queue's delay from that beat to the selector is not
measured, so the offsets at the selector are later by that delay. In the preemptable
guard-band test the hold cuts one frame per run at 25G and 12 at 10G (seed 1); the
release advance and hold advance other than 0 are not exercised there.

The roles of the two list banks over a soft reset (selector page, "Reset") are checked by
``gcl_bank_soft_rst_25g`` and ``sensor_gcl_bank_soft_rst_10g`` (above); on commit ``79f662f``
(the bank roles on the register reset) both pass on seeds 1 and 2 (``VG_COVERAGE=0``). Before
those tests, a probe in the top-level bench, outside the repository and not part of the tests
(one switch, a new administrative list B written with ``GCL_ADMIN_LIST_LEN`` and
``GCL_ADMIN_CYCLE``, ``MAC_CTRL.SOFT_RST`` for 300 ns, the entries read back with BANK 0 and
BANK 1, then a config change to B and B read back as operational; the same after two
switches, then after one again; register reads only, no traffic and no schedule checker), run
with ``VG_COVERAGE=0`` on seeds 1 and 2 of both configurations: on commit ``21e6c84``, after
each soft reset made with bank 1 operational, BANK 0 read the bank of the last operational
list (its entries, and beyond its length what that bank held before), BANK 1 read B, and the
change started the old list (gateway and sensor port, both seeds; the reset made with bank 0
operational read back correctly); on commit ``61c0565`` every read-back matched. ``gcl_sched_25g``, ``sensor_gcl_sched_10g``, ``reset_values``, ``sensor_reset_values``,
``apb_regs``, ``sensor_apb_regs`` and ``tx_reset_traffic`` pass on commit ``61c0565`` (all
their seeds, ``VG_COVERAGE=0``), as do ``make lint``, ``make elab`` and the ``vg_tsel_grant``
proof (``dv/formal``); ``make test``, coverage and mutants were not run on it.

Runs of the scheduling tests on commit ``34323ad`` (the selector's switch inside a cycle: the
start after ConfigChangeTime precomputed, the next cycle cut before it starts and the new
list's first cycle prefetched behind it), no change in the working tree: ``VG_COVERAGE=0 make
test-<name>`` on every registered seed of ``gcl_sched_25g``, ``gcl_sched_10g``,
``gcl_preempt_25g``, ``gcl_gb_gated_25g``, ``gcl_gb_gated_10g``, ``gcl_preempt_gb_25g``,
``gcl_preempt_gb_10g``, ``reset_values``, ``sensor_gcl_sched_10g``, ``sensor_gcl_preempt_10g``,
``sensor_gcl_gb_gated_10g``, ``sensor_gcl_preempt_gb_10g``, ``tx_linerate_sched_25g`` and
``pwr_rev_gcl_wr_25g``: 21 passed, 0 failed; mutants M06 and M13 (``dv/scripts/run_mutant_one.sh``)
killed by ``sensor_gcl_sched_10g`` as in the table; ``vg_tsel_grant`` (task ``nc8``) and
``vg_tsel_cbs`` (tasks ``cbs1``, ``cbs4``) proved by SymbiYosys; ``make lint`` and ``make elab``
pass. None of these tests places a ConfigChangeTime within the first cycles of a running
cycle; the switch at such times is not covered by a kept test on this commit.

Runs on commit ``e364c4d`` (the selector's list config: a time step in the cycle of the switch
boundary keeps the change pending and resolves it again; ConfigChangeError decided by the
request): ``VG_COVERAGE=0 make test-<name>`` on every registered seed of ``gcl_sched_25g``,
``gcl_preempt_25g``, ``gcl_bank_soft_rst_25g``, ``reset_values``, ``sensor_gcl_sched_10g`` and
``sensor_gcl_bank_soft_rst_10g``: 14 passed, 0 failed; ``make lint`` passes. ``make test``,
``make elab``, coverage, mutants and the proofs were not run on it. Neither case has a kept
test. A probe outside the repository, not part of the tests (``vg_tsel_gcl`` alone in
Verilator, both configurations, lists A and B of 8 and, on the gateway, 12 entries of 3 to
6 ns, cycle 128 ns, B switched in at a cycle start of A plus d; gate states and entry index
compared in every core cycle with a schedule computed in the probe from the programmed lists):

* time step of +3000 or -7000 ns at -10 to +10 core cycles around the switch (d = 1, 13,
  64 ns): on ``79f662f`` 6 of 126 runs (sensor port) and 12 of 252 (gateway), those with the
  registered step in the cycle of the switch boundary, left the schedule stopped for good
  (``RUNNING`` 0, ``CONFIG_PENDING`` 0, ``ADMIN_GATES``); on ``e364c4d`` none, at six phases
  of the time bus against the cycle starts;
* base of B in the past: ConfigChange at -135 to +5 core cycles around the first cycle start
  of A restarted by ``GATE_ENABLE``: on ``0a36139`` 117 of 141 (sensor port) and 234 of 282
  (gateway) counted ``GCL_CFG_CHANGE_ERR`` with ``RUNNING`` 0 at the request; a time step
  at -10 to +10 cycles around a request made while A ran: 0 of 24 and 0 of 48 counted; on
  ``e364c4d`` every count follows the rule (also with the step at -10 to +130 cycles: 264 and
  528 counted, none wrongly);
* no failure on either commit, besides the one below, for: the ConfigChange at -10 to +60
  cycles around a cycle start of A (base ahead and in the past, d = 1, 13, 16, 64), d = 0 to
  20 ns, a second ConfigChange at -10 to +10 cycles around the switch (refused up to and in
  the switch cycle, taken from the next), ``GATE_ENABLE`` 0 or a datapath reset at -10 to +10
  cycles around the switch, ``GATE_ENABLE`` 0 or 1 followed by a ConfigChange 1 to 12 and 100
  to 135 cycles later, a read of either bank at -10 to +10 cycles around the request and the
  switch, a list write posted 1 to 10 cycles before the request (the pass reads the written
  entry), and a time step at -10 to +10 cycles around a cycle start with nothing pending;
  ``GCL_LATE`` 0 in every run. The one exception on ``79f662f``: a ConfigChange one cycle
  after ``GATE_ENABLE`` 0 (``RUNNING`` still 1, base in the past) was not counted, the same
  cause as above (1 of 48 runs, sensor port; 2 of 96, gateway); register accesses are further
  apart than that.

Left as it is: when one time sample reaches both the start of the cut cycle and the switch
(d = 1 ns; d = 2 ns at some phases), the new list's first entry takes effect one core cycle
late (selector page, "Cycle timer"), in every sweep with such a d, before and after.

Power
-----

Tests of ``vg_tsn_mac`` in ``tb_vg_top`` with the power test package (``dv/tests/pwr``),
written from the power page (``doc/uarch/pwr.rst``, "Clock gating" and "Quiesce"), the
interfaces page ("Power and control"), the pwr window and gate numbers of the register map and
the requirements' targets and corner cases. Gateway unless the row says otherwise. The SerDes
model is the link partner: host TX frames are checked on the line by the line scoreboard
against the reference model, partner RX frames at host RX against the model's prediction, and
every two-step timestamp request must give one completion. The tests of the power page's
amended rules (software hold, one short received frame, wake events against the request, link
fault, flow control by ``AUTO_EN``, receive-only traffic with ``MERGE_EN``, the RXCLS_HOST
mask, host TVALID while quiesced, list writes with TSEL closing) are the ``pwr_rev_*`` tests
(``vg_pwr_test_rev_*.svh`` in the package ``vg_pwr_rev_tests_pkg.sv``, fragments
``pwr_rev_*.mk`` and ``sensor_pwr_rev_rx1_10g.mk``, files and options in
``pwr_rev_common.mk``); none of them marks a known issue.

Checkers of these tests:

* Gating monitor (``vg_pwr_checker``, ``dv/scoreboard``) on the gated clocks of the power
  probe (``vg_pwr_if``) and the external interfaces: the block is idle from the last word of a
  frame at the PMA TX interface, the last host TX, host RX or completion beat and the end of
  the last register access; a partner frame is activity from its first word on the RX line
  until its last word has left the rate adapter for the RX MAC (the power page's idle
  moment). At the first stimulus after an idle gap longer than the limit (host TVALID, an
  access, a partner frame, the fall of the quiesce request, which releases the stops) every
  gate whose ``PWR_CG_EN`` bit is set
  must have stopped, unless one of its wake terms is the enable of a gate with ``PWR_CG_EN`` 0
  (``vg_pwr_model::closable``; such a gate is not judged); the latest last edge after the
  start of the gap is the gap's off time, its maximum ``cg_off_cycles_max``, at most 64 core
  cycles (the requirement; the power page gives it for the reset hold). A gap that ends with
  output alone (a host RX or completion beat, a TX line frame) had work in flight, such as a
  received frame on its way to the host, and is not judged. A gate with ``PWR_CG_EN`` 0 never
  stops outside a quiesce; with ``dft_cg_test_en`` high no gate stops. During a quiesce: once accept is seen no host TX
  beat is taken until the request falls, and before accept no new host TX frame starts later
  than 8 host cycles after the request (the frame in progress goes on; the specification
  gives no stop latency, so 8 host cycles is the bench's allowance for the two synchronizers).
* Power model (``vg_pwr_model``, ``dv/model``): register offsets and fields, the gate of each
  window, ``PWR_Q_BOUND`` = maximum frame time ((``MAX_FRAME_LEN`` + 20) / 8 core cycles at
  25G, (``MAX_FRAME_LEN`` + 20) x 5 / 16 at 10G, rounded up) plus 100, which is also the
  requirement's accept target.
* Bound checkers (``dv/sva/pwr_bind.sv``, in every top-level, TX-path and RX-path build):
  ``vg_pwr_gate_sva`` per gate (``pwr_run_<u>`` is 1 in a cycle exactly when ``clk_<u>`` has
  an edge at its end; ``dft_cg_test_en`` held gives an edge every cycle and ``pwr_run`` 1;
  ``<u>_idle`` does not change across a cycle without an edge, except in the cycles of the
  unit's datapath reset, which is asynchronous), ``vg_pwr_q_sva`` (accept and
  deny never together, each rises only while ``quiesce_req`` is high and falls only while it
  is low; ``wake`` only with accept), ``vg_pwr_xfer_sva`` (``s_axis_tx_tready`` low while
  TXQ_HOST is stopped, ``m_axis_rx_tvalid`` low while RXCLS_HOST is stopped; ``rb_req`` of the
  txq, tsel, txmm, txfr, rxmac, rxcls and stats windows and their ``rb_ack`` only while the
  window's gate runs).
* Transfer checker ``vg_pwr_hs_sva`` (``dv/sva/pwr_bind.sv``, in the same builds): on every
  unit-to-unit interface with a gated end (interfaces page), a word transfer (valid and
  ready) or a one-cycle pulse without ready happens only in a cycle where ``pwr_run`` of
  both ends is 1 (a never-gated end counts as running), the follow terms of the wake
  table hold, the merge-event input register of the power unit keeps every verify and
  respond event until TXMM takes it, and a closed framer's output carries the word the RS
  fault state asks for (table below). With ``+PWR_HS_SVA_STATS`` it prints per interface the
  transfers and the cycles in which an end was stopped.
* Wake monitor (``vg_pwr_wake_mon``, ``dv/tests/pwr/vg_pwr_test_wake_mon.svh``) on the wake
  probe (``vg_pwr_wake_if``, bound into ``vg_tsn_mac`` only in the wake-margin builds): at
  every clk_core edge the RX MAC's run level and gated clock, the rate adapter's words and the
  wake pulse; per start its t_e (the flip of the start pulse synchronizer's source toggle).
  Margin = gated edges of the current run before the edge that takes the start word; wake
  latency = t_e to the run's first edge, for starts whose run began after t_e.
* Own gate-off measurement of the ``pwr_rev_*`` tests (``vg_pwr_test_rev_base``) for phases in
  which the gating monitor cannot open an idle gap (a link fault, a held host RX stream): the
  idle moment is the end of the test's last register access and of the last TX line frame,
  and every gate of a mask must have had its last gated edge within 64 core cycles of it.

.. list-table::
   :header-rows: 1
   :widths: 12 17 41 15 15

   * - feature
     - tests
     - checks
     - cover points
     - METRIC lines (target)
   * - clock gating on idle
     - ``pwr_gate_idle_25g`` (seeds 1, 2), ``sensor_pwr_gate_idle_10g`` (sensor port at 10G,
       seed 1)
     - ``PWR_CG_HOLD`` reads the reset value 16; ``PWR_CG_EN`` all ones. Six bursts of 4 to 12
       host TX frames (64 to 1518 octets, a fifth with two-step requests, TVALID gaps in every
       other burst) and 4 to 12 partner frames at once, host RX back-pressure in every third;
       after each, idle gaps of 150 to 400 cycles: every gate stops within the limit (gating
       monitor), ``PWR_CG_STATUS`` reads every gate stopped with its idle flag set, and a write
       then read of one register of each gated window (txq, tsel, txmm, txfr, rxmac, rxcls,
       stats) while its gate is stopped completes with the data written. Line and host RX
       scoreboards; one completion per two-step frame.
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles)
   * - random gating
     - ``pwr_gate_random_25g`` (seeds 1, 2)
     - Twelve rounds of a random ``PWR_CG_EN`` mask (all ones first) and ``PWR_CG_HOLD`` 0 to
       40, random mixes of host TX and partner traffic (sizes, gaps, back-pressure), 1 to 10
       register write-then-read accesses to random gated windows at random times, random idle
       gaps. Enabled gates stop within four chained holds (the deepest wake-term chain of the
       power page, TXMM, TSEL, TXQ_CORE, STATS; 2 core cycles per hold cycle) plus 16 cycles,
       and never less than 64;
       those held open by a disabled gate's enable among their wake terms are not judged (the
       64-cycle target is given for the reset hold only); disabled gates never stop;
       scoreboards.
     - none
     - none
   * - RX wake
     - ``pwr_wake_rx_25g``, ``pwr_wake_rx_10g`` (gateway at 10G), seed 1
     - Six rounds: 2000 to 6000 idle cycles (the RX MAC clock stopped, ``PWR_CG_STATUS`` all
       stopped), then 8 to 24 partner frames queued at once (64, 65 to 200 and 1518 octets;
       the first 64 or 1518) at the minimum IPG: every frame reaches the host, the first one
       included, matched against the model.
     - none
     - none
   * - DFT gate override
     - ``pwr_dft_25g`` (seed 1)
     - ``dft_cg_test_en`` high from power-on, ``PWR_CG_EN`` all ones with hold 0: through six
       traffic bursts and idle no gate stops, ``PWR_CG_STATUS`` reads all running, every
       window answers. After ``dft_cg_test_en`` falls the gates stop on idle. A static DFT
       level (power page, "Clock gating"), it falls with the host streams idle, just after a
       rising edge of ``clk_host``: it reaches ``s_axis_tx_tready`` combinationally (the
       TXQ_HOST ``pwr_run``, whose enable is low on idle), so a change between ``clk_host``
       edges moves TREADY between edges, which the edge checker flags.
     - none
     - none
   * - gate close time after a soft reset
     - ``pwr_cg_soft_rst_25g`` (seed 1), ``sensor_pwr_cg_soft_rst_10g`` (sensor port at 10G,
       seed 1)
     - ``PWR_CG_EN`` 0x1FF, ``PWR_CG_HOLD`` 16, link up, no traffic, every gate stopped. Four
       rounds: ``MAC_CTRL.SOFT_RST`` written set, held 300 ns, written clear, then
       ``PWR_CG_STATUS`` read back to back for 2000 core cycles. Per gate, the time from the
       clk_host edge that takes the release write's PREADY to the last rising edge of its
       gated clock (power probe), in core cycles: at most 64 (the requirement) in every round;
       every gate reads stopped at the end of the round. The first read that showed each gate
       stopped is printed too (it adds the read's latency). The gating monitor's gap rule is
       off during the rounds (the soft reset opens the gates). On commit ``a1ee19e`` (seed 1,
       ``VG_COVERAGE=0``): STATS closes 141.3 to 141.8 core cycles after the release write on
       the gateway (first read stopped at 160.9) and 77.4 to 77.7 on the sensor port; every
       other gate within 30. On commit ``bc1c6c9`` (``run_all.sh`` as ``make test`` runs it,
       with coverage): both pass; the latest gate (STATS) closes 32.8 core cycles after the
       release write on the gateway, 32.7 on the sensor port.
     - none
     - ``pwr_cg_soft_rst_close_<gate>`` (target at most 64 core cycles, checked),
       ``pwr_cg_soft_rst_read_<gate>`` (printed)
   * - quiesce accept
     - ``pwr_quiesce_25g`` (seeds 1, 2), ``sensor_pwr_quiesce_10g`` (sensor port at 10G,
       seed 1)
     - ``PWR_Q_BOUND`` equal to the model's figure. Six rounds (gating off in half: the
       sequencer gates anyway): host TX and partner traffic with maximum-length frames, the
       feeders stop with a frame in progress on either side, the request at a random point
       (at least 64 cycles after the last partner /S/): accept within the target and
       ``PWR_Q_BOUND``, ``PWR_Q_TIME`` not above the port figure, every gated clock stopped
       at accept, state QUIESCED without wake, cause QUIESCE_ACC only; quiesced for 200 to
       1500 cycles with no gated edge, no host RX frame and no TX line frame; the request
       falls, accept falls, RUN, traffic resumes. Then a maximum-length frame in progress on
       both sides at the request. Scoreboards (no frame cut or lost).
     - none
     - ``quiesce_accept_cycles_max`` (at most one maximum frame time plus 100 core cycles:
       293 at 25G, 581 at 10G for ``MAX_FRAME_LEN`` 1518)
   * - quiesce deny and interrupt causes
     - ``pwr_quiesce_deny_25g`` (seed 1)
     - WAKE_PENDING: a partner frame queued behind the one in progress at the request, a
       ``PWR_WAKE`` write during the drain, host TVALID of a new frame after the ingress
       stopped (the frame is taken once deny releases the stops); FC_ACTIVE: class 0 above
       ``RXC_XOFF`` 1 with ``TXFR_FC_CTRL.AUTO_EN`` set (PAUSE mode; restored after), host RX
       held, eight frames of class 0 sent, ``RXC_FC_STATUS`` checked; the PAUSE frames are not
       modelled, so in this case the line and host RX scoreboards are off and the eight frames
       are counted at host RX after the release; BOUND: a partner frame longer
       than the bound, a host frame stalled inside for longer than the bound (deny not before
       the bound less 8 cycles). Each: deny within the bound plus 32 cycles, ``PWR_Q_STATUS``
       DENIED with exactly that reason, QUIESCE_DENY and not QUIESCE_ACC, ``irq`` high with
       the cause masked in, RUN after the request falls. Then an accept and a ``PWR_WAKE``
       write while quiesced: ``wake``, ``PWR_Q_STATUS`` wake bit, cause WAKE.
     - none
     - ``quiesce_accept_cycles_max`` (one accept)
   * - quiesce races (requirement's corner case)
     - ``pwr_quiesce_race_25g`` (seed 1)
     - PFC mode: frames of the highest class queued behind a PFC pause of 2000 quanta, request
       at a random time: accept, then the frames leave once RUN and the pause is over; a PFC
       frame arriving during the drain: deny WAKE_PENDING; six requests with a 1518-octet frame
       in progress on both sides at random points: accept; while quiesced an access is served
       without wake, a partner frame raises ``wake`` (cause WAKE) and reaches the host only
       after the request falls, a ``PWR_WAKE`` write raises ``wake``.
     - none
     - ``quiesce_accept_cycles_max``

   * - RX start-of-frame wake margin
     - ``pwr_wake_margin_25g``, ``pwr_wake_margin_10g`` (gateway at 10G),
       ``sensor_pwr_wake_margin_10g`` (sensor port at 10G), seed 1
     - ``PWR_CG_HOLD`` reads the reset value 16, ``PWR_CG_EN`` all ones. Per trial: every
       gated clock stopped, then a 64-octet partner frame A, then a frame B (64 to 1518
       octets, followed by 0 to 3 frames at the minimum IPG) aimed so that its start word
       reaches the rate adapter's W2 stage (t_e) d core cycles after the RX MAC gate closes
       behind A, d = -12 .. 44, each once per clock setting (negative: B comes while the hold
       runs out). The aim comes from A of the same trial (push to t_e) and the measured time
       from A's wake pulse to the close. Starts on lane 0 and on lane 4. Clock settings
       (partner RX PMA / core): 0/0, +100/0, -100/0, -100/+100, +100/-100 ppm. Wake monitor
       on ``pwr_run_rxmac``, ``clk_rxmac``, ``ra_col_en``/``ra_xgd``/``ra_xgc``,
       ``ra_rx_sof_wake`` and the source toggle of the rate adapter's start pulse
       synchronizer (t_e): no word other than an all-idle word reaches the RX MAC input in a
       cycle without a gated edge, every start word comes at least one gated edge after the
       first edge of its run, ``pwr_run_rxmac`` agrees with the gated clock, one start at W2
       and one at the RX MAC per frame sent; from ``ra_rx_sof_wake`` to the first gated edge
       exactly 2 edges (power page), wake latency from t_e at most 7 and the start word more
       than 10.9 (25G) or 11.9 (10G) cycles after t_e (rate-adapter page). Host RX scoreboard
       against the model; ``RX_PKTS``, ``RX_FRAMES_OK``, ``RX_OCTETS_OK`` and the stored
       frames of every class equal the frames sent; the gating monitor, except for an idle gap
       that B ends while A is still on its way to the host (such gaps are counted and not
       judged).
     - the sweep fails unless woken starts reach every eighth of the core period, both
       lanes, every 5-cycle bin of t_e 0 .. 40 cycles after the close and a gate closing
       after t_e, and frames B reach each 4-cycle bin of t_e -12 .. 0 from the close
     - ``rx_wake_margin_cycles_min`` (at least 1; rate-adapter page by design 3 at 25G, 4 at
       10G); ``rx_wake_latency_cycles_max`` (rate-adapter page: at most 7);
       ``rx_wake_pulse_edges_max`` (power page: 2); ``rx_sof_word_after_te_cycles_min``
       (rate-adapter page: more than 10.9 at 25G, 11.9 at 10G)
   * - RX start-of-frame hold against the rate-adapter FIFO
     - ``pwr_sof_hold_25g`` (gateway, hold 36), ``pwr_sof_hold_10g`` (gateway at 10G, hold
       84), ``sensor_pwr_sof_hold_10g`` (sensor port, hold 44); seed 1
     - ``PWR_CG_EN`` all ones, the wake monitor of the wake-margin tests. Partner / core clock
       offsets +100/-100 ppm (the rate-adapter FIFO climbs to its high mark and stays there
       through idle), 0/0 and -100/+100 ppm; for each a train of 60 back-to-back frames of 64
       to 9000 octets at the minimum IPG (sensor port, 4 KB buffer: 120 frames of 64 to 1518
       octets), then 40 trials of one frame after every gate has
       closed, followed by 0 to 3 frames at the minimum IPG. For every start word: the core
       edges from the edge that raised its ``ra_rx_sof_wake`` to the edge at which the RX MAC
       takes it (the wait), and the slack: the power page's hold minus the wait, at least 1
       (the page's margin cycle); a start without its pulse fails; at least one woken start
       per setting. The wake monitor's checks (no word lost, margin at least one gated edge),
       host RX scoreboard, RX statistics against the frames sent.
     - none
     - ``rx_sof_wait_max_cycles``, ``rx_sof_wait_woken_max_cycles``,
       ``rx_sof_hold_slack_min_cycles`` (at least 1)
   * - loss across a wake
     - ``pwr_wake_loss_25g`` (seed 1)
     - Every gate stopped. Per gated window (txq, tsel, txmm, txfr, rxmac, rxcls, stats): the
       reset values of the registers used (register model), one write alone to measure the
       close behind it (10 to 15 core cycles after the write's answer), then 37 pairs: write
       A, then B (in turn a write of another register and a read) started d = -24 .. +12
       core cycles from that close; after each, every register used read back against the
       register model (reset values, values written under the write mask); PSLVERR or a
       time-out fails. Host TX: frame A, then frame B's first TVALID at A's last beat plus
       the close time of TXQ_HOST (measured) plus d = -6 .. +4 host cycles, three times each;
       line scoreboard (no frame lost or duplicated), TREADY low while TXQ_HOST is stopped
       (``vg_pwr_xfer_sva``). Gating monitor, host RX scoreboard.
     - the sweep fails unless, per window, a write and a read B reopen the gate within 3
       cycles of its close or hold it open, and one B meets the gate closed longer; for host
       TX, TVALID with TXQ_HOST running, closed 1 to 2 host cycles, and closed longer
     - none
   * - TXMM hold set by software
     - ``pwr_rev_hold_25g`` (seeds 1, 2)
     - ``TXMM_CTRL`` = MERGE_EN, VERIFY_DIS, HOLD; ``TXMM_STATUS`` PREEMPT_ACTIVE and
       HOLD_ACTIVE read 1. ``PWR_CG_EN`` all ones at the reset hold. Six rounds of 1 to 6
       partner frames (64 to 1518 octets), idle gaps of 120 to 300 cycles: every gate stops
       within the limit (gating monitor), ``PWR_CG_STATUS`` all stopped; in every other round
       a quiesce request after the idle: accept within the target, quiesced 100 to 400 cycles
       with no gated edge, released. No host TX frame while HOLD is set. HOLD cleared
       (HOLD_ACTIVE 0), then host TX and partner frames; scoreboards.
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles), ``quiesce_accept_cycles_max`` (at most
       293 core cycles)
   * - one short received frame
     - ``pwr_rev_rx1_25g``, ``pwr_rev_rx1_10g`` (gateway at 10G), ``sensor_pwr_rev_rx1_10g``
       (sensor port at 10G), seeds 1, 2
     - ``PWR_CG_EN`` all ones at the reset hold; eight rounds of one 64-octet partner frame and
       nothing else (host RX back-pressure 50 to 100 % in every other round), then 100 to 400
       idle cycles: the gating monitor judges the gap from the latest of its activity list, the
       last word of the frame leaving the rate adapter for the RX MAC and the frame's last
       host RX beat; every gate stops within the limit; ``PWR_CG_STATUS`` all stopped; one
       host RX frame per round, matched against the model.
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles)
   * - wake event against the quiesce request
     - ``pwr_rev_wake_sweep_25g`` (seeds 1, 2)
     - A ``PWR_WAKE`` write and a partner /S/ (64-octet frame), each aimed at 41 offsets
       -10..+30 core cycles from the port rise of ``quiesce_req`` (latency calibrated per kind,
       offsets in random order). Measured on ``clk_core`` edges: the port rise (first edge after
       it), the request synchronizer's output and the event at the sequencer's input (probe
       ``vg_pwr_rev_q_if`` bound into ``vg_pwr``). An event at or after the synchronizer output
       must give deny with WAKE_PENDING among the reasons, or accept followed by ``wake``
       within 400 cycles; accept alone only for an earlier event (those within 4 cycles
       before the port rise are counted apart). At least 30 of the 41 offsets reached per kind.
       Accept within the target; every partner frame reaches the host after the request falls.
     - none
     - ``quiesce_accept_cycles_max`` (at most 293 core cycles), ``wake_sweep_offsets_reached_0``
       and ``_1`` (41 offsets swept; at least 30 reached)
   * - link fault
     - ``pwr_rev_fault_25g`` (seeds 1, 2)
     - ``PWR_CG_EN`` all ones at the reset hold. The partner sends local-fault ordered sets,
       then (second phase) is silent. ``RA_STATUS`` fault state local. From the end of the last
       register access every gate's last edge within 64 cycles (the test's own measurement:
       the fault words leaving the rate adapter are activity for the gating monitor); for 1000
       cycles remote-fault ordered sets on the TX line in every 100-cycle window (line
       monitor) with the TXFR clock stopped and no frame; quiesce accepted within the target
       and released; the link comes back (``LINK_STATUS``) and host TX and partner frames
       pass; scoreboards. Idle gaps before and after judged by the gating monitor. The
       transfer checker's ``a_xgmii_tx_idle`` checks every closed-framer word against the RS
       state.
     - none
     - ``cg_off_fault_cycles_max`` and ``cg_off_cycles_max`` (at most 64 core cycles),
       ``quiesce_accept_cycles_max`` (at most 293)
   * - flow control and quiesce by AUTO_EN
     - ``pwr_rev_fc_25g`` (seeds 1, 2)
     - Class 0 above ``RXC_XOFF`` 1 page (host RX held, eight 1518-octet class-0 frames,
       ``RXC_FC_STATUS`` bit 0). ``TXFR_FC_CTRL.AUTO_EN`` clear: every gate but RXCLS_CORE,
       RXCLS_HOST (which hold the frames) and STATS stops within 64 cycles of the last
       register access (own measurement), TXFR stopped. A quiesce request is then denied with
       reason BOUND only (no FC_ACTIVE), not before the bound less 8 cycles, TXFR still
       stopped at the deny: the first held frame is already presented (TVALID high, TREADY
       low), AXI4-Stream does not let it be withdrawn and a frame being delivered finishes
       (power page, "Quiesce"), so the drain cannot reach a frame boundary. The frames reach
       the host after release, matched against the model. AUTO_EN set (PAUSE mode): deny with
       FC_ACTIVE only; the PAUSE frames are not modelled (line and host RX scoreboards off in
       this phase, the eight frames counted at host RX instead).
     - none
     - ``cg_off_fc_cycles_max``, ``cg_off_cycles_max`` (at most 64 core cycles)
   * - receive-only traffic with MERGE_EN
     - ``pwr_rev_merge_rx_25g`` (seeds 1, 2)
     - ``TXMM_CTRL`` = MERGE_EN, VERIFY_DIS (PREEMPT_ACTIVE 1, no verify mPacket) first.
       ``PWR_CG_EN`` all ones at the reset hold. Six rounds: once TXQ_CORE, TSEL, TXMM and TXFR
       are stopped, 2 to 8 partner frames (64 to 1518 octets, minimum or random IPG): no edge
       of those four gated clocks until every frame has reached the host. Then ``MERGE_EN``
       alone: the block's verify mPacket is answered by a partner respond mPacket,
       ``TXMM_STATUS`` SUCCEEDED with PREEMPT_ACTIVE, two more such rounds; a partner verify
       mPacket: one respond mPacket on the line (the gates may run for it), then the four gates
       stopped again before the next round. Then host TX and partner frames; scoreboards; idle
       gaps judged. The transfer checker's ``a_mm_*`` properties check the verify and respond
       events through the merge-event input register.
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles)
   * - datapath soft reset with a merge event pending
     - ``pwr_rev_mm_rst_25g`` (seed 1)
     - ``TXMM_CTRL`` = MERGE_EN, VERIFY_DIS, ``PWR_CG_EN`` all ones. Trials: once TXMM is
       stopped, a partner verify mPacket (SMD-V) and, d core cycles after it is queued,
       ``MAC_CTRL.SOFT_RST`` set for 64 cycles and cleared, link awaited; d = 0, 1, .. 120 in
       up to three passes (the window is about two cycles wide and moves with the phase of
       ``clk_core`` to ``clk_host`` at the register write, so every d is tried at other
       phases in each pass) until three datapath resets began or ended with
       pwr's merge-event input register set (counted by ``vg_pwr_hs_sva`` in
       ``vg_sva_meas_pkg``); the test fails if none did. The
       ``a_mm_*`` properties (capture, held, once, source, bound) check every cycle around the
       resets. Then host TX and partner frames as the model predicts (scoreboards); the gating
       monitor is not judged.
     - none
     - ``pwr_mm_rst_pending_hits`` (resets met with an event pending)
   * - RXCLS_CORE gating with RXCLS_HOST enabled off
     - ``pwr_rev_cg_mask_25g`` (seeds 1, 2)
     - ``PWR_CG_EN`` with bit 7 (RXCLS_HOST) 0 and every other bit 1, reset hold. Six rounds of
       host TX and partner frames with host RX back-pressure, idle gaps of 150 to 400 cycles:
       every gate but RXCLS_HOST stops within 64 cycles (gating monitor), RXCLS_HOST never
       stops; ``PWR_CG_STATUS`` reads them so. Scoreboards.
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles)
   * - host TVALID while quiesced
     - ``pwr_rev_tvalid_q_25g`` (seeds 1, 2)
     - ``PWR_CG_EN`` all ones. Six rounds: quiesce accepted; the host presents a new frame
       (64 to 1518 octets) and holds TVALID for 400 to 1200 core cycles: TREADY low at every
       ``clk_host`` edge, no beat taken, no edge of any gated clock (TXQ_HOST included),
       ``wake`` low, accept high. The request falls: the frame is taken and is the one frame on
       the line, matched against the model.
     - none
     - ``quiesce_accept_cycles_max`` (at most 293 core cycles), ``cg_off_cycles_max`` (at most
       64)
   * - list writes with TSEL closing
     - ``pwr_rev_gcl_wr_25g`` (seeds 1, 2)
     - ``PWR_CG_EN`` all ones at ``PWR_CG_HOLD`` 0 (TSEL closes between accesses). 16 entries
       of the administrative gate control list from a random base (wrapping past entry 255 in
       some seeds) through ``GCL_ACC_ADDR``, then per entry ``GCL_ACC_GATES`` (random gates,
       operation 0 to 2), ``GCL_ACC_INTERVAL`` (random, below 10^9) and ``GCL_ACC_CMD`` WRITE,
       each access after a random gap of 3 to 30 core cycles; every ``GCL_ACC_CMD`` gives
       exactly one list write within 8 core cycles of its answer (a write done twice writes
       the same data, which no read shows: list-write probe ``vg_pwr_rev_gcl_if`` bound into
       ``vg_tsel_gcl_mem``, counting the memory's register-window write grants);
       ``GCL_ACC_ADDR`` then reads the base plus 16 (the entry field advances by one per
       write). Then ``MAX_FRAME_LEN`` 16383
       (bound 2151 core cycles) and a host that stalls inside a frame keeps the sequencer in
       DRAIN (hold skipped) until a deny with BOUND: 6 more entries written the same way, the
       state still DRAIN after the last with neither accept nor deny at the ports; then every
       gate but TXQ_HOST, TXQ_CORE and STATS (which the begun frame may keep open) has its
       last edge within 64 core cycles of the last access and stays closed for 300 cycles
       (own measurement), still in DRAIN. Every entry of both phases read back
       (``GCL_ACC_ADDR`` write, ``GCL_RD_GATES``, ``GCL_RD_INTERVAL``, the same gaps) against
       what was written. Gating monitor, in the DRAIN phase without those three gates and
       RXCLS_CORE (the deny releases the stops with the request high and the resume term
       reopens RXCLS_CORE, which the monitor does not count as activity); line scoreboard for
       the stalled frame.
     - none
     - ``cg_off_cycles_max``, ``cg_off_drain_cycles_max`` (at most 64 core cycles)
   * - gating with preemption, automatic PFC and interrupt events
     - ``pwr_mix_25g`` (seeds 1, 2), ``sensor_pwr_mix_10g`` (sensor port at 10G, seed 1)
     - SerDes loopback (the block is its own link partner). ``PWR_CG_HOLD`` reads the reset
       value 16, ``PWR_CG_EN`` all ones before every other setting. Flow control of the
       integration guide's worked example (lossless class, ``RXC_XOFF`` / ``RXC_XON``,
       ``RXC_LIMIT`` of the other classes, ``TXQ_LIMIT`` with the paused-class rule,
       ``TXFR_FC_CTRL`` PFC mode with AUTO_EN, XOFF quanta 1000, refresh 600), RX MAC in PFC
       mode. ``TSEL_PMAC_MAP`` random with classes of both MACs (sensor port: class 0
       preemptable, class 1 express), random ``ADD_FRAG_SIZE``, ``MERGE_EN`` with verification:
       the block's verify and respond mPackets come back, ``TXMM_STATUS`` SUCCEEDED with
       PREEMPT_ACTIVE, cause MM_VERIFY_OK. ``IRQ_MASK`` = RX_DROP, CPL_OVERFLOW. Six rounds:
       lossless-class and other-class frames (64 octets to the example's longest, tagged) at
       line rate, a quarter with two-step requests (all of them in rounds 1 and 4, where the
       completion stream is held not ready until its FIFO overflows), host RX TREADY held low
       in random phases (1 to 8 us at 25G, twice that at 10G); then everything drains and an
       idle gap of 300 to 3000 core cycles follows: every gate reads stopped at its end (power
       probe), irq is high while a masked cause is due (tail drops of the round, completion
       overflow), ``IRQ_CAUSE`` shows them, W1C clears them and irq falls. Gating monitor on
       every gap (64-cycle target). Own PFC frames checked (format, quanta, XOFF / refresh /
       XON); pause checker on the loopback (no frame of a paused class starts after the
       standard's reaction time, paused classes resume) and worst reaction within the
       example's link response; at least one XOFF; no tail drop of the lossless class. Line
       and host RX scoreboards against the model (tail drops only as counted), mPacket checker
       (at least one cut frame where the longest frame allows a cut: gateway), completions
       plus ``TS_CPL_DROPS`` equal to the two-step frames, ``TX_FRAMES_OK`` (data and own
       control frames), ``TX_CT_UNDERRUNS`` 0, ``MM_FRAG_TX`` / ``MM_VERIFY_TX`` /
       ``MM_RESPOND_TX`` and their RX twins against the mPackets on the line, TX and RX PFC
       counters per class against the control frames, RX tail drops per class. The sensor
       port's example limits frames to 112 octets, so no frame is cut there (a cut needs two
       fragments of 64 octets or more). The log also counts the data frames that started more
       than 1 us after the first own XOFF of their class's pause episode (a diagnosis, not a
       check); ``+PWR_MIX_NO_GATING`` and ``+PWR_MIX_NO_MERGE`` are for diagnosis runs only and
       always make the run fail. ``sensor_pwr_mix_10g`` was a known issue (frames of the paused
       preemptable class started up to 3159 ns after the block's own PFC frame); since the
       merge looks at the pause vector at the frame start it passes (seed 1, worst reaction
       328.9 ns, 3289 bit times).
     - none
     - ``cg_off_cycles_max`` (at most 64 core cycles), ``pause_reaction_worst_pwr_mix_25g_bits``
       and ``_cycles`` (at most the standard's reaction time, 80 pause_quanta; and the example's
       link response), ``pause_reaction_worst_pwr_mix_10g_bits`` and ``_cycles`` (60
       pause_quanta; example 600 ns), ``fc_example_headroom_pages``

Runs of the power tests named above on commit ``233d2b9`` (no RTL change in the working tree;
test files as listed in this section): ``VG_BUILD_DIR=<dir> VG_JOBS=3 bash dv/scripts/run_all.sh
<tests>``, the runner that ``make test-<name>`` calls, on every registered seed of
``pwr_rev_hold_25g``, ``pwr_rev_rx1_25g``, ``pwr_rev_rx1_10g``, ``sensor_pwr_rev_rx1_10g``,
``pwr_rev_wake_sweep_25g``, ``pwr_rev_fault_25g``, ``pwr_rev_fc_25g``, ``pwr_rev_merge_rx_25g``,
``pwr_rev_cg_mask_25g``, ``pwr_rev_tvalid_q_25g``, ``pwr_rev_gcl_wr_25g``,
``pwr_quiesce_deny_25g``, ``pwr_gate_random_25g``, ``pwr_gate_idle_25g``, ``pwr_wake_loss_25g``,
``pwr_quiesce_25g`` and ``sensor_pwr_quiesce_10g``: 31 passed, 0 failed. Figures of those runs
(seed 1, seed 2): ``cg_off_cycles_max`` 30, 29 (``make test-pwr_gate_idle_25g``), 30, 30 (``make
test-pwr_rev_hold_25g``), 30, 30 (``make test-pwr_rev_rx1_25g``), 29, 29 (``make
test-pwr_rev_rx1_10g``), 30, 30 (``make test-sensor_pwr_rev_rx1_10g``), 29, 29 (``make
test-pwr_rev_fault_25g``, ``make test-pwr_rev_fc_25g``, ``make test-pwr_rev_cg_mask_25g``), 34,
34 (``make test-pwr_rev_merge_rx_25g``), 28, 28 (``make test-pwr_rev_tvalid_q_25g``), 4, 3 at
hold 0 (``make test-pwr_rev_gcl_wr_25g``); the own measurements ``cg_off_fault_cycles_max``,
``cg_off_fc_cycles_max`` and ``cg_off_drain_cycles_max`` 0 in every run (every gate of the mask
had stopped by the idle moment); ``quiesce_accept_cycles_max`` 194, 233 of 293 (``make
test-pwr_quiesce_25g``), 514 of 581 (``make test-sensor_pwr_quiesce_10g``, seed 1), 19, 19
(``make test-pwr_rev_hold_25g``, ``make test-pwr_rev_fault_25g``, ``make
test-pwr_rev_tvalid_q_25g``), 60, 60 (``make test-pwr_rev_wake_sweep_25g``);
``wake_sweep_offsets_reached_0`` / ``_1`` 34 / 36 and 37 / 36 of 41 (``make
test-pwr_rev_wake_sweep_25g``). ``pwr_gate_random_25g`` and ``pwr_wake_loss_25g`` print no
figure. ``pwr_mix_25g`` and ``sensor_pwr_mix_10g`` were not run with them.

Transfers between gated units (``vg_pwr_hs_sva``). The interfaces with two ends on different
gated clocks, or one gated and one never gated, as the interfaces page lists them, with the
rule the specification gives for each (power page, "Clock gating", its wake table and its
rules; the run masks of the unit pages) and the properties that check it. ``a_*`` properties
fail when a transfer or pulse is seen in a cycle in which ``pwr_run`` of one end is 0;
``f_*`` properties fail when a gate does not run in the cycle after one in which the gate
whose enable is its follow term ran (the term opens it on the next cycle and keeps it open one
cycle past the source's last edge). The host streams and the register bus are checked by
``vg_pwr_xfer_sva`` and are not repeated.

.. list-table::
   :header-rows: 1
   :widths: 22 14 40 24

   * - interface (signals)
     - ends
     - rule of the specification
     - properties
   * - grants (``tsel_X_grant``, one cycle)
     - TSEL to TXQ_CORE
     - the grant registers are ANDed with ``pwr_run_tsel`` (selector page, signals to
       other-gate logic); the TSEL enable is a follow term of TXQ_CORE (wake table: grants
       are one-cycle pulses)
     - ``a_exp_grant``, ``a_pre_grant``, ``f_tsel_txq_core``
   * - read-context words (``txq_X_valid``, ``txmm_X_ready``), charged to the shaper by tsel
     - TXQ_CORE to TXMM, TSEL observes
     - ``txq_X_valid`` ANDed with ``pwr_run_txq_core`` (TX queue page), ``txmm_X_ready`` with
       ``pwr_run_txmm`` (merge page); context word valid is a TXMM wake term; the TXMM enable
       is a follow term of TSEL (word handshakes charged to the shapers)
     - ``a_exp_word``, ``a_pre_word`` (all three ends run), ``f_txmm_tsel``
   * - underrun drop (``txmm_X_drop``, one cycle)
     - TXMM to TXQ_CORE
     - zero while the merge is idle, so never held by a stopped TXMM (merge page)
     - ``a_exp_drop``, ``a_pre_drop``
   * - frame done (``txmm_X_done``, one cycle)
     - TXMM to TSEL
     - zero while the merge is idle; TXMM enable follow term of TSEL
     - ``a_exp_done``, ``a_pre_done``, ``f_txmm_tsel``
   * - verify and respond events (``rxm_verify_rx``, ``rxm_respond_rx``, one cycle)
     - RXMAC to pwr (never gated)
     - ANDed with ``pwr_run_rxmac`` (RX MAC page); they enter the power unit's merge-event
       input register only while ``txmm_merge_en`` (power page, "Clock gating"; interfaces
       page)
     - ``a_verify_rx``, ``a_respond_rx`` (with ``txmm_merge_en``)
   * - merge-event input (``pwr_mm_verify_rx``, ``pwr_mm_respond_rx``, registers held until
       taken; read by upward name from ``vg_tsn_mac``)
     - pwr (never gated) to TXMM
     - an event with ``txmm_merge_en`` is in the register in the next cycle; the register
       holds while TXMM is stopped, falls after a cycle with TXMM running unless a new event
       of its kind came, rises only after such an event, and is a TXMM wake term: taken within
       4 cycles of the event (wake term, enable one cycle later, first edge one cycle after
       that, one of margin); RXMAC running does not open TXMM (power page, "Clock gating" and
       its rules), so no follow property
     - ``a_mm_verify_capture``, ``a_mm_respond_capture``, ``a_mm_verify_held``,
       ``a_mm_respond_held``, ``a_mm_verify_once``, ``a_mm_respond_once``,
       ``a_mm_verify_source``, ``a_mm_respond_source``, ``a_mm_verify_bound``,
       ``a_mm_respond_bound``
   * - mPacket words (``txmm_valid``, ``txfr_ready``)
     - TXMM to TXFR
     - ``txmm_valid`` ANDed with ``pwr_run_txmm``, ``txfr_ready`` with ``pwr_run_txfr``; the
       TXMM enable is a follow term of TXFR (lockstep mPacket stream)
     - ``a_mpkt_word``, ``f_txmm_txfr``
   * - MAC control words (``txfr_fc_valid``, ``txmm_fc_ready``)
     - TXFR to TXMM
     - ``txfr_fc_valid`` ANDed with ``pwr_run_txfr``, ``txmm_fc_ready`` with ``pwr_run_txmm``;
       ``txfr_fc_valid`` is a TXMM wake term
     - ``a_fc_word``
   * - internal XGMII (``txfr_xgd``, ``txfr_xgc``, ``txfr_ts_mark`` on ``ptx_col_en``),
       after the framer's fault stage on the ungated clock
     - TXFR to pcs_tx (never gated)
     - the encoder takes a word on every ``ptx_col_en``; words between frames are idle, and
       when the framer stops every word in flight is idle (TX framer page, first edge after
       reopening); the fault stage replaces an idle word by two remote-fault ordered sets
       while the RS state (``ra_rs_tx``, read by upward name) is send remote fault (TX framer
       page, "Fault reaction")
     - ``a_xgmii_tx_idle``: on a ``ptx_col_en`` cycle with TXFR stopped no mark, and the
       remote-fault word while the RS state is send remote fault, else the idle word; either
       of the two in the first two ``ptx_col_en`` cycles at or after a change of the state
   * - TX timestamp pulses (``txfr_ts_req``, ``txfr_ts_end``)
     - TXFR to tsu (never gated)
     - ANDed with ``pwr_run_txfr`` (TX framer page, run masks)
     - ``a_tx_ts_req``, ``a_tx_ts_end``
   * - RX line section (``ra_col_en``, ``ra_xgd``, ``ra_xgc``; no ready)
     - rxra (never gated) to RXMAC
     - the RX start-of-frame wake opens RXMAC before the /S/ word arrives, and the
       start-of-frame hold after it (36, 84 or 44 core cycles by configuration and speed)
       keeps it open until the word has left the rate-adapter FIFO; the RX MAC is not idle
       while a frame is in its stages (power page; RX MAC page, idle rule)
     - ``a_ra_frame_word``: every word from a /S/ (lane 0 or 4) to the word with the next
       control character arrives while RXMAC runs
   * - RX timestamp take (``rxm_ts_take``, one cycle)
     - RXMAC to tsu (never gated)
     - ANDed with ``pwr_run_rxmac`` (RX MAC page)
     - ``a_rx_ts_take``
   * - frame words (``rxm_valid``; no ready)
     - RXMAC to RXCLS_CORE
     - ANDed with ``pwr_run_rxmac``; the RXMAC enable is a follow term of RXCLS_CORE (words
       have no ready)
     - ``a_rxm_word``, ``f_rxmac_rxcls_core``
   * - statistics events (``txq_st_valid``, ``txmm_st_valid``, ``txfr_st_valid``,
       ``rxm_st_valid``, ``rxm_mm_st_valid``, ``rxc_st_valid``; no ready)
     - TXQ_CORE, TXMM, TXFR, RXMAC, RXCLS_CORE to STATS
     - the enables of the five sources are follow terms of STATS (their events have no
       ready); rxmac and rxcls AND their valids with their ``pwr_run``, txfr needs none
       (statistics, RX MAC, RX classifier, TX framer pages)
     - ``a_st_txq``, ``a_st_txmm``, ``a_st_txfr``, ``a_st_rxm``, ``a_st_rxm_mm``,
       ``a_st_rxc``, ``f_stats``
   * - interrupt events (``txq_irq_ev``, ``txmm_irq_ev``, ``rxc_irq_ev``, ``stats_irq_ev``)
     - TXQ_CORE, TXMM, RXCLS_CORE, STATS to pwr (never gated)
     - ANDed with the unit's ``pwr_run`` (unit pages, run masks)
     - ``a_irq_txq``, ``a_irq_txmm``, ``a_irq_rxc``, ``a_irq_stats``
   * - cross-domain follow terms (``pwr_gate_en`` bit 0 to bit 1; ``rxcls_host_idle`` low to
       bit 6; ``rxcls_core_idle`` low to bit 7)
     - TXQ_HOST (clk_host) to TXQ_CORE; RXCLS_HOST busy to RXCLS_CORE; RXCLS_CORE busy to
       RXCLS_HOST (clk_host)
     - the source level through a two-flop synchronizer is a follow term of the destination
       gate, so its enable follows the source read 3 destination edges earlier; the two
       crossing terms (TXQ_HOST enable, RXCLS_CORE busy) are held 4 destination cycles after
       the synchronized level falls (power page, "Clock gating"); a source level counts when
       read at two consecutive destination edges, the hold is checked for 3 of its 4 cycles
     - ``f_txq_host_core``, ``f_rxcls_host_core`` (clk_core), ``f_rxcls_core_host``
       (clk_host)
   * - time-stamp unit statistics record (``tsu_st_valid``; no ready) into the statistics
       unit's tsu input register (``stats_tsu_ev_pending``)
     - tsu (never gated) to STATS
     - a record that comes while STATS is stopped waits in the register; with STATS running
       and the register empty it goes straight to the source FIFO; the register empties in a
       cycle with ``pwr_run_stats`` and fills only from a record; it is a wake term of STATS
       (statistics page, "tsu input register"; power page, wake table)
     - ``a_tsu_st_wait``, ``a_tsu_st_direct``, ``a_tsu_st_held``, ``a_tsu_st_taken``,
       ``a_tsu_st_source``, ``f_tsu_stats``

Interfaces with a gated end that have no transfer property, and why: levels, which are read
and never counted (``txq_q_nonempty``, ``txq_q_head_len``, ``txq_X_busy``, ``tsel_pmac_map``,
``tsel_hold_req``, ``txmm_preempt_active``, ``txmm_hold_active``, ``rxm_pause`` from the
ungated quanta timers, ``rxc_fc_xoff``, ``ra_rs_tx``, the PTP time bus, ``tsu_tx_egress_*``,
``tsu_rx_ts_*``, the global configuration, the quiesce stops and stopped levels);
``tsel_irq_ev`` (from the ungated part of the selector); the data of the crossings inside
txq (host FIFO, TXQ_HOST to TXQ_CORE) and rxcls (core-to-host FIFO, RXCLS_CORE to RXCLS_HOST),
whose FIFOs the common cell checkers check (their follow terms are in the table above). The
completion stream and the timestamp phase return have no gated end.

Runs of the transfer checker, on the tree of the last commit with the checker files added
(``VG_BUILD_DIR=<dir> bash dv/scripts/run_test.sh <test> <seed>``, then the built bench again
with the same seed and plusargs and ``+PWR_HS_SVA_STATS +verilator+error+limit+1000000``, so
that every property that fires is listed): no ``vg_pwr_hs_sva`` property fired in
``pwr_gate_random_25g`` (seeds 1, 2), ``pwr_gate_idle_25g`` (seeds 1, 2),
``pwr_quiesce_race_25g``, ``pwr_quiesce_deny_25g``, ``pwr_wake_rx_25g``, ``pwr_wake_rx_10g``,
``pwr_dft_25g``, ``sensor_pwr_gate_idle_10g``, ``loopback_25g``, ``loopback_10g``,
``preempt_mix_25g``, ``fc_loopback_pfc_25g``, ``tx_priority`` (TX-path bench) and
``rx_backpressure`` (RX-path test), seed 1 unless named, all of which pass, nor in the
known-issue tests ``pwr_quiesce_25g`` and ``sensor_pwr_quiesce_10g`` (seed 1), which fail on
their gating monitor as listed below. The top-level, preemption, flow-control, TX-path and
RX-path tests leave ``PWR_CG_EN`` at its reset value 0: no gate stops in them (0 cycles with
an end stopped), so the properties cannot fail there; only the power tests exercise them.
Transfers and stopped cycles in ``pwr_gate_random_25g`` seed 1 (the bench of ``make
test-pwr_gate_random_25g`` with ``+PWR_HS_SVA_STATS``): grants 234 (4,063 cycles with an end
stopped), read-context words 15,507 (6,025), mPacket words 15,507 (6,034),
TX timestamp pulses 92 (4,093), RX frame words 18,333 (8,935 ``ra_col_en`` cycles with RXMAC
stopped), RX frame words to rxcls 18,072 (8,945), statistics events 589 (12,577). In no power
test were there verify or respond events (no power test sets ``MERGE_EN``), MAC control
frame words (no power test runs the automatic flow control) or interrupt events of txq, txmm,
rxcls or stats: ``a_verify_rx``, ``a_respond_rx``, ``f_rxmac_txmm``, ``a_fc_word`` and the
four ``a_irq_*`` properties were never checked with a transfer or with the enable they need
(those runs were before the ``pwr_rev_*`` tests, which set ``MERGE_EN`` and automatic flow
control; ``f_rxmac_txmm`` has since been replaced by the ``a_mm_*`` properties, see below).

Found by these runs: in the first version of the checker the follow properties were written
on ``pwr_run`` and fired in ``pwr_dft_25g`` at the fall of ``dft_cg_test_en``, where every
gate stops together; a checker mistake (the follow terms of the power page are the gate
enables, and ``pwr_run`` is the enable ORed with ``dft_cg_test_en``). The follow properties
now use the enables (``pwr_gate_en``). No design defect was found. Found by reading: a rule of
the power page says TXMM is woken by the RXMAC enable "whether ``MERGE_EN`` is set or not",
while its wake table and the interfaces page (``txmm_merge_en``) open TXMM from RXMAC only while
``MERGE_EN`` is set; ``f_rxmac_txmm`` followed the wake table and the interfaces page. The
power page has since been amended: received frames open TXMM only through the merge-event
input register, and a closed framer's output carries remote-fault ordered sets in a link
fault. ``f_rxmac_txmm`` (TXMM enable after every RXMAC enable with ``MERGE_EN``) is removed,
the ``a_mm_*`` properties check the register, and ``a_xgmii_tx_idle`` allows the word the RS
state asks for; ``a_verify_rx`` and ``a_respond_rx`` need only the RX MAC running.

Deliberate test bugs (mutants) that show the properties can fire. Each was applied by hand to
a copy of the tree under the build folder, never to the product, and the named test was run
on the copy (seed 1 unless named) with the checker as it is now, except the two rows marked
"first version" (follow properties on ``pwr_run``, which equals the enable in these tests:
``dft_cg_test_en`` stays low in them). A property counts as shown when it fires; times are
the simulation time in picoseconds of its first failure.

.. list-table::
   :header-rows: 1
   :widths: 34 16 30 20

   * - deliberate test bug (file: old text, new text)
     - test
     - properties that fired (first time)
     - rest of the run
   * - ``rtl/pwr/vg_pwr_cgctl.v``: ``follow_w[VG_GATE_TXQ_CORE] = txqh_wake_w ||
       gate_en[VG_GATE_TSEL];``, ``follow_w[VG_GATE_TXQ_CORE] = txqh_wake_w;`` (TSEL enable
       no longer a follow term of TXQ_CORE)
     - ``pwr_gate_random_25g``
     - ``f_tsel_txq_core`` (6,506,540,000; 8,444 times; also in seeds 2 to 5)
     - the test's own checks pass: every grant still met a running TXQ_CORE
       (``a_exp_grant`` did not fire)
   * - ``vg_pwr_cgctl.v``: ``follow_w[VG_GATE_TSEL] = gate_en[VG_GATE_TXMM];``,
       ``follow_w[VG_GATE_TSEL] = 1'b0;`` (TXMM enable no longer a follow term of TSEL)
     - ``pwr_gate_random_25g``
     - ``f_txmm_tsel`` (2,164,780,000; 10,204 times; also in seeds 2 and 3)
     - the test's own checks pass; no word or done pulse met a stopped TSEL
   * - ``vg_pwr_cgctl.v``: ``follow_w[VG_GATE_TXFR] = gate_en[VG_GATE_TXMM];``,
       ``follow_w[VG_GATE_TXFR] = 1'b0;`` (TXMM enable no longer a follow term of TXFR)
     - ``pwr_gate_random_25g``
     - first version: ``f_txmm_txfr`` (2,164,780,000); no transfer property: the merge's
       masks hold its mPacket words back from the stopped framer
     - TXFR never reopens: test fails (traffic not drained, gating monitor)
   * - ``vg_pwr_cgctl.v``: ``follow_w[VG_GATE_RXCLS_CORE] = gate_en[VG_GATE_RXMAC] ||
       rxch_busy_w;``, ``follow_w[VG_GATE_RXCLS_CORE] = rxch_busy_w;`` (RXMAC enable no
       longer a follow term of RXCLS_CORE)
     - ``pwr_gate_random_25g``
     - first version: ``f_rxmac_rxcls_core`` (2,164,780,000), ``a_rxm_word``
       (2,768,940,000; RX MAC words into a stopped classifier)
     - test fails (host RX scoreboard: frames lost and out of order)
   * - ``vg_pwr_cgctl.v``: the STATS follow term ``gate_en[VG_GATE_TXQ_CORE] ||
       gate_en[VG_GATE_TXMM] || gate_en[VG_GATE_TXFR] || gate_en[VG_GATE_RXMAC] || ...``
       without ``gate_en[VG_GATE_TXFR] ||`` (TXFR enable no longer a follow term of STATS)
     - ``pwr_gate_random_25g`` (seeds 1 to 4)
     - none: the mutant survives
     - the test passes; in these runs STATS was open whenever TXFR was, for its own or
       another source's terms
   * - ``vg_pwr_cgctl.v``: the STATS follow term without its last source:
       ``gate_en[VG_GATE_RXCLS_CORE];``, ``1'b0;`` (RXCLS_CORE enable no longer a follow term
       of STATS)
     - ``pwr_gate_random_25g`` (seeds 1 to 3)
     - ``f_stats`` (11,237,420,000; 1,095 times; seed 3 also, seed 2 none)
     - the test's own checks pass; no classifier record met a stopped STATS (``a_st_rxc``
       did not fire)
   * - ``vg_pwr_cgctl.v``: ``wake_w[VG_GATE_RXMAC] = ra_rx_sof_wake || rxw_q ||
       rb_wake[VG_GATE_RXMAC];``, ``wake_w[VG_GATE_RXMAC] = rb_wake[VG_GATE_RXMAC];`` (no RX
       start-of-frame wake and no wake hold: a wake term, not a follow term)
     - ``pwr_wake_rx_25g``
     - ``a_ra_frame_word`` (13,802,540,000; every one of the 7,407 frame words)
     - test fails (no frame reaches the host)
   * - ``rtl/txmm/vg_txmm.v``: ``assign txmm_exp_ready = !full[L_EXP] && pwr_run_txmm;``,
       ``assign txmm_exp_ready = !full[L_EXP];`` (run mask removed)
     - ``pwr_gate_random_25g``
     - ``a_exp_word`` (2,305,580,000: word taken with TXQ_CORE 1, TXMM 0, TSEL 1; 8
       times), then ``vg_if_mmctl_sva`` ``a_exp_done_pending``
     - test fails (line scoreboard: frames out of order, traffic not drained)
   * - ``rtl/txfr/vg_txfr.v``, idle rule (a fault of another kind, to reach the framer's
       properties): ``out_idle && hold_idle && fc_quiet && !sw_send && ...``, ``hold_idle &&
       fc_quiet && !sw_send && ...`` (output register no longer looked at)
     - ``pwr_gate_random_25g`` (seeds 1 to 3)
     - none: the mutant survives
     - the test passes; not analysed further
   * - ``vg_txfr.v``, idle rule: ``!txfr_st_valid && !ts_req_w && !ts_end_w;``, ``1'b1;``
       (event and timestamp pulses no longer looked at)
     - ``pwr_gate_random_25g`` (seeds 1 to 3)
     - none: the mutant survives
     - the test passes; not analysed further
   * - ``rtl/pwr/vg_pwr_cgctl.v``: ``mm_ev_q <= mm_in_w | (mm_ev_q &
       {2{!gate_run[VG_GATE_TXMM]}});``, ``mm_ev_q <= mm_in_w;`` (merge-event register no
       longer held until TXMM runs)
     - ``pwr_rev_merge_rx_25g``
     - ``a_mm_verify_held`` (25,954,860,000)
     - the run stops on the property
   * - ``rtl/txfr/vg_txfr_fault.v``: ``wire sel_rf = word_rf_q && xg_idle_q;``, ``wire sel_rf =
       1'b0;`` (no remote-fault ordered sets)
     - ``pwr_rev_fault_25g``
     - ``vg_if_xgmii_tx_sva`` ``a_fault_send_rf`` (265,260,000; 4,648 times), then, with
       ``+verilator+error+limit+1000000``, ``a_xgmii_tx_idle`` (6,096,940,000; 4,329 times:
       idle words from the closed framer while the RS state is send remote fault)
     - the run stops on the first property

   * - ``rtl/pwr/vg_pwr_cgctl.v``, four faults in one copy: ``follow_w[VG_GATE_TXQ_CORE] =
       txqh_wake_w || gate_en[VG_GATE_TSEL];``, ``... = gate_en[VG_GATE_TSEL];`` (TXQ_HOST no
       longer a follow term of TXQ_CORE); ``... = gate_en[VG_GATE_RXMAC] || rxch_busy_w ||
       resume_w;``, ``... = gate_en[VG_GATE_RXMAC] || resume_w;`` (RXCLS_HOST busy no longer a
       follow term of RXCLS_CORE); ``follow_w[VG_GATE_RXCLS_HOST] = rxcc_wake_w;``, ``... =
       1'b0;``; ``wake_w[VG_GATE_STATS] = stats_ev_pending || rb_wake[VG_GATE_STATS];``,
       ``... = rb_wake[VG_GATE_STATS];`` (no tsu input register wake)
     - ``pwr_gate_random_25g``, with ``+verilator+error+limit+1000000``
     - ``f_rxcls_core_host`` (2,787,100,000), ``f_txq_host_core`` (6,547,500,000), then both
       on most cycles up to the error limit; ``f_rxcls_host_core`` and the ``a_tsu_st_*`` /
       ``f_tsu_stats`` properties did not fire (no tsu record in this test)
     - the run stops at the error limit
   * - ``vg_pwr_cgctl.v``, in the ``g_core`` branch of the gate registers: ``.idle
       (unit_idle[g]),``, ``.idle (1'b1),`` (every core-domain gate closes after its hold
       whatever its unit does), with the run masks removed in one copy from ``tsel_X_grant``
       (``vg_tsel.v``), ``txmm_X_ready``, ``txmm_fc_ready``, ``txmm_valid``, ``txmm_irq_ev``
       (``vg_txmm.v``), ``txq_irq_ev`` (``vg_txq_ctl.v``), ``txfr_fc_valid``, ``txfr_ts_req``,
       ``txfr_ts_end`` (``vg_txfr.v``), ``rxm_ts_take``, ``rxm_verify_rx``, ``rxm_respond_rx``,
       ``rxm_st_valid``, ``rxm_mm_st_valid`` (``vg_rxmac.v``), ``rxc_irq_ev[0]``,
       ``rxc_st_valid`` (``vg_rxcls.v``), ``stats_irq_ev`` (``vg_stats.v``): each ``x &&
       pwr_run_<u>``, ``x``
     - ``pwr_gate_random_25g`` seeds 1 and 2 (stopped by hand after 5 and 2 minutes), with
       ``+verilator+error+limit+1000000``
     - ``a_exp_word`` (2,305,580,000; seed 2 2,000,940,000), ``a_st_rxc`` (2,807,340,000, 25
       times), ``a_ra_frame_word`` (3,393,580,000), ``a_rxm_word`` (3,790,380,000); none of the
       other transfer properties
     - the gates reopen by their wake terms while their units work, so few pulses met a
       stopped end

   * - ``vg_pwr_cgctl.v``: ``follow_w[VG_GATE_RXCLS_CORE] = gate_en[VG_GATE_RXMAC] ||
       rxch_busy_w || resume_w;``, ``... = gate_en[VG_GATE_RXMAC] || resume_w;`` (RXCLS_HOST
       busy no longer a follow term of RXCLS_CORE), alone
     - ``pwr_gate_random_25g`` seeds 1 and 2, with ``+verilator+error+limit+1000000``
     - ``f_rxcls_host_core`` (4,504,620,000, 83 times; seed 2 12,161,580,000, 36 times)
     - the test's own checks pass

   * - ``vg_pwr_cgctl.v``, two faults in one copy: ``assign mm_in_w = {rxm_respond_rx,
       rxm_verify_rx} & {2{txmm_merge_en}};``, ``assign mm_in_w = {1'b0, rxm_verify_rx} &
       {2{txmm_merge_en}};`` (respond events never enter the register); ``mm_ev_q <= mm_in_w |
       (mm_ev_q & {2{!gate_run[VG_GATE_TXMM]}});``, ``mm_ev_q <= mm_in_w | (mm_ev_q &
       {!gate_run[VG_GATE_TXMM], 1'b1});`` (the verify bit never cleared)
     - ``pwr_rev_merge_rx_25g`` seeds 1 and 2, with ``+verilator+error+limit+1000000``
     - ``a_mm_respond_capture`` (17,990,700,000; seed 2 16,265,260,000), ``a_mm_respond_bound``
       (18,000,940,000; 16,275,500,000), ``a_mm_verify_once`` and ``a_mm_verify_source``
       (53,280,300,000; 51,836,460,000)
     - test fails (its gating monitor: TXQ_CORE kept running by the stuck verify event)

The last two rows were run (seed 1) on a copy of the working tree on commit ``ba516f5`` with the
merge-event register and the framer's fault stage as changes not yet committed (committed since
in ``c78e719`` and ``ad12af5``; the mutants were not run again on those commits), and the
checker as it is now; the rows above them predate that amendment of the power page. Shown to
fire: ``f_tsel_txq_core``, ``f_txmm_tsel``, ``f_txmm_txfr``, ``f_rxmac_rxcls_core``,
``f_stats``, ``a_exp_word``, ``a_rxm_word``, ``a_ra_frame_word``, ``a_mm_verify_held``,
``a_xgmii_tx_idle``. Not shown to fire by a mutant: ``a_pre_grant``, ``a_pre_word``,
``a_pre_drop``, ``a_pre_done``, ``a_verify_rx``, ``a_respond_rx`` and the other ``a_mm_*``
properties (no other mutant of the merge path was run; of the power tests only
``pwr_rev_hold_25g``, ``pwr_rev_merge_rx_25g`` and ``pwr_mix_25g`` set ``MERGE_EN``, and
``pwr_rev_merge_rx_25g`` seed 1 has 2 verify or respond events); ``a_fc_word`` and the four
``a_irq_*`` properties (no power test has a MAC control frame or one of those interrupt events;
a mutant of ``txmm_fc_ready``'s mask was planned and not run for that reason); ``a_exp_grant``,
``a_exp_drop``, ``a_exp_done``, ``a_mpkt_word``, ``a_tx_ts_req``, ``a_tx_ts_end``,
``a_rx_ts_take`` and the six ``a_st_*`` properties (the follow-term mutants above left every
such pulse and word inside a running cycle of both ends, the two idle-rule faults of the framer
survived, and no mutant of their masks was run). A run mask on a one-cycle pulse or a valid that
the unit's idle rule makes redundant (the unit never stops with that output high; the unit pages
give that argument with each such mask) cannot be shown missing by these properties; no such
mask fault was run, and none is claimed equivalent.

The last rows (the four cgctl faults and the closing gates with the run masks removed, and the
merge-event and RXCLS_HOST rows below, if present) were run on copies of the tree of this
branch under ``build/``, never on the product, with the checker as it is now. Shown to fire
there: ``f_txq_host_core``, ``f_rxcls_core_host``, ``f_rxcls_host_core``, ``a_exp_word``,
``a_st_rxc``, ``a_ra_frame_word``, ``a_rxm_word``, ``a_mm_respond_capture``,
``a_mm_respond_bound``, ``a_mm_verify_once``, ``a_mm_verify_source``. ``pwr_rev_mm_rst_25g``
reached two datapath soft resets that began or ended with a verify event in the merge-event
register, and no ``a_mm_*`` property fired there (the soft-reset case of ``a_mm_*_source``
that reasoning had raised). Still not shown to fire by a planted fault nor checked
with the event they need in a test: ``a_tsu_st_*`` and ``f_tsu_stats`` (no test drops a
timestamp completion while the statistics gate is closed), and the properties listed in the
paragraph above except those named here.

Not checked by the wake tests: the wake with ``PWR_CG_HOLD`` other than 16 and in DRAIN or
QUIESCED (the start-of-frame hold covers them by the power page's argument); a synchronizer
flop resolving late (one more core cycle in the pulse crossing, silicon only); a start while
the previous pulse is still crossing (illegal stream); the FIFO level at each start (the
clock offsets are applied, the level is not read); accesses to read-to-clear or side-effect
registers (``GCL_LATE``, ``TXFR_FC_SEND``) across a close; RXCLS_HOST's close aimed by host
RX ready; the sensor port in the loss test. In the loss test back-to-back APB accesses never
reach the TSEL and TXFR gates before they close (those windows have no "held open" case).

Not checked by ``pwr_rev_gcl_wr_25g``: list reads of the operational bank, list writes while
a config change is pending (PSLVERR), a list access in QUIESCED, and a list write in the two
cycles of a schedule switch (the schedule is not running in the test). The merge-event
properties are checked only in the runs that set ``MERGE_EN`` (``pwr_rev_hold_25g``,
``pwr_rev_merge_rx_25g``), and no mutant of the merge-event register was run.

Not checked by these tests: quiesce while ``dft_cg_test_en`` is high (the power page does not
say whether a forced-open gate counts as closed for accept); the jabber length itself in a
drain (the BOUND receive is an oversize frame below ``JABBER_LEN``); wake terms that no
external stimulus can isolate (``tsel_tx_wake`` on a gate state change of the gate control
list, the TXFR refresh wake, ``rxm_verify_rx``) other than through the traffic; each internal
ready and valid mask on its own (``vg_pwr_hs_sva`` checks the transfers and pulses, so a mask
that the unit's idle rule makes redundant, because the unit never stops with that output high,
is not seen missing); the sensor port in the deny and race tests; a reset during a quiesce.

Found by these tests and fixed in the design: STATS stopped 77 to 80 core cycles after idle (the
wake terms chained four holds; enable terms of other gates now hold a gate open without
restarting its hold: 29 cycles); TXMM was held open by RXMAC with ``MERGE_EN`` 0 (now only while
``txmm_merge_en``); frames held in the RX buffer under the quiesce stop were not delivered after
the request fell until the next wake (the fall of the stop now wakes RXCLS_CORE and TSEL); a
ready-to-send class held TSEL open while the sequencer stopped new frames. The selector checker
``vg_tsel_sva`` now models ``pwr_q_stop_tx``. The former known issues of ``pwr_quiesce_25g``
(gates open through idle gaps after a quiesce round) and ``sensor_pwr_quiesce_10g`` (RXCLS_HOST
93 to 95 core cycles after idle) were in the gating monitor, which did not count the fall of the
quiesce request (the release of the stops, after which the units reopen for the frames the stops
held) nor a received frame still in the RX path as activity; it now counts both, as the power
page's idle moment names them. The ``pwr_rev_*`` tests stopped first on three checks that
encoded the power page before its amendment: ``f_rxmac_txmm`` and ``a_xgmii_tx_idle`` of the
transfer checker (replaced as above), the FC_ACTIVE case of ``pwr_quiesce_deny_25g`` (it now
sets ``AUTO_EN``), and the expectation of an accept in ``pwr_rev_fc_25g`` with a held host RX
frame already presented (now deny with BOUND). ``vg_pwr_model::closable`` no longer holds
RXCLS_CORE open for a disabled RXCLS_HOST (or the other way round): the two follow each other's
idle flag only.

Found by ``pwr_rev_gcl_wr_25g``: on a copy of the working tree on commit ``ba516f5`` with the
selector's idle term for a posted list access removed (``rtl/tsel/vg_tsel.v``: ``... &&
!rb_req_tsel && !regs_busy && !sw_req;``, ``... && !rb_req_tsel && !sw_req;``, the state before
the fix of a list write done twice with hold 0), seed 1 fails with every one of its 22 list
writes done twice (16 at hold 0, 6 in DRAIN), while every entry still reads back as written; on
the tree it passes. Found by its first version (checker, not design): the deny of a quiesce
releases the stops while the request is still high, and the resume term then reopens RXCLS_CORE
for a few cycles; the power page's idle moment names the release of the stops as the request
falling, and the gating monitor counts only that, so a gap that spans a deny is judged as if
RXCLS_CORE had stayed open (the test leaves RXCLS_CORE out of the monitor in that phase and
measures the drain itself). The page should name the deny as a release of the stops too, and the
monitor count it.

BASE-R FEC
----------

Tests of the BASE-R FEC sublayer (IEEE Std 802.3 Clause 74 "Forward Error Correction (FEC)
sublayer for BASE-R PHYs") of the BASE-R FEC unit page, the pcs_tx and pcs_rx windows of the
register map and the PCS pages. Expected values come from the FEC reference model
(``dv/model/vg_fec_code.svh``, ``vg_fec_enc.svh``, ``vg_fec_dec.svh``; package
``vg_fec_model_pkg`` for the unit benches, included in ``vg_dv_pkg`` for the top level), written
one bit at a time from the clause: transcoding, parity by bit-serial division by g(x), PN-2112
scrambling, syndrome, burst search by a plain loop over start positions (no matrix, no table),
error indication, counters, and a streaming decoder with block synchronization. The model is
itself checked against an independent Python encoder (``dv/scripts/gen_fec_vectors.py``, integer
polynomial reduction, list recurrence for PN-2112; its output ``dv/tests/cases/fec_vectors.hex``
is committed with it). At the top level the SerDes model encodes the partner's stream with the
model's encoder, the TX line monitor decodes the design's TX stream with the model's decoder
(fast hunting), and ``rx_fec``, a model decoder on the exact words the design receives, gives
the expected corrected and uncorrectable counts.

Constants and their status (as in the BASE-R FEC unit page): g(x), the (2112, 2080) block
layout, the parity order and PN-2112 with its seed and restart are confirmed against public
descriptions and the Python encoder agrees with the model, but neither was checked against the
Annex 74A example tables (not available here: not confirmed against the standard). The
transcode bit T = SH.1 XOR D8 follows the public descriptions of the clause's transcoding figure;
one vendor overview gives T = SH.1 only (a discrepancy, not used). Not confirmed: the lock
values n = 4 and m = 8 (register reset values), the error indication blocks (1st, 9th, 17th,
25th and 32nd 66-bit block) and header 11, the counter rule. The bypass rule (a block with a
burst found passes uncorrected and is counted as corrected) is the specification's; it was not
checked against the standard. The model decides whether a burst of 12 or more bits is detected
or miscorrected, and the design must do the same.

.. list-table::
   :header-rows: 1
   :widths: 13 17 42 28

   * - feature
     - test (make target)
     - checks
     - METRIC lines (target)
   * - reference model
     - ``fec_model`` (``make test-fec_model``), seeds 1, 2
     - No design. The model's encoder gives the words of the Python encoder for 8 FEC blocks
       (all-zero, all-one and random blocks) and decodes them with syndrome zero; 200 random
       FEC blocks divide by g(x), one flipped bit anywhere gives a nonzero syndrome,
       transcoding is undone for both sync headers; every burst length 1..11 at every start
       position 0..2112-L is corrected and found where it was put (23177 bursts); 2000 bursts
       of 12..32 bits are never seen as good; streaming encoder into decoder at 17 bit offsets
       (fast hunting) and 5 offsets one candidate per block (steps N + 1 and 2561): lock within
       the bound, blocks out equal to blocks in; error indication on and off, bypass, counters
       held at all ones, loss after M_BAD uncorrectable blocks and re-lock.
     - ``fec_model_vector_blocks``, ``fec_model_bursts_corrected``,
       ``fec_model_long_bursts_detected``, ``fec_model_long_bursts_miscorrected``. No target.
   * - FEC encoder
     - ``fec_enc`` (``make test-fec_enc``), seeds 1, 2
     - ``vg_fec_enc`` alone: in every slot 0..32 of 300 FEC blocks ``out_word`` equals word k of
       the model's FEC block of the same 32 blocks (every block position, parity and PN-2112
       included); random, all-zero and all-one payloads, both sync headers; FEC off (``en``
       low) between FEC blocks 10 times; a datapath reset between two FEC blocks.
     - ``fec_enc_words_checked``, ``fec_enc_fec_blocks_checked``. No target.
   * - FEC decoder
     - ``fec_dec`` (``make test-fec_dec``), seeds 1, 2
     - ``vg_fec_dec`` alone against a model decoder on the same PMA words: every FEC block put
       out while locked (and the one whose result took the lock away) is found among the
       model's and equal in all 32 blocks, none skipped; ``ev_corr``, ``ev_uncorr`` equal the
       model's outcomes; bursts of every length 1..11 (30 FEC blocks each at random bits, the
       first and last bits of the FEC block, 4 across two FEC blocks), 60 bursts of 12..40 bits
       and 10 double bursts (detected or miscorrected as the model says), error indication off,
       bypass, M_BAD - 1 uncorrectable blocks keep the lock and M_BAD lose it (exactly one
       ``ev_lock_loss``), 3 slips of the line by random bit counts (loss and re-lock), lock
       from 8 sampled offsets (0, 1, 2111 and random) after FEC off, with N_GOOD/M_BAD 4/8 and
       2/3 (loss after exactly three). Lock within 2112 tests of 40 words plus N_GOOD + 2 FEC
       blocks and 100 cycles of the start of hunting (the specification's bound). Bound
       checkers ``vg_fec_dec_sva`` and ``vg_fec_dec_trap_sva``.
     - ``fec_dec_max_lock_cycles`` (bound 84778 cycles), ``fec_dec_corrected_blocks``,
       ``fec_dec_uncorrectable_blocks``.
   * - agents with FEC
     - ``dv_agents_selftest`` (``make test-dv_agents_selftest``), seeds 1..3
     - No design: partner with the model's FEC encoder into the line monitor with the model's
       decoder, frames intact; a burst of 1..11 bits in each of 12 FEC blocks corrected and
       counted alike by the line monitor's decoder and the SerDes model's ``rx_fec``; a double
       burst counted alike; loopback source with FEC.
     - ``agents_fec_corrected`` (12).
   * - FEC loopback with corrected errors, latency
     - ``fec_loopback_25g``, ``fec_loopback_10g`` (gateway), ``sensor_fec_loopback_10g``;
       seeds 1, 2
     - FEC on in both directions; random frames of every class, no host back-pressure, a burst
       of 1..11 bits at random every 2123..5112 bits: every frame on the line and at the host
       (no skip), statistics as in the loopback tests, ``PRX_FEC_CORRECTED`` equal to the
       model's count, ``PRX_FEC_UNCORRECTED`` and ``PRX_FEC_LOCK_LOSSES`` zero, every FEC
       block of the TX line with syndrome zero. Latency: 16 single 256-octet frames with FEC
       off and again with FEC on (means, core cycles): TX from the first host beat to the PMA
       word holding the first bit of the /S/ block, RX from the arrival of that bit at the PMA
       RX interface to the first host RX beat.
     - ``fec_tx_added_latency_cycles`` (at most 4 core cycles beyond the FEC framing),
       ``fec_rx_added_latency_cycles`` (at most two FEC block times plus 16 core cycles: 80.0
       at 25G, 176.0 at 10G), ``fec_link_up_us``, ``fec_corrected_blocks_loopback`` equal to
       ``fec_model_corrected_blocks_loopback``, ``fec_bursts_injected``.
   * - FEC line rate
     - ``fec_linerate_25g``, seed 1
     - Back-to-back frames of 64..9216 octets with FEC on and the same bursts: the checks and
       figures of ``loopback_linerate`` (average IPG at the minimum, gaps, no RX loss) and the
       counts above.
     - ``tx_line_utilization`` and ``tx_line_avg_ipg`` (full line rate, minimum average IPG),
       ``fec_corrected_blocks_loopback``.
   * - uncorrectable FEC blocks
     - ``fec_uncorr_25g`` (seeds 1, 2), ``sensor_fec_uncorr_10g`` (seed 1)
     - 8 uncorrectable FEC blocks (two 4-bit bursts in one FEC block, drawn until the model
       finds them uncorrectable), 45 us apart, each 300 core cycles after 5 frames were queued,
       with ``ERR_IND_EN`` set and 8 with it clear: the frames the model's decoded stream makes bad are the frames missing at the
       host (the frames sent less the good frames of that stream), all others arrive intact
       (the design's drop counters for these frames are not checked); ``PRX_FEC_UNCORRECTED``, ``PRX_FEC_CORRECTED`` equal the
       model's counts; ``PRX_INVALID_SH`` equals the invalid headers of the model's decoded
       stream (5 per uncorrectable FEC block with indication, none without); 6 uncorrectable
       FEC blocks within 12 FEC blocks raise hi_ber once (``PRX_HI_BER_EVENTS`` 1) without FEC
       lock loss, and the link returns.
     - ``fec_frames_bad_ind_on``, ``fec_frames_bad_ind_off``, ``fec_*_blocks_ind_on``,
       ``_ind_off``, ``_hi_ber``. No target.
   * - FEC lock loss and recovery
     - ``fec_lock_25g`` (seeds 1, 2), ``sensor_fec_lock_10g`` (seed 1)
     - Under traffic the receive stream slips (new SerDes bit offset): ``PRX_FEC_LOCK_LOSSES``
       1 and ``IRQ_CAUSE.FEC_LOCK_LOSS`` set within 10 us, the link returns with FEC lock, and
       30 frames sent after the recovery all arrive (frames around the slip are not checked).
     - ``fec_link_up_us``. No target.
   * - FEC lock with ``N_GOOD`` 1
     - ``fec_lock_ngood1_25g`` (gateway at 25G, 12 slips), ``sensor_fec_lock_ngood1_10g``
       (sensor port at 10G, 6 slips); seed 1
     - ``PRX_FEC_LOCK`` 0x0801 written with FEC on under ``MAC_CTRL.SOFT_RST``; the FEC lock
       from the power-on boundary and after each slip of the receive stream (new SerDes bit
       offset): FEC block lock, the link up, 30 frames intact through the loopback; the FEC
       decoder's bound checker (``vg_fec_dec_sva``) requires every block handed to the PCS in
       lock to follow the block before it in FEC block order.
     - ``fec_ngood1_locks``. No target.
   * - reset under traffic with FEC
     - ``fec_reset_25g``, seeds 1, 2
     - ``MAC_CTRL.SOFT_RST`` under traffic and bursts: ``PRX_FEC_CORRECTED`` nonzero before and
       zero in the reset, the link returns with FEC lock, 30 frames after it all arrive.
     - none
   * - timestamps with FEC
     - ``fec_ptp_ts_25g`` (gateway), ``sensor_fec_ptp_ts_10g``; seed 1
     - The checks of ``ptp_ts_25g`` with FEC on, PMA clocks 100 ppm off the core clock: the
       block time at the PMA interface is that of its transcode bit (k UI into word k of its
       FEC block); three pairs of SerDes bit offsets o and o + 32 with 80 frames each; every
       TX timestamp and RX timestamp within one core cycle of the model, all 32 TX block
       positions and all 64 RX word phases taken.
     - ``ts_tx_err_max_cycles``, ``ts_rx_err_max_cycles`` (at most 1 core cycle).

Bound checkers: ``dv/sva/fec/vg_fec_dec_sva.sv`` (bound to every ``vg_fec_dec`` in its file:
known outputs; while locked, block index k + 1 after k and one empty cycle after index 31;
nothing out and no event with FEC off; ``ev_corr`` and ``ev_uncorr`` exclusive, at most one per
32 cycles, only while locked; ``ev_lock_loss`` exactly at a fall of ``fec_lock``), compiled in
``fec_dec`` and every top-level build (``VG_TOP_TB_FILES``), as is ``vg_fec_dec_trap_sva``
(``fec_bind.sv``; one window hit per cycle and per FEC block, written with the design). The
pcs_rx interface checker ``vg_if_prx_sva`` allows the FEC arrival code (0..126) in
``prx_sof_phase`` while ``prx_fec_en`` is set; its cadence property ``a_no_double_gap``
(never two cycles without ``prx_valid``, the interface page's "32 of 33 cycles, as before") is
unchanged.

Register map: ``apb_regs`` and ``sensor_apb_regs`` check the FEC registers from the register
model (``PTX_CTRL`` [1], ``PRX_FEC_CTRL``, ``PRX_FEC_LOCK`` with its zero-field PSLVERR rule,
``PRX_FEC_ABILITY`` 0x3, ``PRX_FEC_STATUS``, the three counters, causes 21 and 22 in
``IRQ_CAUSE`` and ``IRQ_MASK``); the quasi-static ones are written with ``MAC_CTRL.SOFT_RST``
set and restored before its release.

FEC off: with the line models' FEC off nothing new draws a random number or makes an object;
``loopback_25g`` and ``sensor_loopback_10g`` (seeds 1, 2) gave logs identical, line for line
apart from run times, to the tree before the FEC models.

The first check of these tests shown to fire on the FEC design itself: with the decoder of
commit ``45a2106``, pcs_rx left two cycles in a row without ``prx_valid`` while not block locked
(a slip from bit offset 63 while the FEC decoder hunted), and ``vg_if_prx_sva.a_no_double_gap``
(the interface page's "32 of 33 cycles, as before") fired at the FEC bring-up of all eleven
top-level tests (for example at 7,286,573,000 ps in ``fec_loopback_25g``). The decoder's
alignment was changed in commit ``5772559``; on the merged tree all eleven pass. Before that, a
diagnosis copy of the tree (under the build folder, that one property limited to block lock)
ran the other checks; two of the mutant rows below were run on that copy, as they say.
Measured figures are in README.md.

Deliberate test bugs (mutants) that show the new checks fire. Each was applied to a copy of the
tree under the build folder, never to the product, and the named test was run on the copy.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - deliberate test bug (file: old text, new text)
     - test
     - what fired
   * - ``rtl/fec/vg_fec_dec_out.v``: ``(pend_corr_q && !bypass_corr)``,
       ``(pend_corr_q && bypass_corr)`` (correction only with bypass)
     - ``fec_dec`` seeds 1, 2
     - phase bursts: corrected FEC blocks differ from the model's (first at FEC block 670, a
       one-bit burst left in block 0); test fails
   * - ``rtl/include/vg_fec_impl.vh``: ``VG_FEC_ERRIND_MASK = 32'h8101_0101``,
       ``32'h8101_0102`` (indication on block 1 instead of block 0)
     - ``fec_dec`` seeds 1, 2
     - phase long: block 0 of the first uncorrectable FEC block keeps its header, the model's
       has 11; test fails
   * - ``rtl/fec/vg_fec_dec_lock.v``: ``bad_inc >= lock_m``, ``bad_inc > lock_m`` (lock lost
       one block late)
     - ``fec_dec`` seeds 1, 2
     - phase loss: "0 lock losses after M_BAD", and FEC blocks put out in lock that the model
       (which lost lock) never decoded; test fails
   * - ``rtl/include/vg_fec_impl.vh``: ``VG_FEC_PN_SEED = 58'h2AA_AAAA_AAAA_AAAA``,
       ``58'h2AA_AAAA_AAAA_AAAB`` (PN-2112 seed)
     - ``fec_enc`` seeds 1, 2
     - word 0 of the first FEC block differs from the model's; test fails
   * - ``rtl/fec/vg_fec_dec_out.v``: ``blk_now = v1_q && (idx1_q != 6'd0);``,
       ``blk_now = v1_q;`` (a block also in the cycle of word 0)
     - ``fec_dec`` seeds 1, 2
     - ``vg_fec_dec_sva.a_gap`` (52,871,908,000 ps in seed 1); run stops
   * - ``dv/model/vg_fec_code.svh`` (the model, a copy): ``G_LOW = 32'h00a0_0805``,
       ``32'h00a0_0807`` (a wrong generator term x^1)
     - ``fec_model`` seeds 1, 2
     - phase vectors: word 32 (parity) of FEC block 1 differs from the Python encoder's, the
       Python words decode with a nonzero syndrome; test fails
   * - ``rtl/fec/vg_fec_dec_lock.v``: ``assign ev_loss   = ev_loss_q;``,
       ``assign ev_loss   = 1'b0;`` (no lock-loss event)
     - ``fec_dec`` seeds 1, 2
     - ``vg_fec_dec_sva.a_loss_ev`` (133,232,937,000 ps in seed 1); run stops
   * - ``vg_fec_dec_lock.v``: ``assign ev_corr   = ev_corr_q;``,
       ``assign ev_corr   = ev_corr_q || ev_uncorr_q;`` (an uncorrectable block also counted
       corrected)
     - ``fec_dec`` seeds 1, 2
     - ``vg_fec_dec_sva.a_ev_excl`` (110,866,297,000 ps in seed 1); run stops
   * - ``rtl/pcs_rx/vg_pcs_rx.v``: ``.ev       (fec_ev),``,
       ``.ev       ({fec_ev[VG_FEC_EV_N-1:1], 1'b0}),`` (corrected events not counted), in the
       diagnosis copy described above
     - ``sensor_fec_loopback_10g`` seeds 1, 2
     - "PRX_FEC_CORRECTED 0, model 302" (seed 1), "0, model 255" (seed 2); test fails
   * - ``rtl/include/vg_tsu_impl.vh``: ``VG_TSU_RX_PMA_EDGES_FEC = 72;``,
       ``VG_TSU_RX_PMA_EDGES_FEC = 74;`` (RX timestamp two PMA edges off with FEC), in the
       diagnosis copy
     - ``sensor_fec_ptp_ts_10g`` seed 1
     - RX timestamps -5.1 to -5.4 core cycles off the model (``ts_chk``); test fails
   * - ``vg_fec_dec_lock.v``: ``ev_corr_q   <= res_ev && res_corr;``,
       ``ev_corr_q   <= (res_ev && res_corr) || ev_corr_q;`` (corrected event stuck high)
     - ``fec_dec`` seed 1
     - ``vg_fec_dec_sva.a_ev_rate`` (55,327,025,000 ps); run stops

Assertions
----------

The bound checkers in ``dv/sva`` fire through ``$error`` and so fail the run. Which checkers a
test compiles follows from its file list:

* Common cell tests (``dv/tests/common/*.mk``): ``vg_async_fifo_sva``, ``vg_sync_fifo_sva``,
  ``vg_skid_buf_sva``, ``vg_cdc_handshake_sva``, ``vg_cdc_pulse_sva``, bound to every instance
  of their cell by ``common_bind.sv``.
* PCS and rate-adapter unit tests (``dv/tests/pcs/pcs_common.mk``): the common cell checkers
  and ``dv/sva/pcs/vg_pcs_rb_sva.sv`` (register window, instantiated by the unit checkers),
  plus ``vg_pcs_tx_sva`` in ``pcs_codec``, ``pcs_linerate_25g`` and ``pcs_tx_line``;
  ``vg_pcs_rx_sva`` in ``pcs_codec``, ``pcs_linerate_25g``, ``pcs_rx_ber``, ``pcs_rx_decode``,
  ``pcs_rx_invalid`` and ``pcs_rx_lock``; ``vg_rxra_sva`` in ``rxra_ppm``, ``rxra_link`` and
  ``rxra_link_long_loss``. These three unit checkers are not in any top-level build.
* Top-level, TX-path and RX-path tests (``VG_TOP_TB_FILES`` in
  ``dv/tests/top/top_common.mk``; the TX-path and RX-path fragments take the same list): the
  common cell checkers, ``vg_rxcls_sva`` (``rxcls_bind.sv``), ``vg_tsel_sva``
  (``tsel_bind.sv``: transmission selector eligibility, map split, grant mask and grant
  decision; event counts printed with ``+TSEL_SVA_STATS``), the selector's FIFO, queue, credit
  and one-hot checkers bound by the same file (``vg_tsel_ctxq_sva``: each in-flight class FIFO
  against a reference FIFO, no push when full, no pop when empty, level within the depth, full
  and any flags, presence and backlog in order; ``vg_tsel_exec_sva``: entry prefetch queue and
  the entries of the reads in flight (two per read) within eight places, the queue filled from
  its head, every executed entry fetched before and in fetch order; ``vg_tsel_cbs_sva``: credit within loCredit..hiCredit,
  frozen while the gate is closed, rising only while the class waits or the credit is
  negative, falling only with a word taken, zero when the queue empties with positive credit,
  ``tsel_credit_ok``; ``vg_tsel_grant_sva``: one-hot encoders and their indexes, disjoint
  encoders, no class granted to both contexts, one-cycle grants, class held between grants).
  Planted faults in a copy of the RTL (deliberate test bugs, never in the tree) made every
  FIFO, prefetch-queue and express-side one-hot property fire in ``loopback_25g`` or
  ``gcl_sched_25g``, and the shaper's frozen, rise and fall properties in ``cbs_25g``; not
  shown to fire: the shaper's range and zero-on-empty properties (their faults, no clamp at
  hiCredit and positive credit kept on an empty queue, left ``cbs_25g`` seed 1 passing: no
  test drives those states), ``credit_ok`` and positive-fall, and the preemptable-side twins
  of the one-hot properties; and the unit-to-unit interface checkers of ``VG_IF_SVA_FILES``
  with ``dv/sva/if/if_bind.sv`` (``vg_if_txq_ctx_sva``,
  ``vg_if_tsel_grant_sva``, ``vg_if_mpkt_sva``, ``vg_if_xgmii_tx_sva``, ``vg_if_prx_sva``,
  ``vg_if_ra_sva``, ``vg_if_rxm_sva``, ``vg_if_axis_tx_sva``, ``vg_if_axis_rx_sva``,
  ``vg_if_rb_win_sva``, ``vg_if_rb_bridge_sva``; properties in ``dv/sva/if/README.rst``).
  The same builds compile the power checkers of ``dv/sva/pwr_bind.sv`` (``vg_pwr_gate_sva``,
  ``vg_pwr_q_sva``, ``vg_pwr_xfer_sva``, ``vg_pwr_hs_sva``; "Power") and the edge checker
  ``vg_clk_edge_sva`` (``dv/sva/clk_edge_bind.sv``): ``s_axis_tx_tready``,
  ``host_tx_space``, ``m_axis_rx_tvalid``, ``m_axis_cpl_tvalid``, ``apb_pready``, ``irq``,
  ``quiesce_accept``, ``quiesce_deny`` and ``wake``, and the RX, completion and APB read data
  while their valid is high, change only in the time step of a rising edge of ``clk_host``
  while ``rst_host_n`` is high (a reset of another domain must not reach them between the
  host's sampling edges); the register bridge's ``rb_req`` only at a rising edge of
  ``clk_core`` while ``rst_core_n`` is high. Shown to fire on commit ``a1ee19e`` in
  ``tx_reset_async`` ("TX path").
* ``dv_agents_selftest``: no design, no checker.

Cover points
------------

``make coverage`` (``dv/scripts/run_coverage.sh``, run by ``.ci/run`` after ``make test``)
measures three things on the runs of ``make test``: every bench of ``make test`` is built with
``--coverage-line --coverage-user +define+VG_COVERAGE`` and every run writes its coverage data
file (``dv/tests/README.rst``, "Coverage"); the data files of all passing runs of every unit and
top-level test (both configurations, the FEC included) are merged with ``verilator_coverage``
into ``build/coverage/merged.dat``, and ``dv/scripts/cov_report.py`` reads the merged file. All
figures are read from the data files, never from ``get_coverage()`` (which returns 0 in this
Verilator). ``make coverage`` fails on a registered run missing from the results of ``make
test``, a passing run without a data file, a failed merge, an unparsed line or unknown point
kind in the data, a unit folder of ``rtl/`` without points, a stale exclusion, any checked bin or
corner property not hit, or a line or branch figure under its target.

RTL line and branch figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A *point* is one counter that Verilator's ``--coverage-line`` places in a file under ``rtl/``,
  identified by its file, line, column, type and kind; the counts of all instances of the
  module in all merged runs are taken together, and the point is hit when any of them is
  above 0. Generate branches that no configuration elaborates have no points.
- *Line* figure: the points of type ``line``: kind ``block`` (one statement block), ``case``
  (one case item, default included) and ``elsif`` (the first arm of an ``if`` whose ``else``
  is an ``if``).
- *Branch* figure: every arm of every ``if``, ``case`` and ``?:`` that Verilator counts: the
  points of type ``branch`` (kinds ``if`` and ``else``, the ``else`` also where the source has
  none; ``cond_then`` and ``cond_else`` of a ``?:``) plus the ``case`` and ``elsif`` points
  above, which are counted in both figures.
- Exclusions: only in ``dv/coverage/exclusions.txt``, one line each with its kind and reason;
  a kind is ``tech-model`` (a simulation model of a technology cell) or ``unreachable-param``
  (a branch no shipped parameter set can take), never a branch that no test happened to reach.
  An entry that matches no point or whose line no longer reads its text fails.
- Targets: 90 % of the points of each figure over all of ``rtl/`` (the requirements' coverage
  figure), printed per unit (folder of ``rtl/``) and in total; the per-unit figures have no
  target of their own.
- The testbench (``dv/``) has no line or branch points (``dv/coverage/coverage.vlt``).

Covergroups
~~~~~~~~~~~

Covergroups are in ``dv/coverage/vg_coverage.svh`` (class ``vg_coverage``), sampled by the
top-level environment (frames predicted by the model, register accesses), the host RX
scoreboard (tail drops) and the coverage monitor ``vg_cov_monitor`` (host streams, both line
directions, resets), which runs in the builds with ``+define+VG_COVERAGE`` (every build of
``make test``). ``make coverage`` checks that every listed bin of the points marked "checked"
below is hit at least once over all passing runs. The common cell and PCS unit benches have no
covergroup.

.. list-table::
   :header-rows: 1
   :widths: 14 18 50 18

   * - covergroup
     - cover point
     - bins
     - make coverage
   * - ``cg_frame``
     - ``cp_size``
     - ``runt`` 1..63, ``min64``, ``s65_127``, ``s128_255``, ``s256_511``, ``s512_1023``,
       ``s1024_1518``, ``s1519_2047``, ``s2048_4095``, ``s4096_9216``, ``over9216``
     - checked, all but ``over9216``
   * -
     - ``cp_class``, ``cp_filter``, ``cp_vlan``, ``cp_err``
     - class 0..7; unicast, multicast, broadcast, promiscuous only, filtered; untagged,
       tagged; no error, FCS, runt, jabber, oversize, code, abort
     - checked
   * -
     - ``cp_dir``, ``cp_speed``, ``x_size_class``, ``x_filter_vlan``, ``x_err_dir``
     - TX, RX; 10G, 25G; crosses
     - printed only
   * -
     - ``x_speed_dir``
     - speed by direction
     - checked
   * - ``cg_rx_class``
     - ``cp_match``, ``cp_tag``, ``cp_pcp``
     - unicast hit, unicast miss, hash hit, hash miss, broadcast, promiscuous; untagged,
       0x8100, 0x88A8; PCP 0..7
     - checked
   * -
     - ``cp_match_other``, ``cp_tagged``, ``x_tag_pcp``
     - multicast by MCAST_ALL, broadcast filtered; tagged kinds; tag kind by PCP
     - printed only
   * - ``cg_rx_clock``
     - ``x_speed_ppm`` (of ``cp_speed``, ``cp_ppm``)
     - 10G, 25G by RX PMA clock slower, nominal, faster
     - the cross checked; ``cp_speed``, ``cp_ppm`` printed only
   * - ``cg_rx_os``
     - ``cp_regime``
     - insertion, deletion
     - checked
   * -
     - ``cp_kind``, ``x_kind_regime``
     - local fault, remote fault, other; kind by regime
     - printed only
   * - ``cg_ptp``
     - ``x_msg_tag`` (of ``cp_msg``, ``cp_tag``)
     - Sync, Delay_Req, Pdelay_Req, Pdelay_Resp, Follow_Up, Delay_Resp by untagged, VLAN
     - the cross checked; ``cp_msg``, ``cp_tag``, ``cp_dir`` printed only
   * - ``cg_tx_mode``
     - ``x_mode_outcome``
     - store-and-forward, cut-through by good, abort, oversize
     - checked; ``cp_mode``, ``cp_outcome``, ``cp_speed``, ``x_mode_speed`` printed only
   * - ``cg_tx_smd``
     - ``cp_smd``
     - SFD, SMD-S0..S3
     - checked; ``cp_speed``, ``x_smd_speed`` printed only
   * - ``cg_tx_prio``
     - ``cp_hi``, ``cp_lo``
     - class 1..7 overtaking; class 0..6 overtaken
     - checked
   * - ``cg_tx_bp``
     - ``cp_class``
     - class 0..7 back-pressured
     - checked
   * - ``cg_rx_tail``
     - ``cp_class``
     - class 0..7 tail-dropped
     - checked
   * - ``cg_rx_link``
     - ``cp_when``
     - lock lost in a frame, between frames
     - checked: ``in_frame``; ``cp_speed`` printed only
   * - ``cg_reset``
     - ``x_kind_traffic``
     - soft, external host, core, TX PMA, RX PMA by idle, traffic
     - checked; ``cp_kind``, ``cp_traffic`` printed only
   * - ``cg_reg``
     - ``x_acc_op``, ``cp_err``
     - RW, RO, W1C, W1S, RC by read, write; PSLVERR for undefined address (read, write),
       unbuilt window (read, write), PSTRB, locked register, value out of range
     - checked; ``cp_acc``, ``cp_op`` printed only

``vg_rxcls_sva`` also holds two cover properties (the command FIFOs together holding two and
three commands); ``make coverage`` does not check them.

Corner-case cover properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The corner cases of the requirements are SVA cover properties in
``dv/coverage/vg_cov_corner.sv``, bound into ``vg_tsn_mac`` by ``dv/coverage/cov_bind.sv`` in
every build of ``tb_vg_top`` and ``tb_vg_txpath``, on the signals the unit pages name. ``make
coverage`` reads each property's count from the merged data and, from each run's data file,
the tests that hit it; every property must be hit. "On the line" means that the merge has the
mPacket in progress (``vg_txmm``: its last word not yet handed to the framer).

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - property
     - corner case (requirements, "Corner cases")
     - hit by (the runs of "Coverage results")
   * - ``c_exp_rest_short_afs0`` .. ``_afs3``
     - an express frame ready while a cuttable preemptable mPacket is on the line with fewer
       than 64 octets of its frame left, at ``ADD_FRAG_SIZE`` 0, 1, 2 and 3
     - afs0: ``preempt_latency_25g``, ``gcl_preempt_25g``, ``preempt_mix_*``,
       ``preempt_link_*`` and others; afs1: ``preempt_latency_afs1_25g``,
       ``preempt_mix_25g``; afs2 and afs3: ``preempt_latency_afs2_25g`` / ``_afs3_25g``,
       ``preempt_mix_*``, ``sensor_preempt_10g`` (afs2 also ``pwr_mix_25g``)
   * - ``c_gate_close_in_frag``
     - the gate of the class of the preemptable mPacket on the line closes
     - not hit by any run (``gcl_preempt_25g``, ``sensor_gcl_preempt_10g`` included): a
       hole, no test yet
   * - ``c_gcl_switch_in_frag``
     - the list switch at ConfigChangeTime (the selector's switched event) while a
       preemptable mPacket is on the line
     - not hit (as above): a hole, no test yet
   * - ``c_link_abort_exp_busy``
     - a suspended preemptable frame ended after a link failure (``txmm_pre_abort``) while
       the express read context presents a word (TX MAC merge page, "Link failure"; a case of
       the merge and queue pages, not of the requirements' list)
     - ``sensor_preempt_link_disc_10g``, ``preempt_link_disc_10g`` /
       ``_25g`` (expected; see "Coverage results" for the runs that hit it)
   * - ``c_os_in_deletion``, ``c_os_deleted``
     - sequence ordered-set columns reach the deletion stage of the rate adapter while its
       FIFO is at the high mark (RX PMA clock faster, +100 ppm); one of them deleted
     - 79 tests, among them ``rx_ppm`` and most gateway tests
   * - ``c_os_at_insertion``
     - an idle word inserted while the FIFO head holds an ordered set (RX PMA clock slower,
       -100 ppm)
     - 17 tests: the FEC tests, ``rx_ppm``, ``preempt_link_*`` and others
   * - ``c_lock_loss_in_frag``, ``c_hi_ber_in_frag``
     - a continuation fragment of an open reassembly ended with an error while block lock is
       lost, or while hi_ber is set with lock
     - lock: ``preempt_rx_errors_25g``; hi_ber: ``preempt_rx_hiber_frag_25g`` (seeds 1 and 2,
       run apart from that ``make test``)
   * - ``c_q_drain_pause``
     - a class's pause rising (a received PAUSE/PFC taking effect) while the quiesce
       sequencer drains
     - not hit: in ``pwr_quiesce_race_25g`` the PFC frame that arrives during the drain
       wakes the block at its start, so the sequencer has left DRAIN before the frame is
       decoded; a request while a PFC frame is being received would reach it. A hole, no
       test yet
   * - ``c_q_req_tx_mid_frame``, ``c_q_req_rx_mid_frame``
     - the quiesce request reaches the sequencer with a TX mPacket in progress, or with an RX
       frame between its first and last word at the RX MAC output
     - ``pwr_quiesce_25g``, ``pwr_quiesce_race_25g``, ``sensor_pwr_quiesce_10g`` (RX also
       ``pwr_quiesce_deny_25g``)
   * - ``c_q_drain_sof_wake``
     - an RX start-of-frame wake while the sequencer drains
     - ``pwr_quiesce_race_25g``, ``pwr_quiesce_deny_25g``, ``pwr_rev_wake_sweep_25g``
   * - ``c_q_drain_wake_wr``
     - a ``PWR_WAKE`` write while the sequencer drains
     - ``pwr_quiesce_deny_25g``, ``pwr_rev_wake_sweep_25g``

Coverage results
~~~~~~~~~~~~~~~~

``make coverage COV_REUSE=1`` on the runs of one ``make test`` on the RTL of commit 49b8121,
before the stream-filtering unit and the later RTL commits (``VG_JOBS=4`` on the
shared 8-core machine at a load of 25 to 30: 282 passed, 0 failed, 4 runs of known-issue tests
failed, 6341 s wall; ``cbs_25g`` seed 1 reached the 900 s wall-clock limit there; its gateway
bench was built from the sources of commit 49b8121, the other benches during the run). That
``make test`` ran before ``preempt_rx_hiber_frag_25g`` was registered, so ``make coverage``
reports its two runs missing; they ran apart (seeds 1 and 2 pass, ``c_hi_ber_in_frag`` hit in
both). Merge of the 282 data files 13 s, report 15 s. Result: 51 checks passed, 6 failed (the
two missing runs and four corner properties).

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - unit
     - lines (points hit / points)
     - branches
   * - common
     - 52 / 52, 100.0 %
     - 93 / 94, 98.9 %
   * - fec
     - 102 / 104, 98.1 %
     - 149 / 149, 100.0 %
   * - pcs_rx
     - 129 / 130, 99.2 %
     - 210 / 213, 98.6 %
   * - pcs_tx
     - 104 / 106, 98.1 %
     - 158 / 160, 98.8 %
   * - pwr
     - 87 / 87, 100.0 %
     - 156 / 158, 98.7 %
   * - rxcls
     - 114 / 115, 99.1 %
     - 283 / 286, 99.0 %
   * - rxmac
     - 112 / 113, 99.1 %
     - 315 / 324, 97.2 %
   * - rxra
     - 70 / 70, 100.0 %
     - 137 / 138, 99.3 %
   * - stats
     - 72 / 74, 97.3 %
     - 157 / 160, 98.1 %
   * - top
     - no points (structural only)
     - no points
   * - tsel
     - 302 / 310, 97.4 %
     - 576 / 595, 96.8 %
   * - tsu
     - 79 / 80, 98.8 %
     - 232 / 237, 97.9 %
   * - txfr
     - 157 / 167, 94.0 %
     - 349 / 353, 98.9 %
   * - txmm
     - 65 / 65, 100.0 %
     - 144 / 145, 99.3 %
   * - txq
     - 101 / 101, 100.0 %
     - 368 / 371, 99.2 %
   * - total
     - 1546 / 1574, 98.22 %
     - 3327 / 3383, 98.34 %

Exclusions: the 12 points of the simulation models of the RAM macros (``tech-model``). All 22
covergroup checks pass. Corner properties: 12 of 16 hit in that ``make test``, and
``c_hi_ber_in_frag`` in the runs of ``preempt_rx_hiber_frag_25g``; not hit by any run:
``c_gate_close_in_frag``, ``c_gcl_switch_in_frag``, ``c_q_drain_pause``.

Statistics
----------

Tests of the statistics unit, written from the statistics unit page (``doc/uarch/stats.rst``),
the stats window of the register map and the statistics event records of the interfaces page.
The model (``dv/model/vg_stats_model.svh``) turns each event record into the counter updates of
the page's counter map; where the page gives a counter in words, its header says how the
record's flags are read (for example ``RX_CRC_ALIGN`` is an FCS error without a length flag,
``RX_JABBERS`` a jabber or an oversize frame with an FCS error).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - ``stats_rmw`` (seeds 1, 2, 3), ``stats_rmw_2cls`` (two classes)
     - ``vg_stats`` alone (``dv/tests/stats/tb_stats_rmw.sv``), records on all seven source
       ports, the core register bus. Every counter written (64 bits through ``STATS_WR_HI``)
       and read back; a high-word write ignored; undefined counter offsets and window offsets
       answer with an error and read 0; CLEAR with the unit idle. Bursts of records in
       consecutive cycles on one source and on two sources of one pipe (one counter updated
       in consecutive cycles: forwarding). Reads of the counters a burst is updating (bounds:
       never below the last read, never above the model count at the ack). Snapshot during
       worst-case slots and during a consecutive-cycle burst: every snapshot counter equals
       the model count of the records valid in the cycle of the SNAPSHOT request or before
       (identified by the bench's monitor on the register bus), one ``stats_irq_ev[0]`` pulse,
       ``SNAP_DONE``. Clear-on-read under traffic: the values returned plus the final count
       equal the model total. CLEAR under traffic: each counter between the events after the
       sweep and the events after a point 200 cycles before the command. TX_FRAMES and
       TX_OCTETS preloaded below 2^32 and read as low/high pairs while they carry: pairs never
       decrease and never exceed the model. Sustained worst case: a 64-octet slot every 10.5
       cycles on every source (RX PFC frames with all classes back to back, TX PFC frames with
       all classes every other slot, merge, queue, time-stamp and classifier drop records),
       software reads every 12 cycles; then TX PFC frames with all classes back to back with
       no software access; ``OVERFLOW`` and ``STATS_OVF_COUNT`` stay 0. Six random rounds
       (random source rates within the page's, reads, clear-on-read reads, snapshots), each
       closed by an exact comparison of every counter. Every request answered once, 1 to 15
       cycles after it. Checkers: ``dv/sva/vg_stats_sva.sv`` (no record finds its source FIFO
       full, no push to a full mask FIFO, an offered update held until taken, software
       operations to one pipe at most), bound here and in every build from
       ``VG_TOP_TB_FILES`` (top-level, TX-path and RX-path tests).
   * - ``stats_reset_25g`` (gateway, 25G), ``sensor_stats_reset_10g`` (sensor port, 10G); seeds
       1, 2
     - Top level (``vg_test_stats_reset.svh``), no ``STATS_CMD.CLEAR`` anywhere. Register reset:
       all four external resets with 24 host frames already waiting in the host driver (first
       beat presented while TREADY is low), so the TX queue takes them from the first cycles
       after the release with ``TX_EN`` 0 (host aborts and frames over ``MAX_FRAME_LEN`` give
       drop records at once; good frames wait); a merge counter written during the init sweep
       (``STATS_WR_HI`` and the low word) and read back; ``STATS_STATUS`` polled until
       ``INIT_DONE``; every counter against the model. Soft reset under traffic: TX frames in
       the buffer and on the line, received frames held in the RX buffer (host TREADY low),
       ``SOFT_RST`` set; the next host burst put into the driver while it is set, so the TX
       queue and the framer take it from the first cycles after the release; the same counter
       write and ``INIT_DONE`` poll; after the link is up a partner mix of good, filtered,
       FCS-error, runt, oversize, jabber and /E/ frames. Every counter against the model of the
       events after the reset only (the frames the reset lost are not counted), line and host
       RX scoreboards. ``INIT_DONE``: a poll read begun more than 1,344 core cycles (the page's
       bound) after the release that returns 0 fails. Not reached: RX events inside the sweep
       after the soft reset (the PCS relocks first; the TX events come from the first cycles).
       METRIC ``stats_init_done_cycles_max`` (release to the end of the first read with
       ``INIT_DONE`` 1, an upper bound; target at most 1,344 cycles).
   * - ``stats_overrate``, ``stats_overrate_2cls``
     - The same bench with ``+OVERRATE`` and without the statistics checkers, 8 and 2 classes:
       every source bursts 8 records in consecutive cycles, three times, beyond the page's
       rates. Lost events must set ``OVERFLOW`` (cleared by a write of 1) and count in
       ``STATS_OVF_COUNT`` (at least one per ``stats_irq_ev[1]`` pulse; unchanged by the write
       of ``STATUS``, cleared by a write of the counter, the register map's RC); then CLEAR and
       two random rounds compared exactly.
   * - ``stats_top_25g``, ``stats_top_10g``, ``sensor_stats_top_10g``
     - Top level (``vg_test_stats_top.svh``): counters cleared after reset with
       ``STATS_CMD.CLEAR``; random host TX frames of every class with host aborts onto the line
       (line scoreboard) while a link partner sends good frames (unicast hits and misses,
       multicast, broadcast through the filters), FCS errors, runts with good and bad FCS,
       oversize frames, jabbers and frames with /E/. Every STATS counter is read over APB and
       compared with the model of the traffic; frames with /E/ and jabbers count exactly in
       the frame counters and within bounds in the octet, size-bin and length-error counters
       (their received length is not predicted). Merge, time-stamp and flow-control counters
       must read 0 (no such traffic).
   * - ``stats_pfc_rate_25g`` (gateway, 25G; seed 1)
     - Top level (``dv/tests/fc/vg_fc_test_stats_rate.svh``), every pipe at the page's worst
       legal event rate ("Worst legal event rate per pipe"): the link partner sends 600
       back-to-back 64-octet PFC frames with class-enable vector 0xFF at an average IPG of 12
       octets (the Scapy set's frames, FCS against zlib), ``RXM_CTRL`` FC_EN and PFC_MODE,
       ``RXC_CTRL`` FWD_MAC_CTRL and MCAST_ALL (each frame forwarded to the host, host RX
       scoreboard), no software access to an RX counter; at the same time the framer sends
       back-to-back PFC frames of every class (automatic flow control with every
       ``RXC_XOFF`` 0 and ``TXFR_FC_REFRESH`` 1 quantum), and in the first burst software
       reads TX pipe B counters back to back over APB (one read every 25 core cycles, the
       APB's own rate: 16 host cycles an access; the page's one access every 12 cycles is not
       reachable through APB). The test checks the partner's average gap (12) and the spacing
       of the block's PFC frames (at most 10.5 x 1.05 cycles). Burst 1: every counter exact
       against the model. Burst 2: ``SNAPSHOT`` a third into it, ``SNAP_DONE`` read while the
       burst runs; the snapshot bank one instant (the counters each record updates once read
       the same count, octets 64 times it) between the counts before and after the burst;
       every counter exact. Burst 3: ``CLEAR`` a third into it, ``CLEAR_BUSY`` low while the
       burst runs; every counter at most the burst's count, the per-frame ones not zero.
       ``OVERFLOW`` clear and ``STATS_OVF_COUNT`` 0 after each burst; ``a_no_src_overflow``
       bound. On commit ``a1ee19e`` (seed 1, ``VG_COVERAGE=0``): ``a_no_src_overflow`` fires
       in the RX direction 2.3 us into the first burst; run on with
       ``+verilator+error+limit+100000``, 133 events are lost in each burst
       (``STATS_OVF_COUNT``), 467 of 600 stored class frames counted, and neither the snapshot
       nor the clear completes during its burst; the TX direction loses none (TX pipe B at
       0.99 updates per cycle with the APB's read rate). On commit ``bc1c6c9``
       (``run_all.sh`` as ``make test`` runs it, with coverage): passes; snapshot done 161 and
       clear done 166 core cycles after their command, during the burst; the block's PFC
       frames 10.50 cycles apart. METRIC ``stats_pfc_rate_b<n>_rx_avg_ipg``,
       ``stats_pfc_rate_b<n>_tx_pfc_spacing`` (checked as above),
       ``stats_pfc_rate_txb_read_interval`` (printed).

Deliberate test bugs (mutants) of the statistics unit, to show that ``stats_rmw`` can fail.
``dv/tests/stats/run_mutants.sh`` (outside CI) applies each one to a copy of ``rtl/stats`` under
the build folder, never to the product, builds the bench from the copy and runs seed 1; a mutant
counts as killed only when the run ends with ``TEST FAILED`` (a build error or a time-out is not
a kill).

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - mutant
     - deliberate test bug
     - what fails in ``stats_rmw``
   * - 1
     - A stage: no forwarding from the previous cycle's write
     - counts after the forwarding bursts
   * - 2
     - A stage: no forwarding from the W stage
     - counts after the forwarding bursts
   * - 3
     - W stage: the snapshot copy takes the value after the update
     - snapshot during the worst-case slots
   * - 4
     - the arrival epoch toggles one cycle after the SNAPSHOT write
     - snapshot during the consecutive-cycle burst (only there: in the 64-octet slots no
       record may fall in the cycle after the write)

* An express frame arriving when the remainder of the preemptable frame is under the minimum
  fragment size: ``preempt_latency_25g`` (the sweep reaches the last words of the preemptable
  frame; the mPacket checker rejects a final fragment under 64 octets, and an express frame
  that waited for an uncut preemptable frame must follow after the IPG alone).
* A gate closing, or a GCL switch, while a fragment is in flight: ``gcl_preempt_25g``,
  ``sensor_gcl_preempt_10g`` ("Scheduling"): no frame truncated, no express frame outside its
  window.
* +-100 ppm between the PMA and MAC clocks with ordered sets arriving during idle deletion:
  ``rxra_ppm`` (ordered sets during deletion and insertion, each configuration), ``rx_ppm``,
  ``rx_ppm_10g``; ``loopback_10g_ppm`` and ``loopback_25g_ppm`` run a random offset of
  -100..100 ppm through the loopback.
* Loss of block lock or hi_ber in the middle of a reassembly: lock loss and hi_ber in the
  middle of a frame are in ``rx_errors`` and ``rx_errors_10g``; in a reassembly in
  ``preempt_rx_errors_25g`` (lock loss inside a continuation fragment, hi_ber between the
  fragments of an open reassembly) and ``preempt_rx_hiber_frag_25g`` (hi_ber inside a
  continuation fragment); the partial frame never reaches the host, the next frames are whole.
* Quiesce racing with PFC pause, mid-frame traffic or a wake event: ``pwr_quiesce_race_25g``
  ("Power"); a partner frame during the drain
  (a wake event) and the other deny cases in ``pwr_quiesce_deny_25g``.

Stream filtering and policing
-----------------------------

Top-level tests of the psfp unit (``dv/tests/psfp``), written from the interfaces page (section
"Stream filtering and policing, psfp beside the classifier"), the psfp unit page, the register
map (psfp window, stream gates, per stream filter counters) and IEEE 802.1Q per-stream
filtering and policing with IEEE 802.1CB stream identification. Every test runs a link partner
on the RX PMA input (the RX-path base). A probe bound into ``vg_tsn_mac``
(``dv/tests/psfp/psfp_probe_bind.sv``) gives the RX MAC word stream with the cycle and PTP time
of every word and the psfp window's register requests; every frame sent must appear there
unchanged and in order. The model (``dv/model/vg_psfp_model.svh``) decides each frame from the
page's decision times (identification in h0, the gate state two edges (or three) behind the
time bus at the query, the charge's interval at e1, the meter time of the eof cycle) with the
tables committed before it (each table change reaches the model at the cycle of its command's
register request); the scoreboard (``dv/scoreboard/vg_psfp_sb.svh``) checks every host frame
(passed or discarded, DEI set on a passed yellow frame with the FCS as received, class by
``RXC_PCP_MAP`` or by the IPV) and resolves the frames that the page leaves undecided at a gate
edge (two fates). After each phase every filter's six counters (window 0xD000) are compared
with the resolved fates, and interrupt causes 23 and 24 with the model's events. Checkers:
``dv/sva/vg_psfp_sva.sv`` (register answers, record flags, results, run mask) and
``dv/sva/vg_psfp_gates_sva.sv`` (fixed query and charge latency, gate index), bound by
``dv/sva/psfp_bind.sv``. Scapy stream frame set: ``dv/tests/cases/psfp_stream_frames.hex``
(``dv/scripts/gen_psfp_frames.py``).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - ``psfp_sid_25g`` (seeds 1, 2), ``psfp_sensor_sid_10g`` (seeds 1, 2)
     - Identification and filters over the stream frame set (802.1Q and 802.1ad tags, DEI 0
       and 1, priority-tagged, untagged, 64 to 1518 and 9216 octets, frames of no stream; the
       sensor port up to 1522) plus ten frames with a bad FCS per round: directed tables (both
       identification kinds, tagged, priority and all, lowest entry, handle and priority
       wildcards, a maximum SDU size) and three random rounds (random tables, DEF_PRIO, gates
       open, closed, with and without IPV, no gate).
   * - ``psfp_gate_25g``, ``psfp_sensor_gate_10g``
     - Gate list under back-to-back traffic (frames within one cycle of an open and of a close
       edge required), ConfigChangeTime read back against the model (base time in the past, in
       the future), a switch into a cycle extended by the extension, closed-due-to-invalid-RX
       and its clear, interval octet limit and octets-exceeded with its clear (``PSG_STATUS``),
       admin state.
   * - ``psfp_ipv_25g``
     - Every IPV of a list as the host class through a reversed ``RXC_PCP_MAP``, null IPV, admin
       IPV.
   * - ``psfp_sdu_25g`` (seeds 1, 2), ``psfp_sensor_sdu_10g``
     - Maximum SDU size at and around the limit, blocking (also by 9216-octet frames) and its
       clear (``PSFP_FLT_BLOCK``), cause 23, an oversize frame at a closed gate.
   * - ``psfp_meter_25g`` (seeds 1, 2), ``psfp_sensor_meter_10g``
     - Colour-blind and colour-aware meters, coupling, DropOnYellow, MarkAllFramesRed and its
       clear, untagged frames: every frame's colour against the page's arithmetic, and the
       stored buckets (``MTR_RB5``, ``MTR_RB6``) after every burst.
   * - ``psfp_meter_rate_25g``
     - Passed rate of 2,400 back-to-back frames of 64, 1518 and mixed octets (at least 2,000
       from the first red frame on) within 1 % of CIR (uncoupled) and of CIR + EIR (coupled). METRIC ``psfp_meter_rate_<run>`` (Mb/s) and
       ``psfp_meter_rate_<run>_ppm``; target: within 1 % (10,000 ppm).
   * - ``psfp_linerate_25g``
     - Every table full, back-to-back 64-octet frames: every frame decided and delivered.
       METRIC ``psfp_linerate_util`` (host frames over frames sent; target 1) and
       ``psfp_linerate_decisions`` (the design's MatchingFramesCount over frames sent; target 1).
   * - ``psfp_rewrite_25g`` (seeds 1, 2)
     - An identification entry and a filter rewritten every 3 to 9 us under back-to-back
       traffic whose crossed frames show a mixed entry: old or new entry within three cycles of
       a commit, never a mixture.
   * - ``psfp_reset_25g``, ``psfp_sensor_reset_10g``
     - Soft reset and external resets under traffic: tables and ``PSFP_CTRL`` kept through the
       soft reset and back to reset values after the external resets, blocked and
       MarkAllFramesRed states and counters cleared, traffic after each.
   * - ``psfp_gate_reset_25g``, ``psfp_sensor_gate_reset_10g`` (seeds 1, 2)
     - Soft reset with a two-entry stream gate list running and ``CLOSED_INV_RX`` set:
       afterwards ``PSG_STATUS`` 0x00000003 (list stopped, closed states, operational and
       pending flags clear, the administrative state open), ``PSG_OPER_*`` zero, ``PSG_CTRL``
       and ``PSG_ADMIN_*`` kept, and ten frames of the stream, half in the old list's closed
       intervals, all pass.
   * - ``psfp_gate_switch_early_25g``, ``psfp_sensor_gate_switch_early_10g`` (seed 1 each)
     - Stream gate list switches with ConfigChangeTime = a cycle start of the running list + d,
       d = 0 to 20 ns in 1 ns steps and 1, 2, 7 and 20 ns before a cycle end; the base time at
       least the page's lead (8,192 ns) plus 400 ns after the request, so ConfigChangeTime =
       base time (read back). Gates 0 and 1 each alternate between two lists of entries of 256
       to 271 ns (the page's shortest interval is 256 ns), open and closed, with and without
       IPV, cycle time the sum of the intervals: on the gateway gate 0 with 8 entries (cycles
       2,088 and 2,087 ns) and gate 1 with 16 (``PSFP_GCL_ENTRIES``, 4,175 ns), on the sensor
       port both gates with 8; both started from idle with a base time 12 us ahead. Each
       ``PSG_CTRL`` request is aimed at 0 to 12 ns after an entry start of the running list
       (the phase steps through the sweep). Checks: every ``PSG_STATUS`` reading (both gates in
       turn, one read per 51 to 56 ns, and timed reads just past each tolerance after a
       ConfigChangeTime) against the model's timeline at the cycle of its register request
       (probe): RUNNING and OPER_VALID set, CFG_CHANGE_ERR and the closed states clear, OPEN =
       STATE, CONFIG_PENDING set until the ConfigChangeTime and clear from the ConfigChangeTime
       + the prefetch time + 4 cycles on, entry index, STATE and IPV of an interval of the model
       from 3 cycles early to 4 cycles late, and after an interval that a cut makes shorter than
       the prefetch time (gateway 43 core cycles, sensor port 13) also that much later (unit
       page, "Timing of the prefetch"); ``PSG_OPER_*`` and the operational bank
       (``PSG_ENT_RD`` BANK 1) after each switch; four frames per gate and switch in the middles
       of entries of the new list's first cycle against the model (passed or discarded, class
       by the IPV); counters, cause 24. The register map defines no lateness counter for the
       stream gates; CFG_CHANGE_ERR is the error flag checked. A change whose CONFIG_PENDING
       reads clear before its ConfigChangeTime is reported with its request's phase, withdrawn
       from the model (which then follows the list the unit runs), and its step is run once
       more with the requests at 10 ns; a d and gate without a switch taken at its time fails
       the run. On commit ``21e6c84`` with these tests added (seed 1, ``VG_COVERAGE=0``) both
       fail. ``make test-psfp_gate_switch_early_25g`` (61 CPU seconds): of 66 config changes
       10 ended before their ConfigChangeTime: ``CONFIG_PENDING`` read clear within 300 ns of
       the request while CCT_VALID was set and ``PSG_CCT_*`` held the new ConfigChangeTime. Of
       these, 8 had their request 2 to 5 ns after an entry start of the running list; the old
       list ran on (``PSG_OPER_*`` and the operational bank unchanged, no switch at the
       ConfigChangeTime). The other 2 were the run-again changes of such a step, 11 ns after an
       entry start: they took effect at once (``PSG_OPER_BASE_NS`` = their ConfigChangeTime,
       about 9 us ahead, the operational bank their list) with the old list's timing, so 394 of the
       8,822 readings differ from the model from then until the gate's next switch, and 5
       frames of those windows (then the counters and the order of the later frames). No change
       taken at its time had its request at 3 or 4 ns; 2 and 5 ns occur in both groups. d 1 on
       gate 0 and d 12 on gate 1 had no switch taken. The 54 sweep switches taken at their time
       (and both starts) passed every reading check: the new list ran through all its entries,
       nothing stayed pending, CFG_CHANGE_ERR stayed 0. For d of 1 to 12 the old list was still
       read 8 to 16 ns after the ConfigChangeTime in all switches but one (within the
       tolerance), the new one from the next reading, about 62 ns after; for d = 0 and before a
       cycle end no reading after the ConfigChangeTime showed the old list, for d of 13 to 20
       two readings did (11 and 8 ns after).
       ``make test-psfp_sensor_gate_switch_early_10g`` (35 CPU seconds): of 72 changes 15 ended
       early, 10 with their request 2 to 4 ns after an entry start and 5 run-again changes (11
       or 12 ns) that took effect at once (all differing readings, 809, after those five); d 1,
       6, 16 and 20 ns before a cycle end on gate 0 and d 20 on gate 1 had no switch taken; the
       55 sweep switches taken at their time passed every reading check, with no old-list
       reading after a ConfigChangeTime. A switch in the first 20 ns of a cycle that stops the
       schedule or leaves a change pending was not seen on either configuration. Against
       deliberately wrong expectations in a copy of the gateway test (not kept; its bench run
       directly on seed 1, not a make target): the model's new lists holding their last entry
       after one cycle, 5,149 of 7,564 readings differed; the first entry of each new list 40
       ns longer in the model, 521 of 6,961; both at every d on both gates.
       Weaknesses: between the timed reads a lateness shows only at the next read (51 to 56 ns
       later); on the sensor port the reading at ConfigChangeTime + 13 ns is left out for d of 1
       to 20 ns (the prefetch time, 34 ns, is shorter than one read), so a lateness of up to 47
       ns is not seen there; the request's phase is aimed from the model's timeline and the
       measured write latency (off by up to 5 ns); frames are placed at least 128 ns from an
       entry edge and not in the new list's first entry, so they check the gate state only
       coarsely; one seed, no other traffic.
   * - ``psfp_gate_switch_cut_25g``, ``psfp_sensor_gate_switch_cut_10g`` (seed 1 each)
     - Stream gate list switches after two cut entries (psfp unit page, "Stream gates",
       "Cycle-start entry" and "Timing of the prefetch"): every gate of the configuration
       (gateway 8, sensor port 2) alternates between two lists of 8 entries of 256 to 271 ns
       (open and closed, with and without IPV, the states rotated by the gate) whose cycle
       time is the sum of the first 7 intervals plus c, so the last entry is cut by the cycle
       time to c ns; the other list is installed with base time = such a cycle start + d
       (ConfigChangeTime = base time, read back), so entry 0 of the running list is cut to d
       ns too. The page's prefetch time is 78 core cycles (200 ns) on the gateway and 18 (47
       ns) on the sensor port. Gateway: 16 steps with all 8 gates switching at once (the same
       ConfigChangeTime, started together), c of 1, 5, 20, 50, 100, 150, 199 and 210 ns and d of
       1 to 100 ns in pairs (c, d) = (1, 1), (1, 10), (1, 50), (1, 100), (5, 5), (20, 1), (20,
       30), (50, 15), (50, 75), (100, 3), (100, 40), (150, 1), (150, 20), (199, 8), (199, 60),
       (210, 1); 9 steps of (5, 5) whose first reading after the ConfigChangeTime is of gate 7
       at 13 to 229 ns in 27 ns steps; 12 steps of gate 7 alone while the others run on, (1,
       1), (1, 5), (1, 15), (1, 40), (20, 2), (50, 10), (100, 1), (100, 25), (150, 5), (199, 1),
       (199, 12), (210, 3). Sensor port: 17 steps of both gates, c of 1 to 60 ns and d of 1 to
       45 ns; 7 steps of (1, 1) with gate 1 read first at 13 to 55 ns in 7 ns steps; 9 steps of
       gate 1 alone (c of 1 to 50, d of 1 to 8). Checks: those of the switch tests above (one
       class, dv/tests/psfp/vg_psfp_test_gate_switch.svh), with the tolerance of the rule
       that a change takes effect at its ConfigChangeTime for every entry, the cut ones
       included: an interval of the model may read from 8 ns before its start to 11 ns after
       its end, and CONFIG_PENDING must read clear from the ConfigChangeTime + 11 ns on; the
       page's allowance of up to the prefetch time for entry 0 of the new list after two cut
       entries is not applied. After each ConfigChangeTime the gates are read in turn from a
       timed read of one gate (rotating with the step) at 13 ns; a gate read late is then read
       alone until its change is taken. The entries of each list are written once into each
       bank (the banks swap roles at every switch, so the administrative bank then holds the
       next list); the operational bank is read back after every switch. On commit
       ``7f6cdc2`` with these tests added (``VG_COVERAGE=0``) both fail (they were
       marked as known issues then, with marks that matched only lateness within the page's
       limit).
       ``make test-psfp_gate_switch_cut_25g`` (95 to 106 CPU seconds; 16,921 readings, 56
       errors): 14 switches were read late. All gates at once: (1, 1) gate 0 still read the
       old list's entry 0 with CONFIG_PENDING set 11 ns after the ConfigChangeTime, (1, 10) gate
       1 12 ns, (5, 5) gate 4 120 ns, (20, 1) and (20, 30) gate 6 117 ns, (50, 15) gate 7 117
       ns (each with the new list at the next reading, 52 ns later); the (5, 5) steps with gate 7
       read first show it still on the old list 172 to 175 ns after the ConfigChangeTime and
       on the new one from 196 to 200 ns (so up to about the prefetch time late, the lowest
       priority gate of the sequencer). Gate 7 alone: (1, 1) 62 ns late (new from 116 ns; in
       that first step the other gates' cycle starts still coincide with its own), (50, 10) 11
       ns. No late reading in the other steps (for c of 100 ns and more none at all), but
       only one gate per step is read at 13 ns, the others 52 ns apart after it.
       ``make test-psfp_sensor_gate_switch_cut_10g`` (22 CPU seconds; 9,642 readings, 24
       errors): 12 switches read late, all with c of 1 to 13 and d of 1 to 8 ns: both gates
       (1, 1), (1, 5), (10, 8) 11 to 15 ns; the (1, 1) steps with gate 1 read first: old list
       until 32 ns, new from 44 ns; gate 1 alone (1, 1), (1, 3), (1, 8), (5, 1), (13, 4) 11 to
       14 ns (new from 64 to 67 ns). No late reading for c of 20 ns and more or d of 12 ns and
       more. In both runs every other check passed (operational values and bank, frames,
       counters, interrupt cause, no change ended early, none stayed pending). The switch tests
       above, run on the same benches with the class shared (``make
       test-psfp_gate_switch_early_25g``, 46 CPU seconds, and ``make
       test-psfp_sensor_gate_switch_early_10g``, 20), pass: 6,927 and 6,115 readings, none
       wrong. Weaknesses: the lateness is bounded only between two readings (52 to 56 ns
       apart; the timed-offset steps narrow it for one placement per configuration); with all
       gates switching, each step reads one gate at 13 ns and the others later, so a short
       lateness of the others is not seen; the pairs (c, d) are a sample, not every
       combination; the tolerance of 11 ns is the register read's sampling window of the
       switch tests, not a figure of the page; the failure marks bound CONFIG_PENDING's
       lateness by the page's limit, but a reading of the old entry 0 without CONFIG_PENDING is
       not a known failure; the test relies on the bank swap for its staged lists (checked by
       the read-back); one seed, no other traffic. The page allowance of the switch tests above
       uses a prefetch time of 43 (gateway) and 13 (sensor port) core cycles, where the page
       now gives 78 and 18; that tolerance is narrower than the page's, so it was left as it is.
       On commit ``ce8b384`` (the stream gates' second cycle-start entry, the new list's entry
       0 prefetched while a change is pending) both pass with no late reading and no error
       (``VG_COVERAGE=0``: 93 and 27 s); their known-issue marks are removed.

Not checked: the preemptable context (no test sends preemptable frames), frames abandoned by a
``sof`` without ``eof``, a time step with a list running, the restart of a list by
``GATE_ENABLE`` rising, ``CFG_LOCK`` on the psfp window, ``PSG_ENT_RD`` read-back of the
administrative lists (the operational bank is read back by the two switch tests above), the
clear-on-read and snapshot of window 0xD000, clock gating of RXCLS_CORE with a list running
(``psf_wake``).

Runs of the tests of this section on commit ``e0a974e`` (the stream gates' cycle-start entry,
``vg_psfp_gates_rsv`` and ``vg_psfp_gates_job``): ``VG_COVERAGE=0 make test-<name>`` on every
registered seed of ``psfp_sid_25g``, ``psfp_sensor_sid_10g``, ``psfp_gate_25g``,
``psfp_sensor_gate_10g``, ``psfp_ipv_25g``, ``psfp_sdu_25g``, ``psfp_sensor_sdu_10g``,
``psfp_meter_25g``, ``psfp_sensor_meter_10g``, ``psfp_meter_rate_25g``, ``psfp_linerate_25g``,
``psfp_rewrite_25g``, ``psfp_reset_25g``, ``psfp_sensor_reset_10g``, ``psfp_gate_reset_25g``
and ``psfp_sensor_gate_reset_10g``: 23 passed, 0 failed; ``psfp_linerate_util`` and
``psfp_linerate_decisions`` 1.0000 (``make test-psfp_linerate_25g``). ``make lint`` and
``make elab`` pass on the same tree.

Runs on the commit that adds the stream gates' second cycle-start entry (parent ``7f6cdc2``):
``VG_COVERAGE=0 make test-<name>`` on every registered seed of ``psfp_gate_25g``,
``psfp_sensor_gate_10g``, ``psfp_gate_reset_25g``, ``psfp_gate_switch_early_25g``,
``psfp_sensor_gate_switch_early_10g`` and ``psfp_rewrite_25g``: 8 passed, 0 failed. ``make
lint`` passes on its RTL and unit page (this record was added after that run and checked with
docutils alone). Not run on it: the other tests of this section and ``make
elab``; no kept test places two cut entries in a row (the switch tests above cut no entry at
the cycle time).

Deliberate test bugs of the top-level tests
-------------------------------------------

Deliberate test bugs (mutants) of the RTL, to show that the checks of ``stats_reset_25g``,
the updated reset checks of ``tx_reset_traffic`` and ``rx_errors``, the one-step checks of
``ptp_onestep_25g``, the shaper checks of ``cbs_25g`` and ``cbs_credit_25g`` and the hold
checks of ``preempt_sw_hold_25g`` can fail. ``dv/scripts/run_mutants_tb.py`` (outside CI)
copies the tree under the build folder, applies one mutant to the copy (never to the product),
builds the copy's bench and runs the test on seed 1; a mutant counts as killed only when the
run ends with ``TEST FAILED`` (a build error or a time-out is not a kill).

.. list-table::
   :header-rows: 1
   :widths: 16 48 36

   * - mutant
     - deliberate test bug
     - result (seed 1)
   * - ``onestep_nomod``
     - ``vg_txfr_ptp_add``: the residence always E - I (the select of E - I + S when the
       egress time is below the ingress time removed)
     - killed by ``ptp_onestep_25g``: the timestamp checker finds no fraction in [0, 2^16)
       that gives the line's correctionField for its completion
   * - ``origin_off``
     - ``vg_txfr_ptp``: the originTimestamp override never on (origin command writes nothing)
     - killed by ``ptp_onestep_25g``: octet 52 of an origin Sync 0x00, model 0xab
   * - ``stats_noinit``
     - ``rtl/stats`` without the init bits and the init sweep (its four changed files as at
       commit 3737e94, before the unit cleared its counters after a datapath reset)
     - killed by ``stats_reset_25g``: ``INIT_DONE`` 0 at a read begun 1,360 cycles after the
       register reset (bound 1,344), then every counter against the model (random RAM
       contents, e.g. ``TX_FRAMES`` 6668808692286996740, model 0); killed by ``rx_errors``:
       ``INIT_DONE`` 0 and counters not zero at power-on
       (``0xb400`` = 6668808692286996740); killed by ``tx_reset_traffic``: ``INIT_DONE``
       0 and counters not zero after the first soft reset
   * - ``cbs_noovh``
     - ``vg_tsel_cbs``: no overhead charge at an mPacket's end (64 bits per data word only)
     - killed by ``cbs_25g`` only in its 64- and 128-octet phases, which failed on the product
       as well then (a known issue before the shapers' reservation of 93688db; no later run recorded);
       not detected by the 1518, 9216, mix and gate phases (the 24
       octets are 1.6 % of a 1518-octet frame, under their bounds) nor by ``cbs_credit_25g``
       (its burst count and recovery time do not change): the line-bit charge is not shown
       to be checked by a phase that passes
   * - ``hold_nomask``
     - ``vg_tsel``: the effective hold without ``TXMM_CTRL.HOLD`` (the guard band and the
       direct mask see the list's hold request only)
     - not killed by ``preempt_sw_hold_25g``: the merge holds the frames the selector grants
       into a software hold, so the line is the same; the selector's part of the software
       hold is not observable by this test
   * - ``merge_nohold``
     - ``vg_txmm``: the merge's hold without ``TXMM_CTRL.HOLD``
     - killed by ``preempt_sw_hold_25g``: preemptable mPackets in flight at a hold not cut
       within 144 octet times, a suspended frame resuming inside a hold, ``HOLD_ACTIVE`` 0
   * - ``gcl_nothree``
     - ``vg_tsel_gcl_exec``: at most two segments passed a cycle (``take_three`` 0)
     - not killed by ``gcl_sched_25g``: a segment shown one cycle late within a run of entries
       below one core cycle is not seen by the schedule checker, and ``GCL_LATE`` stayed 0;
       the three-segment step is not shown to be checked
   * - ``space_nolimit``
     - ``vg_txq_space``: the class limit not compared (a class at ``TXQ_LIMIT`` still
       shows room)
     - killed by ``fc_tx_space_25g``: a frame of paused class 2 (1514 octets, 95 beats)
       37,326 host cycles from its first beat to TLAST

Mutation campaign
-----------------

Deliberate test bugs (mutants): 30 one-line faults of the RTL, to show that the tests fail when
a line of logic is wrong. ``make mutants`` (``dv/scripts/run_mutants.sh``, run by ``.ci/run``
after ``make test``) applies each to a copy of the tree under ``build/mutants/<id>/tree``, never
to the product, builds the row's test from the copy and runs it on the row's seed. The table,
with old text, new text, class, rule, test, configuration and result of every row, is
``dv/mutants/mutants.tsv``; these rows and the planted bugs above are separate (the statistics
mutants of ``dv/tests/stats/run_mutants.sh``, ``dv/scripts/run_mutants_tb.py`` and the power
checkers' planted faults stay as they are and are not among the 30).

Drawing. ``bash dv/scripts/draw_mutants.sh 20261219 200`` on commit ``ed9f045`` (the output is
``dv/mutants/draw.txt``): ``dv/scripts/mutant_lines.py list`` gives every candidate logic line of
``rtl/**/*.v`` (7,589: continuous and procedural assignments, ``if`` conditions, case selectors
and items; not comments, blank lines, declarations without an initialiser, parameters, port
lists, instance connections, ``for`` headers, reset tests, elaboration checks or the macro
models of ``rtl/common/tech``); ``shuf -n 200`` with a random source made from the seed
(AES-256-CTR of a zero stream keyed by it, the seeded source of the GNU coreutils manual; a
``yes <seed>`` source repeats one byte pattern and leaves the list nearly in file order) draws
200; the pick rule then walks them in drawing order and takes the first 15 control and 15 data
lines whose text occurs once in their file (6 passed over: 4 texts not unique, 2 control lines
after the 15th). Control: a condition, or an assigned name that is a state, handshake,
counter, pointer, select or enable term (the name list is in ``mutant_lines.py``). The rule
classes some lines by name only: ``advance`` (M06) and ``cur_v`` (M13) of the list executor
are data by the rule though they act as control. ``rtl/psfp`` did not exist on ``ed9f045``;
``rtl/tsel``, ``rtl/rxcls`` and ``rtl/stats`` were drawn as they were there.

Mutation, one of a fixed set per line: INV (invert a condition or value), SWAP (``&&`` and
``||``), OBO (off by one on a constant, compare or bit index; the next code or register for a
case label), DROP (drop a term), STUCK (stuck at a constant: an enable, a valid or a reset
value). The run finds each line by its old text, which must occur exactly once in the file
(else the row fails as cannot-apply); the drawn line number is kept for reference.

Classification. KILLED: the test's log holds ``TEST FAILED`` (scoreboard, check or cycle
watchdog) or a failed assertion. A build error, a missing log, a crash without a verdict, the
runner's wall-clock limit (900 s) or text that cannot be applied fails the row and is never a
kill. SURVIVED fails ``make mutants`` unless the row is EQUIVALENT (an eqy proof, run by the
target, that passes) or WAIVED (with its reason; at most two). Each row's outcome is compared
with its result column; a mismatch fails. Where a mutant hangs a top-level test, the row gives
a tighter ``+WATCHDOG`` (the top-level watchdogs of 4 to 20 million core cycles take far longer
than the 900 s limit at the simulation speed of a shared machine: ``sensor_loopback_10g``
simulates 109 us in 16 s, its watchdog is 51 ms); ``make mutants`` then also runs the
unmutated tree with the same plusargs (``BASE-<test>``), which must pass.

Configuration: the sensor port (the smallest shipped configuration) unless the line exists only
in the gateway; unit benches where the unit has one (the stats bench with ``NUM_CLASSES=2``, the
sensor port's count). M28 (``vg_ram_sp`` bank decode) exists only in memories of more than one
256x256 macro, which only the gateway's buffers use; ``common_ram_sp`` covers those mappings.

Results of the runs recorded in commit a5a6851 (each row run by ``make mutants`` on its own,
in lanes of one
or two mutants at a time on a machine shared with other builds at a load of 17 to 25 on 8
cores; seed 1 each): 29 KILLED, 1 WAIVED (M19), 0 EQUIVALENT, 0 SURVIVED; 21 of the 29 kills
by a scoreboard or check (``TEST FAILED``), 5 by a failed assertion, 3 by the cycle watchdog
(with the rows' ``+WATCHDOG``), and the unmutated runs ``BASE-sensor_loopback_10g`` and
``BASE-fc_sensor_granted_10g`` pass. A row was run on the tree as it was at its run; the
test files changed after some rows had run (the preemption test package, the statistics
bench's over-rate phase, the flow-control refresh hold, the TX-path head-length check) gained
only cases and checks that the earlier rows' tests do not run or that are off by default.

What the first choice of test missed, and what kills the mutant now:

* M01 (``vg_rxmac_fcs``, link-bad event stuck off): survived ``sensor_preempt_10g``, which has
  no link failure during a reassembly. New test ``sensor_preempt_rx_errors_10g``, the cases of
  ``preempt_rx_errors_25g`` on the sensor port (RX MAC page, "Merge and reassembly": a link-bad
  event discards an open reassembly): the fragment after the hi_ber arrives at the host.
* M02 (``vg_txq_qmgr``, head-valid default inverted): survived ``tx_sensor_10g`` and
  ``fc_sensor_granted_10g``. Its effects are one cycle of wait on a grant that finds the head
  invalid and ``txq_q_head_len`` all ones on every other cycle; a link-table write it skips at a
  return leaves an entry that, in the returns these tests make, still names the right frame
  (reasoned from the queue manager, not checked). New check ``vg_txp_headlen_check`` (interfaces
  page, "txq and tsel": all ones only for a cut-through frame of unknown length), run by the new
  test ``tx_sensor_headlen_10g``: a known head length may become all ones only after a grant of
  its class.
* M14 (``vg_stats_regs``, any other write clears ``STATS_OVF_COUNT``): survived the over-rate
  phase, which wrote ``STATUS`` and the counter before reading either. The phase now reads the
  counter after the write of ``STATUS`` (register map, RC: cleared by a write of the counter);
  new test ``stats_overrate_2cls`` (the sensor port's two classes).
* M16 (``vg_rxcls_wctx``, class of a drop event decided on the first line taken from the
  previous frame): survived ``sensor_stats_top_10g`` (no per-class drop there); killed by the
  existing ``fc_sensor_tx_xoff_10g`` (per-class tail-drop counters against the frames missing
  at the host).
* M17 (``vg_txfr_fc``, refresh timer enable inverted): survived ``fc_sensor_tx_xoff_10g``, whose
  XOFF episodes all end before one refresh interval (no refresh frame on the product either).
  New test ``fc_sensor_tx_refresh_10g``: XOFF held three refresh intervals, at least two
  refreshes (the product sends 3, longest gap 30.8 us for the 30.7 us interval).
* M22 (``vg_stats``, idle counter reset inverted): not run on ``stats_rmw_2cls``, whose bench
  leaves the idle flag unconnected; killed by ``sensor_pwr_gate_idle_10g`` (the statistics gate
  must close in an idle gap).
* M23 (``vg_txfr_ptp_add``, CRC correction start value): no existing sensor-port test sends a
  one-step frame (not run against one). New registration ``sensor_ptp_onestep_10g`` of
  ``ptp_onestep_10g`` on the sensor port.
* M30 (``vg_rxmac_asm``, respond decode without the valid): survived ``sensor_preempt_10g``,
  which runs its merges with ``VERIFY_DIS`` or without receiving a respond; killed by
  ``sensor_pwr_mix_10g`` (``MM_RESPOND_RX`` against the respond mPackets of the loopback).
* M10, M15, M21: the first runs of M10 (``tx_sensor_10g``) and M15 (``sensor_loopback_10g``)
  hung until the runner's 900 s limit (a failure, not a kill); with ``+WATCHDOG`` (500,000
  cycles for ``sensor_loopback_10g``, which passes in about 42,600; 1,000,000 for
  ``fc_sensor_granted_10g``) the cycle watchdog fails them.
* M19 (``vg_tsu_txts``, time-out hit without the entry match): WAIVED. The line acts only when
  the oldest marked TX timestamp entry times out after a lost PCS TX timestamp record; the PCS
  transmit page shows that a record is lost only with marked blocks less than about 6 PMA
  cycles apart, which frames of 64 octets or more do not give, so no top-level stimulus reaches
  it, the time-stamping unit has no unit bench, and ``vg_ts_checker`` fails any completion with
  ``NO_RECORD``. A tsu unit bench that drops records would cover it; not written.
* M08: its first run did not build, because the copy took a test file that was being edited
  in the working tree at that moment (``make mutants`` copies the working tree, tracked and
  untracked files); run again, killed.

Wall time. No single run of all 30 rows was made: the rows ran in parts as above. The sum of
the rows' own times (copy, build and run) is 6,969 s, about 58 min for two lanes
(``VG_JOBS=2``) at that load; the 19 top-level rows took 179 to 464 s each to build and run
there (build about 100 CPU seconds each with ccache for the runtime objects, runs 490 CPU
seconds in all). Estimate for ``VG_JOBS=8`` on an idle 8-core machine (about 3,200 CPU seconds
of builds and runs in all, the longest row about 5 minutes): 7 to 12 minutes, after ``make
test`` in ``.ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 7 26 22

   * - id
     - file (drawn line)
     - class
     - rule
     - test
     - result (seed 1)
   * - M01
     - ``rtl/rxmac/vg_rxmac_fcs.v`` (409)
     - data
     - STUCK
     - ``sensor_preempt_rx_errors_10g``
     - KILLED: unexpected frame len 700 cls 1 ...
   * - M02
     - ``rtl/txq/vg_txq_qmgr.v`` (378)
     - control
     - INV
     - ``tx_sensor_headlen_10g``
     - KILLED: assertion of ``vg_txp_headlen_check.sv``
   * - M03
     - ``rtl/rxra/vg_rxra_wr.v`` (360)
     - control
     - STUCK
     - ``rxra_ppm``
     - KILLED: 4 mismatches (25G+ 1, 25G- 1, 10G+ 1, 10G- ...
   * - M04
     - ``rtl/pcs_tx/vg_pcs_tx.v`` (105)
     - control
     - DROP
     - ``pcs_tx_line``
     - KILLED: assertion of ``vg_pcs_tx_sva.sv``
   * - M05
     - ``rtl/rxmac/vg_rxmac_rs.v`` (260)
     - control
     - OBO
     - ``sensor_preempt_10g``
     - KILLED: RX tail drops of class 0 (frames missing at ...
   * - M06
     - ``rtl/tsel/vg_tsel_gcl_exec.v`` (215)
     - data
     - SWAP
     - ``sensor_gcl_sched_10g``
     - KILLED: GCL_LATE ...
   * - M07
     - ``rtl/rxra/vg_rxra_wr.v`` (268)
     - control
     - SWAP
     - ``rxra_ppm``
     - KILLED: 2 mismatches (25G+ 1, 25G- 0, 10G+ 1, 10G- ...
   * - M08
     - ``rtl/rxmac/vg_rxmac_fcs.v`` (270)
     - data
     - DROP
     - ``sensor_preempt_10g``
     - KILLED: RX tail drops of class 0 (frames missing at ...
   * - M09
     - ``rtl/txfr/vg_txfr_sched.v`` (345)
     - data
     - INV
     - ``sensor_stats_top_10g``
     - KILLED: TXA[5] (0x428) = 0, model 9 (+ up to ...
   * - M10
     - ``rtl/txq/vg_txq_flist.v`` (88)
     - data
     - INV
     - ``sensor_loopback_10g``, ``+WATCHDOG=500000``
     - KILLED: cycle watchdog
   * - M11
     - ``rtl/txfr/vg_txfr_regs.v`` (113)
     - control
     - OBO
     - ``sensor_apb_regs``
     - KILLED: read 0x7034: PSLVERR 1, expected ...
   * - M12
     - ``rtl/stats/vg_stats_regs.v`` (154)
     - control
     - STUCK
     - ``stats_rmw_2cls``
     - KILLED: 1 ...
   * - M13
     - ``rtl/tsel/vg_tsel_gcl_exec.v`` (267)
     - data
     - STUCK
     - ``sensor_gcl_sched_10g``
     - KILLED: window 50068001450..50068005450 ns of gates 02: ...
   * - M14
     - ``rtl/stats/vg_stats_regs.v`` (249)
     - control
     - INV
     - ``stats_overrate_2cls``
     - KILLED: 1 ...
   * - M15
     - ``rtl/txmm/vg_txmm.v`` (389)
     - control
     - SWAP
     - ``sensor_loopback_10g``, ``+WATCHDOG=500000``
     - KILLED: cycle watchdog
   * - M16
     - ``rtl/rxcls/vg_rxcls_wctx.v`` (291)
     - data
     - INV
     - ``fc_sensor_tx_xoff_10g``
     - KILLED: RX tail drops of class 0 (frames missing at the ...
   * - M17
     - ``rtl/txfr/vg_txfr_fc.v`` (130)
     - control
     - INV
     - ``fc_sensor_tx_refresh_10g``
     - KILLED: refresh hold: 0 refreshes in three refresh ...
   * - M18
     - ``rtl/pcs_rx/vg_pcs_rx_gbx.v`` (88)
     - control
     - INV
     - ``pcs_rx_lock``
     - KILLED: 37 mismatches (25G 18, 10G ...
   * - M19
     - ``rtl/tsu/vg_tsu_txts.v`` (311)
     - data
     - DROP
     - ``sensor_ptp_cpl_10g``
     - WAIVED (see above)
   * - M20
     - ``rtl/rxmac/vg_rxmac_rs.v`` (405)
     - control
     - STUCK
     - ``sensor_loopback_10g``
     - KILLED: assertion of ``vg_if_rxm_sva.sv``
   * - M21
     - ``rtl/txq/vg_txq_qmgr.v`` (316)
     - control
     - STUCK
     - ``fc_sensor_granted_10g``, ``+WATCHDOG=1000000``
     - KILLED: cycle watchdog
   * - M22
     - ``rtl/stats/vg_stats.v`` (311)
     - control
     - INV
     - ``sensor_pwr_gate_idle_10g``
     - KILLED: gate STATS still running at the end of an idle ...
   * - M23
     - ``rtl/txfr/vg_txfr_ptp_add.v`` (190)
     - data
     - OBO
     - ``sensor_ptp_onestep_10g``
     - KILLED: line frame id=150 len=64 cls=0 smd=d5 st=0000 ...
   * - M24
     - ``rtl/stats/vg_stats.v`` (166)
     - data
     - INV
     - ``stats_rmw_2cls``
     - KILLED: 24 ...
   * - M25
     - ``rtl/rxcls/vg_rxcls_egr.v`` (299)
     - control
     - INV
     - ``rx_sensor_10g``
     - KILLED: assertion of ``vg_if_axis_rx_sva.sv``
   * - M26
     - ``rtl/common/vg_cdc_pulse.v`` (60)
     - data
     - STUCK
     - ``common_cdc_pulse``
     - KILLED: 324500 errors (see ERROR ...
   * - M27
     - ``rtl/fec/vg_fec_dec_trap.v`` (207)
     - data
     - INV
     - ``fec_dec``
     - KILLED: 342 ...
   * - M28
     - ``rtl/common/vg_ram_sp.v`` (142)
     - data
     - OBO
     - ``common_ram_sp``
     - KILLED: 40828 errors (see ERROR ...
   * - M29
     - ``rtl/pwr/vg_pwr_qseq.v`` (202)
     - data
     - SWAP
     - ``pwrunit_qseq``
     - KILLED: assertion of ``vg_pwr_qseq_sva.sv``
   * - M30
     - ``rtl/rxmac/vg_rxmac_asm.v`` (92)
     - data
     - DROP
     - ``sensor_pwr_mix_10g``
     - KILLED: gate TXQ_CORE still running at the end of an ...

Not covered yet
---------------

These features of the specification have no test:

* Frame preemption: the parts listed under "Frame preemption" as not checked (the selector's
  hold request with traffic, a gate closing during a fragment, MAC control frames between
  fragments, cut-through express latency).
* 802.1Qbv gate control list, 802.1Qav credit-based shapers and the guard band: the parts
  listed under "Scheduling" as not checked.
* 802.3x PAUSE and 802.1Qbb PFC: the parts listed under "Flow control" as not checked. The
  Scapy PFC frame set is only read and its FCS checked (the flow-control tests build their
  frames with ``vg_fc_model``).
* IEEE 1588 time stamping: the parts listed under "Time stamping" as not checked.
* Statistics ("Statistics" above): no top-level test sends merge, time-stamp, MAC control
  (PAUSE, PFC) or queue-limit traffic, so those counters are checked at the top level only to
  read 0; the unit test covers them from records. The snapshot and clear-on-read of the STATS
  window run only in the unit test. The statistics mutants of the campaign table (M12, M14, M22,
  M24; "Mutation campaign") are killed by unit and power tests, none by a top-level statistics
  test.
* Clock gating and quiesce: the parts listed under "Power" as not checked.
* BASE-R FEC: no check against the Annex 74A example vectors; the statistics counters of the
  frames dropped after uncorrectable FEC blocks, the interrupt cause FEC_UNCORR and
  ``IRQ_PENDING``/``irq`` for the FEC causes, ``N_GOOD``/``M_BAD`` other than their reset
  values at the top level (only in ``fec_dec``), a change of ``ERR_IND_EN`` or ``BYPASS_CORR``
  next to a FEC block with errors, bypass at the top level, FEC with +-100 ppm outside the
  timestamp tests, FEC with preemption, flow control or clock gating, and the uncorrectable,
  lock and reset modes on the gateway at 10G (run on the sensor port only) are not tested.
* Formal: ``make formal`` (run by ``.ci/run``) proves the synchronous FIFO, the asynchronous
  FIFO with both clocks free, the skid buffer, one clock-gate enable register, the quiesce
  sequencer, the selector's grant decision (``vg_tsel`` with its context FIFOs, 8 classes), the
  credit-based shapers (1 and 4 shapers) and the TX free list's page accounting (unbounded at 4
  pages, bounded to 20 cycles at 8; the shipped 32 and 256 pages are not proved); see
  ``dv/formal/README.rst`` for each proof's assumptions, engine, depth and planted faults. No
  proof covers the RX classifier's page manager or the gate control list.
* Coverage: ``make coverage`` runs in CI on the runs of ``make test`` ("Cover points"); its
  results are under "Coverage results".
