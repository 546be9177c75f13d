# Volga-MAC

A 10/25 Gb/s time-sensitive Ethernet MAC with a 10GBASE-R / 25GBASE-R 64b/66b PCS, for the zonal
gateways and camera aggregation ports of an automotive SoC. Hand-written Verilog-2005 RTL, a
class-based SystemVerilog testbench under Verilator, documents in reStructuredText, ASAP7 as the
target library.

```
 host TX AXI4-S ─► txq ─► tsel ─► txmm ─► txfr ─► pcs_tx ─► PMA TX (64-bit words)
  (clk_host)      queues   GCL,    merge,  CRC,     encode, FIFO,
                  SRAM     CBS     cuts    SMD, DIC scramble, gearbox
 host RX AXI4-S ◄─ rxcls ◄──── rxmac ◄──── rxra ◄──── pcs_rx ◄── PMA RX (64-bit words)
  (clk_host)      filter,      SFD, FCS,   FIFO,      gearbox, lock, BER,
                  queues SRAM  runt/jabber idle +/-   descramble, decode
 APB4 ─► pwr (APB slave, register bridge, global registers, interrupt, clock-gate controls,
              quiesce sequencer) ─► irq, quiesce accept/deny, wake; 9 gated unit clocks
 tsu (PTP clock, timestamps, completions ─► cpl AXI4-S, PPS, capture) ─► tsel, txfr, rxmac
 stats (every per-frame counter: events of txq, txmm, txfr, tsu, rxmac, rxcls)
```

## Features in this release

Built and exercised by the tests named in the results table:

- Host TX and RX AXI4-Stream (128-bit gateway, 64-bit sensor port; either width with either
  buffer size), TDEST = class, TUSER with timestamp command, ID and abort (TX) and RX status
  and timestamp (RX); timestamp completion stream.
- TX queue manager: paged shared SRAM packet buffer, per-class descriptor lists,
  store-and-forward and cut-through for express classes, two read contexts (express and
  preemptable) with prefetch FIFOs, abort, oversize and queue-limit drops, frame-tail discard
  after a datapath reset; a per-class host TX space status port (`host_tx_space`) for a host
  DMA that keeps a paused class from blocking the host stream (no test of its own yet).
- Transmission selector: IEEE 802.1Qbv gate control list (admin and operational banks behind
  the RAM wrappers, switch at a PTP time, base time in the past resolved without a divide,
  cycle time extension, Set-And-Hold-MAC / Set-And-Release-MAC with hold and release
  advance), length-aware guard band for every class in parallel (a preemptable frame counts
  whole unless a Set-And-Hold-MAC entry of the list raises the hold early enough before its
  gate's close for the merge to cut it inside the window; no result registered before a stop
  of the selector's clock is used after it), IEEE 802.1Qav credit-based
  shapers, strict priority, pause mask, class-to-MAC map with per-context in-flight tracking
  (frames of a class are never reordered when it changes MAC).
- TX MAC merge (IEEE 802.3 Clause 99): preemption cuts on word boundaries under both
  fragment-size rules, addFragSize, SMD-S/SMD-C and fragment count, verify/respond state
  machine (restarted by a link failure; verify and respond wait for no express frame ready),
  hold and release, MAC control frames ahead of express data; no frame of a paused class
  starts on either MAC (a granted frame not yet started goes back to its queue).
- TX framer: 64-bit parallel CRC-32 with one context per MAC, FCS and mCRC, SMD-C
  continuation preambles, padding, /S/ on lane 0 or 4, deficit idle count, /T/, /E/, RS fault
  reaction; PAUSE/PFC generator (register request, automatic XOFF/XON with refresh);
  timestamp requests, the one-step correctionField update for Layer-2 PTP (residence from the
  ingress time in the header's reserved field, modulo one second) and one-step origin of a
  Sync (originTimestamp).
- PCS transmit and receive per Clause 49 at 10G and 25G: every block format, error-block
  substitution, scrambler, scrambled-idle test pattern, 66:64 and 64:66 gearboxes with slip,
  block lock, BER monitor with register threshold and timer, decoder, counters; a per-word
  link bit carried with the words to the RX MAC.
- RX rate adapter: idle-column deletion and insertion, sequence ordered-set deletion, RS
  link-fault state machine, frame state closed by a loss of the link.
- RX MAC and merge: alignment, SFD and every SMD, FCS and mCRC per MAC, fragment-count
  check, reassembly with error discard (the host never sees a byte of a discarded frame),
  runt, jabber, oversize on the reassembled frame, link loss mid-frame, verify/respond
  detection, PAUSE/PFC decode with per-class quanta timers (a good control frame acts on
  either MAC), RX timestamp capture.
- RX classifier and buffer: 16-entry unicast table, 256-bin multicast hash, broadcast,
  promiscuous, VLAN PCP map (0x8100, 0x88A8 outer), per-class queues with tail drop,
  preemptable write context with discard, per-class XOFF/XON levels, strict-priority egress.
- Time-stamp unit: PTP clock (48-bit seconds, 30-bit ns, 32-bit fraction) with frequency
  trim, atomic step and set, latched read, PPS output, capture input; TX two-step and
  one-step timestamps and RX timestamps compensated for FIFO depth and gearbox phase;
  completion FIFO with overflow flag, counter and interrupt.
- Statistics unit: every per-frame counter of the block (RMON, per-class, merge, flow-control
  and drop counters) of 64 bits in 1R1W SRAM, two read-modify-write pipes per direction with
  same-address forwarding, clear-on-read, copy-on-write snapshot, counter reset sweep and the
  clear of every counter after a datapath reset with events counted during it, event
  FIFOs with overflow count and interrupt. The unit windows keep status and the counters that
  are not per frame.
- Power: nine unit clocks gated through the clock-gate wrapper (TX queue host and core sides,
  selector except its gate control list, merge, framer, RX MAC except its quanta timers, RX
  classifier core and host sides, statistics) with registered idle flags, a programmable
  hold and wake terms (host TVALID, RX start of frame from the rate adapter, ready-to-send
  classes, flow-control changes, verify/respond events held in an ungated register,
  register accesses, statistics events); interfaces into a closed unit show not-ready; the
  RS fault reaction runs in an ungated stage after the framer, so a port without link gates
  and quiesces too; `dft_cg_test_en` forces every gate open. Quiesce sequencer with
  the four-phase request/accept/deny handshake, drain at frame boundaries within a bound of
  one maximum frame time plus 100 core cycles, deny reasons, wake on RX activity or a
  register write, interrupt causes.
- Flow control: worked threshold examples per configuration (`doc/integration.rst`, "Flow
  control"), applied by the driver's `vg_fc_setup`, with which the flow-control tests see no
  tail drop of the lossless class.
- APB4 register access with PSLVERR (undefined, unaligned, locked, out-of-range lengths),
  configuration lock, level interrupt with cause and mask; register path reset from both the
  host and core resets, each domain's copy asserted and released on its own clock, so a
  register write under a host reset is taken whole or not at all.
- Resets: each of the four resets acts at once in its own domain; another domain's reset and
  `MAC_CTRL.SOFT_RST` are asserted and released on each domain's clock, so the host-stream
  handshakes and the register bus change only just after their clock's edges (integration
  guide, "Resets"; `make test-tx_reset_async`).

Built in this release, with its unit and top-level tests (figures below the results table):

- BASE-R FEC (IEEE 802.3 Clause 74) in both configurations (`HAS_FEC`), switched on per
  direction by register: encoder in the TX PMA domain (transcoding, parity as a parallel LFSR,
  PN-2112, no added latency), decoder in the RX PMA domain (FEC block lock with n and m in
  registers, syndrome 64 bits per cycle, burst search of 128 windows per cycle, correction of
  every burst of up to 11 bits, error indication, bypass of correction; the lock that the PCS
  follows covers only blocks of the locked candidate for every `N_GOOD`), corrected and
  uncorrected block counters, two interrupt causes, timestamp compensation
  (`doc/uarch/fec.rst`).
- Per-stream filtering and policing (IEEE 802.1Q, from 802.1Qci) in both configurations, unit
  `rtl/psfp` beside the RX classifier (`doc/uarch/psfp.rst`): stream identification by the
  IEEE 802.1CB null and source MAC and VLAN functions (32 / 8 entries compared in parallel),
  stream filters (32 / 8) with handle and priority wildcards, maximum SDU size and
  StreamBlockedDueToOversizeFrame, stream gates (8 / 2) with their own admin and operational
  lists (16 / 8 entries) switched at ConfigChangeTime through list modules shared with the
  selector (`rtl/common/vg_gcl_*`), IPV class override, closed-due-to-invalid-RX and octet
  limits, MEF 10.3 two-rate three-colour flow meters (16 / 4, colour-blind and -aware,
  coupling, DropOnYellow, MarkAllFramesRed, DEI set on passed yellow frames), the six stream
  filter counters per filter in the statistics unit (window 0xD000), two interrupt causes,
  atomic table writes; the datapath reset stops every stream gate list and clears its status,
  operational values and closed states (the configuration is kept); 6 core cycles added to
  the RX path.

## Configurations

| parameter       | gateway (`vg_tsn_mac_gateway`) | sensor port (`vg_tsn_mac_sensor`) |
|-----------------|--------------------------------|-----------------------------------|
| host data width | 128                            | 64                                |
| classes         | 8                              | 2                                 |
| TX / RX buffer  | 64 KB / 64 KB                  | 4 KB / 4 KB                       |
| GCL entries     | 256                            | 8                                 |
| shapers         | 4                              | 1                                 |
| speeds          | 10G and 25G                    | 10G                               |

## Build and test

The test command (what `.ci/run` calls after installing its packages):

```
make lint test elab formal
make coverage COV_REUSE=1
make mutants
```

- `make lint`: Verilator `-Wall` and slang on both configurations (waivers with reasons in
  `lint/verilator.vlt`), Verible format check of the RTL, register header check, docutils check of
  `doc/`.
- `make test`: every registered unit and top-level test on fixed seeds, with assertions on and
  random initial state; closes with `N passed, N failed`. `make test-<name>` runs one test;
  `make list-tests` lists them. Every test on `tb_vg_top` (top, RX path, flow control,
  preemption, power) shares one build per configuration through one test package (33 benches
  in all, 47 before; `dv/tests/README.rst`, "Top-level benches"); every bench is built with
  coverage (1.42 times the CPU time of a run without, measured on `ptp_ts_25g`, commit ded1187).
- `make elab`: Yosys (`read_slang`) elaborates both configurations and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make formal`: every SymbiYosys task in `dv/formal` (synchronous FIFO, asynchronous FIFO
  with both clocks free, skid buffer, one clock-gate enable register, the quiesce sequencer,
  the selector's grant decision, the credit-based shapers, the TX free list's page accounting;
  `dv/formal/README.rst`), task by task; an undecided proof fails. Closes with `N passed, N
  failed`.
- `make coverage`: every bench of `make test` is built with `--coverage-line --coverage-user`
  and each run writes its coverage data file; `make coverage COV_REUSE=1` merges the data of
  the passing runs of the last `make test` (every unit and top-level test, both
  configurations) with `verilator_coverage` and checks RTL line and branch coverage of `rtl/`
  (90 % each over the whole of `rtl/`; the per-unit figures are printed and not checked
  against it; exclusions in `dv/coverage/exclusions.txt`), the test
  plan's covergroup cover points and the corner-case cover properties
  (`dv/coverage/vg_cov_corner.sv`); closes with `N passed, N failed`. Without `COV_REUSE=1`
  it runs every test first. Definitions in `doc/testplan.rst`, "Cover points".
- `make mutants`: the mutation campaign of `dv/mutants/mutants.tsv` (30 deliberate one-line
  RTL faults drawn by `dv/scripts/draw_mutants.sh`, each applied to a copy of the tree under
  `build/mutants`, never to the product, and run against the test named in its row);
  one `PASS`/`FAIL` line per mutant, closing with `N passed, N failed` (doc/testplan.rst,
  "Mutation campaign"). `.ci/run` runs it after `make test`.

Outside CI (each fails when it cannot run; see `syn/README.rst` and `doc/testplan.rst`):

- `make synth` (`CFG=sensor` for the sensor port): flow synthesis and OpenSTA at the slow
  corner on the synthesized netlist.
- `make pnr`: the OpenROAD flow on the sensor-port configuration, unit by unit (`BLOCKS`, for
  example `make pnr BLOCKS=rxra`), ending with one table of the blocks (`syn/README.rst`).

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys, Python 3 with docutils and Scapy,
zlib. `.ci/run` installs the Debian and PyPI packages; the EDA tools come with the machine.

## Measured results

Gateway configuration at 25G unless a row says otherwise. Each figure is printed by the test
as a `METRIC` line (`doc/testplan.rst` lists them all). Each figure names the commit whose
RTL it was measured on. The figures marked 2dc065c were checked against the logs of one run
of `.ci/run` on a clean clone of commit 2dc065c, on an 8-core machine; the RTL has changed
since, and figures that name another commit were not re-measured there. The `.ci/run` of
commit 275415f (the RTL of a1ee19e) ran every test again and passed them except the
two known issues below; its logs give figures close to those of the table but not the same
in every row (for example quiesce accept 199 / 217 of 293 and 522 of 581, `tx_linerate_util`
0.99997 / 1.00000, express start max 38.80), and only the rows that name it were taken from
it. The synthesis figures are from `make synth` on the RTL of commit a043eed (gateway) and
`make synth CFG=sensor` on the RTL of commit 655d32d (sensor port).

| figure | measured | target | make target |
|---|---|---|---|
| TX line, back-to-back 64..9216-octet frames, all 8 classes | `tx_linerate_util` 0.99999 / 1.00000, `tx_ipg_avg_octets` 11.998 / 11.998 octets (seeds 1, 2; `.ci/run` of 2dc065c) | full line rate, 12-octet average IPG | `make test-tx_linerate_25g` |
| TX line with the gate control list running (12 entries of 1 to 2000 ns, all gates open), the guard band active and four shapers at an idleSlope of the port rate, back-to-back 64..9216-octet frames | `tx_linerate_util` 1.00001, `tx_ipg_avg_octets` 11.998 octets, `GCL_LATE` 0 (seed 1; `.ci/run` of 2dc065c) | full line rate, 12-octet average IPG | `make test-tx_linerate_sched_25g` |
| RX to host with TX running, every filter outcome, 64..9216 octets | `rx_linerate_util` 1.000, host RX 24.67 Gb/s (`.ci/run` of 2dc065c) | no loss at full line rate | `make test-rx_linerate_25g` |
| TX and RX at once through the SerDes loopback | `tx_line_avg_ipg` 12.000 octets, `tx_line_utilization` 100.0 %, host RX 24.11 Gb/s (`.ci/run` of 2dc065c) | full line rate both ways | `make test-loopback_linerate` |
| PCS blocks per block slot at 25G, TX and RX | 1.00000 / 1.00000 (seeds 1-3; `.ci/run` of 2dc065c) | 1 | `make test-pcs_linerate_25g` |
| Cut-through express latency, first beat taken to first 66-bit block at the PMA interface, clock gating on as the driver's `vg_init` sets it (`PWR_CG_EN` every gate, `PWR_CG_HOLD` 0x10), each frame into an idle port with every gate closed, `TXQ_CT_THRESH` one buffer line | max 29.14, min 27.30, avg 28.20 core cycles (seed 1, 120 frames); seeds 2 and 3 run apart: max 29.20, 29.10 (the run recorded in commit 0eac826, on its RTL with another branch merged, not a commit; seed 1's max again on commit bc1c6c9) | at most 32 core cycles | `make test-tx_ct_latency_cg_25g` |
| The same with gating off (reset settings) | max 28.99 / 29.08 / 29.29 core cycles (3 seeds; seed 1 in the run recorded in commit 0eac826, on its RTL with another branch merged; no record names the commit of seeds 2 and 3) | at most 32 core cycles | `make test-tx_ct_latency` |
| Express start while a 1518-octet preemptable frame is on the line, every word offset of the preemptable frame (store-and-forward express, `ADD_FRAG_SIZE` 0) | `preempt_express_latency_cycles` min 27.3, avg 30.6, max 38.8 core cycles; `preempt_offsets_reached` 191/191 (seed 1; `.ci/run` of 2dc065c) | within 40 core cycles | `make test-preempt_latency_25g` |
| TX two-step timestamps against the SerDes model, all 32 gearbox phases, 100 ppm | 25G 0.683, 10G 0.685, sensor port 10G 0.686 core cycles worst; completions 0.676 / 0.611 (`.ci/run` of 2dc065c) | within one core cycle | `make test-ptp_ts_25g`, `make test-ptp_ts_10g`, `make test-sensor_ptp_ts_10g`, `make test-ptp_cpl_25g` |
| TX phase-record return with back-to-back 64-octet frames, all two-step, every TX gearbox phase (runs of commits e38f35f to dba148d, on the RTL of ed9f045; not of `.ci/run`) | worst return 8 core cycles at 25G, 12 at 10G (PMA -100 and +100 ppm; slot 41); PCS TX FIFO write-side level of a marked block at most 10 / 9 blocks (25G, -100 / +100 ppm), 11 (10G); closest marked pops 9 core cycles at 25G, 24 at 10G (back to back); timestamps 0.691 / 0.684 (25G), 0.686 / 0.689 (10G) core cycles worst; every record presented 42 cycles after its pop | return within the slot; timestamps within one core cycle | `make test-ptp_ts_ret_25g`, `make test-ptp_ts_ret_pma_fast_25g`, `make test-ptp_ts_ret_10g`, `make test-ptp_ts_ret_pma_fast_10g` |
| RX timestamps against the SerDes model, all 66 bit offsets and 64 RX word phases, 100 ppm | 25G 0.660, 10G 0.685, sensor port 10G 0.665 core cycles worst (`.ci/run` of 2dc065c) | within one core cycle | the same |
| One-step updates (residence modulo one second from the reserved-field ingress time, Sync origin), the same frame's completion and zlib FCS | 25G 0.849 / 0.761 (seeds 1, 2), 10G 0.843 core cycles worst; 142 / 134 / 140 updated frames each equal to the model's frame for its completion (29 / 27 / 30 origin Syncs, 39 / 44 / 72 with egress below ingress across a seconds boundary; `.ci/run` of 2dc065c) | within one core cycle | `make test-ptp_onestep_25g`, `make test-ptp_onestep_10g` |
| First one-step timestamp after each kind of datapath reset at 10G (power-on, soft reset, each external datapath reset), alone or behind a first two-step frame (runs of the change's branch at commit 7676795, before its merge in 91e6c0e) | worst 2.111 / 1.141 ns (gateway, seeds 1, 2), 1.248 / 1.914 ns (sensor port); `ts_tx_err_max` 0.827 / 0.722 and 0.689 / 0.783 core cycles | within one core cycle | `make test-ptp_onestep_reset_10g`, `make test-sensor_ptp_onestep_reset_10g` |
| One-step timestamps with BASE-R FEC, the /S/ block at all 32 FEC block positions (runs of the change's branch at commit 7676795, before its merge in 91e6c0e) | 10G 0.820 (gateway), 0.875 (sensor port) core cycles worst; 25G 1.304 (-3.338 ns at positions 20 and 21, the k = n case of the 25G estimate: within one core cycle plus the one-step completion's dropped fraction of a nanosecond) | within one core cycle (plus the dropped fraction) | `make test-ptp_onestep_fec_10g`, `make test-sensor_ptp_onestep_fec_10g`, `make test-ptp_onestep_fec_25g` |
| PTP clock steps and sets: about 327 steps of both signs with and without a borrow or carry, offsets at both ends of their range, the clock at both ends of the second (runs of the change's branch at commit 7676795, before its merge in 91e6c0e) | every cycle's time equal to the clock model | exact | `make test-ptp_step_25g`, `make test-sensor_ptp_step_10g` |
| Express start behind a 1518-octet preemptable frame in the other modes, every word offset (seed 1 each) | cut-through express, from the first beat: min 27.44, avg 30.73, max 38.13 core cycles (offset 153, where the frame is left uncut); `ADD_FRAG_SIZE` 1 / 2 / 3 (store-and-forward): max 39.09 / 47.33 / 55.09, every step at least 1.18 cycles inside the bound of its offset (`.ci/run` of 2dc065c) | 40 core cycles (cut-through); 40 plus the words of the longer minimum fragment not yet sent (`ADD_FRAG_SIZE` 1 to 3) | `make test-preempt_latency_ct_25g`, `make test-preempt_latency_afs1_25g` .. `afs3_25g` |
| Express frame behind a verify or respond mPacket, swept over its start | verify max 32.58, respond max 35.59 core cycles; 18 and 6 steps waited behind the started mPacket (seed 1; `.ci/run` of 2dc065c) | 40 plus one verify mPacket with its gap (50.875) | `make test-preempt_vr_wait_25g` |
| TX line with preemption running (1200 frames, a third express, 218 cut) | `preempt_linerate_util` 1.00000 (fragment overheads and 12-octet IPG counted as used), no gap over 15 octets (seed 1; `.ci/run` of 2dc065c) | at least 0.999 | `make test-preempt_linerate_25g` |
| Verification restart on a link failure (lock loss, hi_ber, remote fault) and on `MERGE_EN` / `VERIFY_DIS` toggles, under preemption traffic | SUCCEEDED again at most 1333 / 1553 (25G) and 4178 / 3525 (10G) core cycles after the link returned (seeds 1 / 2), no cut before it; 6 frames ended with /E/ per run (5 to 6 of them seen suspended by the test), equal to `MM_LINK_ABORT`; smallest gap 9 octets (`.ci/run` of 2dc065c) | restart after every failure (IEEE 802.3 Clause 99) | `make test-preempt_link_25g`, `make test-preempt_link_10g` |
| Link-failure end of a suspended preemptable frame while express frames keep the line and the host writes (sensor port: a 1514-octet frame cut by 200-octet express frames, signal detect low 800 ns or fault ordered sets, then 1514-octet express; gateway at 10G and 25G), every bound checker on; and random failure moments and kinds (seeds 1 and 2), on the RTL of commit 655d32d | no gap in either read context; one aborting word with `txmm_pre_abort` and `txmm_pre_done` per ended frame (9 per seed), at most one more word of it taken, none presented after it; the merge at most 3 words ahead of `txfr_ready`; every buffer page back, `TX_CT_UNDERRUNS` 0 (seeds 1-3); random: 17 / 16 failures, 5 / 3 frames ended (sensor port), 17 / 22 and 7 / 9 (gateway 25G) | no checker fires on legal input; only the ended frame lost | `make test-sensor_preempt_link_disc_10g`, `make test-preempt_link_disc_10g`, `make test-preempt_link_disc_25g`, `make test-sensor_preempt_link_rand_10g`, `make test-preempt_link_rand_25g` |
| Pause of a preemptable class with frames granted and waiting behind express traffic, or suspended (PAUSE and PFC, gating off and on) | worst start of the paused class after the pause frame, PAUSE, gating off / on, seeds 1 and 2: 25G 3569, 3693 / 3631, 3445 bit times; 10G 3587, 3649 / 3525, 3649; sensor port 10G 3091, 3277 / 3091, 2905; PFC: no frame of the paused class started in its pause; the other preemptable class never blocked, every suspended frame resumed (`.ci/run` of 2dc065c) | 80 quanta (40,960 bit times) at 25G, 60 quanta (30,720) at 10G | `make test-fc_granted_25g`, `make test-fc_granted_10g`, `make test-fc_sensor_granted_10g` |
| Worst reaction to a received PAUSE / PFC (latest start of a paused class after the frame's last bit, at the PMA interfaces) | PAUSE 25G 3445 bit times (seeds 1, 2), 10G 4705 (`.ci/run` on the RTL of a20155d, not rerun); PFC 25G 3632 (seeds 1-3), sensor port PFC 10G 2843 (seeds 1, 2); sensor port mixed power test with preemption 3289 (seed 1; 3159 ns before the merge looked at the pause vector); the figures other than 10G PAUSE from runs on the RTL of 3cbc70b (commit 7074a30), not of `.ci/run` | 80 quanta (40,960 bit times) at 25G, 60 quanta (30,720) at 10G | `make test-fc_rx_pause_25g`, `make test-fc_rx_pause_10g`, `make test-fc_rx_pfc_25g`, `make test-fc_sensor_rx_pfc_10g`, `make test-sensor_pwr_mix_10g` |
| Lossless class with the integration guide's thresholds, host RX stalled | tail drops 0; fill 118 / 113 pages of 184 (gateway), 19 of 26 (sensor port) (`.ci/run` of 2dc065c) | no tail drop | `make test-fc_tx_xoff_25g`, `make test-fc_sensor_tx_xoff_10g` |
| Credit-based shaper bandwidth against idleSlope, line bits (worst class per phase, seed 1, on the RTL of 4d2fff4) | 25G: 64-octet 0.34 %, 128 0.24 %, 1518 2.5 %, 9216 2.6 %, mix 21.0 % (class 3 at 4 %, bound 52 %), gate phase 1.4 %; gateway 10G: 0.33 / 0.63 / 2.6 / 23.1 / 22.3 / 5.4 %; sensor port: 64 0.56 %, 128 0.03 %, 508 0.51 %, 1518 1.6 %, mix 0.94 %, gate 1.2 %; preempted classes: 25G 1518 1.6 %, 9216 1.5 %, mix 9.8 %, sensor port 508 0.34 %, 1518 2.2 %, mix 0.62 %; burst from hiCredit 3 frames as the model gives, credit held at hiCredit and -loCredit | within hiCredit + loCredit + one frame over the window (per class: 2.2 % to 261 % of idleSlope x W) | `make test-cbs_25g`, `make test-cbs_10g`, `make test-sensor_cbs_10g`, `make test-cbs_preempt_25g`, `make test-sensor_cbs_preempt_10g`, `make test-cbs_credit_25g` |
| Statistics initialization after a datapath reset (init bits, no sweep) | every counter equal to the model with events from the first cycles after the register reset and a soft reset (runs on the RTL of 8fe245f); `INIT_DONE` reads 1 from the second cycle after the release (with the init sweep, `.ci/run` of 2dc065c: the first status read with it set at most 91 / 92 core cycles after the release; not re-measured) | within 1,344 core cycles | `make test-stats_reset_25g`, `make test-sensor_stats_reset_10g` |
| Statistics at the worst legal event rate: 600 back-to-back received 64-octet PFC frames of every class, forwarded (RX pipe B), with back-to-back sent PFC frames of every class; a snapshot and a clear during a burst | every counter equal to the model, `STATS_OVF_COUNT` 0, `a_no_src_overflow` silent; snapshot done 161 and clear 166 core cycles after their command, inside the burst (seed 1, commit bc1c6c9) | every counter exact; no silent loss | `make test-stats_pfc_rate_25g` |
| Statistics under random traffic with snapshot and clear, and over-rate bursts | 113 counters equal to the model in every round; over-rate bursts counted (`STATS_OVF_COUNT`) and flagged (`.ci/run` of 2dc065c) | every counter exact; no silent loss | `make test-stats_overrate`, `make test-stats_rmw` |
| Clock gating: every gated clock off after the block goes idle (reset hold 16) | `cg_off_cycles_max` 30 / 29 core cycles (seeds 1, 2); sensor port 10G 29; one short received frame 30 (25G), 29 (10G), 30 (sensor port); receive-only traffic with `MERGE_EN` 34; with preemption, PFC and interrupt causes 34, sensor port 43 (seed 1, on the RTL of 3cbc70b, commit 7074a30); the others `.ci/run` of 2dc065c | within 64 core cycles | `make test-pwr_gate_idle_25g`, `make test-sensor_pwr_gate_idle_10g`, `make test-pwr_rev_rx1_25g`, `make test-pwr_rev_rx1_10g`, `make test-sensor_pwr_rev_rx1_10g`, `make test-pwr_rev_merge_rx_25g`, `make test-pwr_mix_25g`, `make test-sensor_pwr_mix_10g` |
| Every gated clock off after a soft reset of an idle port (`PWR_CG_EN` 0x1FF, hold 16, four rounds; from the end of the release write to the gate's last edge) | slowest gate 32.8 (gateway), 32.7 (sensor port) core cycles (seed 1, commit bc1c6c9) | within 64 core cycles | `make test-pwr_cg_soft_rst_25g`, `make test-sensor_pwr_cg_soft_rst_10g` |
| Guard band with gating on: one frame of the last class per sweep point after the selector's clock has stopped, its arrival swept in 9 ns steps across the latest start that fits (105 points; runs on the selector RTL of d84aa56, recorded in commit fb28cd8) | every frame inside its window (25G: 35 of 105 waited for the next window; every frame at least 193 ns inside) | every frame in its window | `make test-gcl_gb_gated_25g`, `make test-gcl_gb_gated_10g`, `make test-sensor_gcl_gb_gated_10g` |
| Preemptable class under a list without and with a Set-And-Hold-MAC entry before its close, 60 frames of 1514 octets each (runs on the selector RTL of d84aa56, commit d2686f4) | every class-0 mPacket inside its window; with the hold, 1 (25G) and 12 (10G) frames cut at it, all delivered whole | every mPacket in its window | `make test-gcl_preempt_gb_25g`, `make test-gcl_preempt_gb_10g`, `make test-sensor_gcl_preempt_gb_10g` |
| RX start-of-frame wake: margin from the RX MAC's first gated edge to the frame's first word at its input, arrival swept against the gate's close, clock phase and +-100 ppm | `rx_wake_margin_cycles_min` 9 (25G), 28 (gateway 10G), 14 (sensor port); wake latency max 5.0 core cycles; no word lost (`.ci/run` of 2dc065c) | margin of at least 1 cycle, no loss at line rate | `make test-pwr_wake_margin_25g`, `make test-pwr_wake_margin_10g`, `make test-sensor_pwr_wake_margin_10g` |
| RX start-of-frame hold against the wait of each start word from its wake pulse to the RX MAC, rate-adapter FIFO at its highest level (+100/-100 ppm), 0 and -100/+100 ppm (runs of commits e38f35f to dba148d, on the RTL of ed9f045) | wait at most 21 core cycles of a hold of 36 (25G), 53 of 84 (gateway 10G), 28 of 44 (sensor port 10G): `rx_sof_hold_slack_min_cycles` 15, 31, 16 (seed 1) | slack of at least 1 cycle | `make test-pwr_sof_hold_25g`, `make test-pwr_sof_hold_10g`, `make test-sensor_pwr_sof_hold_10g` |
| RX classifier command FIFOs under minimum frames and fragments of both contexts, discards, runts, host RX stalled with tail drops (runs of commit c078127, on the RTL of ed9f045) | at most 1 command in each FIFO and 1 in both together (gateway and sensor port, seeds 1, 2); no push into a full FIFO | the page's bound: 3 in both (gateway), 2 (sensor port) | `make test-preempt_rx_cmd_25g`, `make test-sensor_preempt_rx_cmd_10g` |
| Quiesce accept time, request to accept at the ports, traffic in both directions | `quiesce_accept_cycles_max` 194 / 233 (seeds 1, 2) of a bound of 293 at 25G; 206 (race test); sensor port 10G 514 of 581 (`.ci/run` of 2dc065c) | one maximum frame time plus 100 core cycles (293 at 25G, 581 at 10G for 1518 octets) | `make test-pwr_quiesce_25g`, `make test-pwr_quiesce_race_25g`, `make test-sensor_pwr_quiesce_10g` |
| Formal proofs (synchronous and asynchronous FIFO, skid buffer, clock-gate enable register, quiesce sequencer, selector grant decision, credit-based shapers, TX free-list page accounting) | 20 SymbiYosys tasks (19 unbounded proofs, the 8-page free list bounded to 22 cycles): 20 passed in the `.ci/run` of 369f6e0 (formal wall time 760 s, beside the tests and, for its first 15 minutes, `make synth CFG=sensor`; 441 s in that of bab4781); the grant proof ties the merge's return pulses low (the no-grant-in-a-return-cycle term is not proved) | all | `make formal` |
| Mutation campaign: 30 one-line RTL faults (15 control, 15 data lines drawn by `dv/scripts/draw_mutants.sh 20261219 200` on commit ed9f045), each on a copy of the tree, run on the sensor port or a unit bench | 29 killed, 1 waived (M19, the TX timestamp time-out that no stimulus reaches), 0 equivalent, 0 survived; in the `.ci/run` of 369f6e0 all 30 rows and both unmutated base runs met their table result (32 passed), 1038 s wall with `VG_JOBS=8` | every mutant killed, proved equivalent or waived (at most two) | `make mutants` |
| Test runs (`.ci/run` of 369f6e0) | 397 passed, 0 failed; 2 runs of the known-issue tests below failed as marked (printed as KNOWN) | all pass | `make test` |
| `.ci/run` wall time (lint, test, elab and formal side by side, then coverage and mutants; clean clone of 369f6e0, 8 cores, empty HOME; `make synth CFG=sensor` ran beside it for its first 15 minutes; after it only README and synthesis notes) | 54 min 16 s (lint, elab, formal and `make test` 36 min 28 s, coverage 30 s, mutants 17 min 18 s); closing line `512 passed, 0 failed` (lint 7, elab 2, formal 20, make test 397 passed with 2 runs KNOWN, coverage 54 checks with 3 KNOWN holes, mutants 32 of 32). The run of bab4781, with nothing beside it: 33 min 30 s | 30 minutes (aim) | `.ci/run` |
| RTL lines; RTL branches of `rtl/` (points of Verilator's line coverage, definitions in `doc/testplan.rst`, "Cover points"); covergroup checks; corner-case cover properties (`.ci/run` of 369f6e0) | 95.95 % (1801 / 1877); 97.33 % (3940 / 4048); 22 of 22; 14 of 17, the other three known holes (KNOWN); units under 90 % (printed, not checked): common lines 83.6 %, psfp lines 86.6 % (194 / 224) | 90 %; 90 %; all; all | `make coverage` |
| Synthesis, slow corner before placement (ideal clocks, no wires): cells, flops, worst setup slack per clock | gateway, on the RTL of commit a043eed: 681,642 cells, 105,528 flops, core +488.0 ps (the selector's cycle timer `sw_q` through list execute), host +2337.3 ps, TX PMA +1645.6 ps, RX PMA +1643.8 ps, total negative slack 0; units rxcls 140,003, psfp 139,471, tsel 97,876, txq 76,562, stats 62,837, pcs_rx 47,060, tsu 44,657 cells; sensor port on the RTL of commit 655d32d (the link-failure end): 402,644 cells, 65,569 flops, core +539.0 ps (the time-stamp unit's RX stage), host +2394.4 ps, TX PMA +1645.6 ps, RX PMA +1643.8 ps, total negative slack 0, psfp 65,056 and tsel 68,511 cells (on a043eed: 401,547 cells, core +457.0 ps); earlier runs in `syn/README.rst` (gateway on the RTL of fc59d1b: 667,183 cells, core +608.2 ps; sensor port on the RTL of a1ee19e: 382,006 cells, core +544.3 ps) | no negative slack at 390.625 / 402.83 / 250 MHz | `make synth`, `make synth CFG=sensor` |

BASE-R FEC figures (the same `.ci/run` of 2dc065c; every FEC run passed):

| figure | measured | target | make target |
|---|---|---|---|
| TX latency added by FEC, host beat to the PMA word of the /S/ block's first bit, FEC on minus off | 0.508 / 0.248 (25G), -0.018 / 0.333 (10G), 0.249 / -0.042 (sensor port) core cycles | at most 4 core cycles beyond the FEC framing | `make test-fec_loopback_25g`, `make test-fec_loopback_10g`, `make test-sensor_fec_loopback_10g` |
| RX latency added by FEC, first bit of the /S/ block at the PMA RX to the first host beat | 55.08 / 53.40 (25G), 136.46 / 135.52 (10G), 140.30 / 139.89 (sensor port) core cycles | two FEC block times plus 16 core cycles: 80.0 (25G), 176.0 (10G) | the same |
| Corrected FEC blocks, `PRX_FEC_CORRECTED` against the model | 772 / 640 (25G), 573 / 551 (10G), 302 / 255 (sensor port), all equal | equal | the same |
| Line rate with FEC and bursts | `tx_line_utilization` 99.908 %, `tx_line_avg_ipg` 12.000 octets, no frame lost | full line rate | `make test-fec_linerate_25g` |
| Timestamps with FEC, all 32 block positions and 64 RX word phases, 100 ppm | TX 0.692 / RX 0.677 (25G), 0.675 / 0.692 (sensor port) core cycles worst | within one core cycle | `make test-fec_ptp_ts_25g`, `make test-sensor_fec_ptp_ts_10g` |
| FEC decoder lock after a loss (slip one bit off the boundary) | 84623 cycles | none in the specification; the test's bound from the unit page's 2112 tests of 40 words: 84778 | `make test-fec_dec` |

Per-stream filtering and policing figures (`.ci/run` of 275415f, seed 1; the same figures as
the runs of the branch of its tests):

| figure | measured | target | make target |
|---|---|---|---|
| Stream filtering with every table full, back-to-back 64-octet frames | `psfp_linerate_util` 1.0000, `psfp_linerate_decisions` 1.0000 (a decision for every frame, no added drop) | full line rate, no stall | `make test-psfp_linerate_25g` |
| Flow meter passed rate over at least 2,000 frames from the first red frame, CIR 5 Gb/s uncoupled; CIR 4 + EIR 3 Gb/s coupled | uncoupled: 64-octet +0.05 %, 1518 -0.11 %, mixed +0.27 %; coupled: +0.13 %, +0.12 %, -0.04 % | within 1 % | `make test-psfp_meter_rate_25g` |
| RX path latency added by the stream filtering unit | 6 core cycles (end of frame on the RX MAC stream to the write context, a bench of the classifier front end outside `make test`, commit 8924314) | at most 8 core cycles | none (no make target measures it) |

## Known issues

Tests that fail, listed as known issues (`<test>_KNOWN_ISSUE_<seed>` with its expected failure
`<test>_KNOWN_FAIL_<seed>` in their make fragments; `make test` prints a marked seed's expected
failure as KNOWN and does not count it as failed; every other failure of the test counts):

- `fec_reset_25g` seed 2 (seed 1 passes): after `MAC_CTRL.SOFT_RST` under traffic and FEC
  bursts the host receives a frame with a bad FCS that matches no frame sent (176 octets on
  the RTL of 275415f, 192 on that of d46b859), where a 64-octet frame was expected (and is
  missing): data corruption in the RX path, a release blocker. It passed two trees ago; it
  fails since the stream-filtering unit (six registers ahead of the classifier, its start and end discards), the shaper reservation
  and the shared coverage benches were merged (the failure reproduces on a rebuild; seeds 1
  and 3 to 8 pass on the RTL of 275415f, and so do seeds 3 to 6 of the tree before its RTL
  merges; the shared benches with the RTL from before those merges pass seeds 1 and 2 of both
  FEC tests, so one of those RTL merges changed the outcome, but as every RTL change moves the
  random traffic against the reset, that does not isolate the cause). Cause not found.
- `fec_uncorr_25g` seed 2 (seed 1 passes): good frames of the model's decoded line are
  missing at the host beyond the bad ones in an error-indication phase (RTL of 275415f: 11
  missing for 10 bad and 10 for 9 in the two phases; of d46b859: 11 for 9 in the
  indication-off phase). Same history as `fec_reset_25g`; cause not found, possibly the same.
  The marks of both tests match their failure lines with the counts and lengths left open
  (they moved with the RTL), and nothing else.

The shaper tests `cbs_25g`, `cbs_10g`, `sensor_cbs_10g` and `cbs_preempt_25g`, the known
issues of earlier trees, pass on their seed (1) in the `.ci/run` of bab4781. Their short-frame
excess (64-octet frames up to 91 % above idleSlope at 25G, 99 % at 10G, 48 % on the sensor
port) was the design: the selector granted every queued short frame of a class on one non-negative credit before the
merge had sent and charged the first; the shapers now keep a reservation of the frames
granted and not yet charged (selector page, "Credit-based shapers"). Their 9216-octet
shortfall (22 to 63 % less) was the test's host driver: it counted a class's outstanding
frames only from the host bus on, so the interference and the slowest shaped class piled
frames up in the driver's queue, 9216-octet frames filled the TX buffer and the single host
stream stalled (TREADY low in 194 of 649 windows of 800 cycles in a `+CBS_SIZE=9216` run);
the driver's frames now count from the hand-over to the driver, and a shaped class keeps as
many short frames outstanding as its idleSlope sends in 2 us.

- `make coverage`: three corner-case cover properties are hit by no run and have no test yet,
  listed in `dv/coverage/known_holes.txt` and printed as KNOWN (counted neither as passed nor
  as failed, like a known-issue test): `c_gate_close_in_frag` (the gate of the class of a
  preemptable mPacket on the line closing, not seen in `gcl_preempt_25g`; the property's
  class sample during the fragment is not confirmed either), `c_gcl_switch_in_frag` (the list
  switch at ConfigChangeTime during a preemptable mPacket) and `c_q_drain_pause` (a pause
  taking effect while the quiesce sequencer drains: in `pwr_quiesce_race_25g` the PFC frame
  wakes the block at its start, so the drain ends before the frame is decoded).

Misses, weaknesses and limits found by the tests, by review and by reasoning:

- hi_ber event count: `preempt_rx_hiber_frag_25g` (hi_ber inside a continuation fragment of
  an open reassembly) passes alone (seeds 1, 2, on the RTL of ed9f045: `PRX_HI_BER_EVENTS` 0
  before, exactly 1 after), but in a build that ran the same case right after the cases of
  `preempt_rx_errors_25g` (hi_ber between fragments with `PRX_BER_TIMER_25G` 5000, read-clear
  of `PRX_HI_BER_EVENTS` at the start of the case) the register read 3 after the case's one
  rise; not probed (a count that reaches the register late, rises after the earlier case, or
  the timer change taking effect mid-case are candidates).

- Preemption tests: the check of `preempt_latency_25g` that an express frame waiting behind an
  uncut preemptable frame follows it after the IPG alone compared the line frames' ids with
  the test driver's frame ids, which never match (line frames carry the host monitor's ids),
  so it never ran; it compares the monitor's ids now and passes (seed 1). `fc_granted_*`
  checks the other preemptable class only on the gateway (the sensor port has one) and only
  in PFC mode. `preempt_link_*` takes the preemption as inactive from the link's return (the
  first clean `LINK_STATUS` read) to the block's respond mPacket on the TX line: a cut between
  that respond and its reception, or between the failure and the link's return, is not
  judged; the remote-fault case also loses block lock when the SerDes model switches streams.
  `preempt_vr_wait_25g` reaches the offsets where an express frame waits behind a started
  verify or respond mPacket only by the calibrated aim (18 and 6 steps in seed 1).
  `preempt_verify_ret_10g` and its sensor twin check three verify mPackets one verify time
  apart after every link return and soft reset; their check that the first verify comes
  within one verify time of the link coming up is loose.
- BASE-R FEC: the reference model's constants (g(x), PN-2112 seed, T = SH.1 XOR D8, the block
  layout) agree with an independent Python encoder written from the same public descriptions,
  but were not checked against the Annex 74A example tables; n = 4, m = 8, the error
  indication blocks and the bypass counting rule are the specification's and not confirmed
  against the standard. A common misreading of the clause would pass both. The decoder's lock
  time is checked only against the specification's bound (2112 tests of 40 words), not
  against the standard's lock state diagram. `vg_fec_dec_trap_sva` was written with the
  design (dv/sva/fec); it is compiled in `fec_dec` and every top-level build but was never
  made to fire by a planted fault. With FEC on the RX 64:66 gearbox keeps running (its output
  unused). At 25G the uncorrectable-block test drops 7 to 10 frames per phase; the design's
  drop counters for them are not compared. Line rate with FEC on is measured at 25G only
  (`fec_linerate_25g`: 99.908 % of the line with corrected bursts, against 100.0 % for
  `loopback_linerate` without FEC; the difference was not analysed), not at 10G. The FEC RTL
  is in no coverage run and has no formal proof; the sensor port grew by about 40,000 cells
  with it (mostly the 128-window burst search).
- Tests of the statistics reset, one-step, shaper, software-hold, short-entry and TX
  space changes (test plan, "Deliberate test bugs of the top-level tests"): the selector's
  part of the software hold (`TXMM_CTRL.HOLD` in the guard band and the direct mask) is not
  observable at the line by `preempt_sw_hold_25g`, whose planted removal survived (the merge
  holds what the selector grants); the shapers' overhead charge is caught only by the
  short-frame phases of `cbs_25g`, which failed then, before the shapers' reservation of
  93688db (a planted removal of the overhead charge, with no later run recorded, left every
  passing shaper check passing). `preempt_sw_hold_*` allow 40 core
  cycles (25G, the express latency target) and 100 (10G, the test's figure) from the `HOLD`
  write to the last preemptable start. `stats_reset_*` reach no RX event inside the init
  sweep after the soft reset (the PCS relocks first). `fc_tx_space_25g` presents one frame
  at a time (it waits for each TLAST), so it does not measure the rule's throughput.

- Power: the specification's wake terms and the quiesce rules are on the power page; the
  unit pages give each idle rule. `vg_pwr_hs_sva` checks every unit-to-unit transfer with a
  gated end and the core-domain follow terms in every top-level build; outside the power
  tests no gate stops, so there it cannot fail, and several of its properties (listed in the
  test plan) were never made to fire by a planted fault. The cross-domain follow terms
  (TXQ_HOST to TXQ_CORE, RXCLS_CORE and RXCLS_HOST) and the hand-over of the time-stamp
  unit's statistics record are now checked by `vg_pwr_hs_sva` (`f_txq_host_core`,
  `f_rxcls_host_core`, `f_rxcls_core_host`, `a_tsu_st_*`, `f_tsu_stats`); the tsu properties
  are reached by no test (no power test drops a timestamp completion while STATS is closed),
  and planted faults in copies of the tree made `f_txq_host_core`, `f_rxcls_core_host` and
  `f_rxcls_host_core` fire (test plan, "Power"); `vg_pwr_gate_sva` now skips its idle-flag
  check in the cycles of a datapath reset (the reset clears a closed unit's flag without an
  edge of its gated clock). `pwr_rev_mm_rst_25g` resets the datapath with a verify event pending
  in pwr's merge-event register (its soft-reset offset swept in steps of one over 0 to 120, up
  to three passes; 3 of 161 soft resets met it on seed 1, in the run recorded in commit 5fd750b): no
  `a_mm_*` property fired; three passes do not prove the case is reached if latencies shift (the
  test then fails by its reach check). A shaper loses up to two cycles of idleSlope when its
  class starts waiting while the selector's clock is stopped. A gate change of a class whose
  shaper credit is not zero wakes the selector (a recovering negative credit keeps its clock
  running until it reaches zero). After a gap of the selector's clock with a schedule running,
  the guard band uses no result in its first four gated cycles (a grant rises five cycles after
  the clock reopens at the earliest); with no schedule running no cycle is added. About ten
  pointer-synchronizer flops of the TX queue's host FIFO run on the ungated core clock, and a
  host holding TVALID against a full buffer keeps the selector, merge, framer and statistics
  clocked. The RX start-of-frame
  hold (36, 84 or 44 cycles per configuration and speed) is measured against the start words'
  wait in the rate adapter at +-100 ppm with the FIFO at its highest level (`make
  test-pwr_sof_hold_25g` and the 10G tests; results table). The quiesce accept waits at least 10 cycles in DRAIN (the ingress
  stop's round trip), and that allowance, the 10-cycle synchronizer allowance of the bound
  and the host TVALID race at the accept decision hold at the stated 250 MHz host clock
  only. The formal proof of the sequencer and the wake sweep reach the first-cycle wake
  rule; the gating monitor's idle moment counts a received frame until its last word leaves
  the rate adapter. `PWR_CG_EN` resets to 0 (ungated); the driver's init enables gating.
- Time stamping: the TX phase record is presented 42 core cycles after the PMA read of the
  marked block; the bound checker `vg_pcs_tx_tsdly_sva` (every top-level build) asserts that
  every record returns within its slot and is presented on time, and the worst return
  measured with back-to-back timestamped 64-octet frames was 8 core cycles at 25G and 12 at
  10G (`make test-ptp_ts_ret_*`, RTL of ed9f045), against the page's estimate of about 30. A
  synchronizer flop that resolves late adds one core cycle to
  that frame's timestamp (by reasoning, not simulated). `ptp_onestep_25g` seed 2 reached
  0.984 cycles in a `.ci/run` on the RTL of a20155d. The one-step
  residence is egress minus the ingress time that the host puts in
  the PTP reserved field, modulo one second: a residence of a second or more is not detected
  (TX framer page). `ptp_onestep_25g` and `ptp_onestep_10g` write ingress times into the
  reserved field (across a seconds boundary, also out-of-range values) and send the origin
  command, each updated frame compared with the model for its completion's time. `TSU_CTRL.RX_TS_EN` resets to 0.
  With BASE-R FEC at 25G the one-step estimate reaches 1.304 core cycles (-3.338 ns, runs of
  7676795) at the
  k = n case of the free cut (time-stamp unit page, "Error budget": +-1 cycle there), inside the
  test's budget of one core cycle plus the dropped fraction of a nanosecond;
  `ptp_onestep_fec_25g` passed on commit a1ee19e as well (the prediction's fault showed only
  at 10G there). `ptp_onestep_reset_*` catch a wrong first slot only when the reset's random
  timing puts it outside the budget (the sensor port caught 1 of 13 resets on seed 1 on the RTL
  of a1ee19e, so it runs two seeds).
- Flow control: with its 4 KB RX buffer the sensor port is lossless only for frames of at
  most 112 octets on both classes and a link that reacts within 600 ns, far faster than the
  standard's 60 quanta allow (integration guide); against a standard partner no setting
  prevents tail drops there. A paused class blocks host TX for every class unless the host
  keeps to the per-class `TXQ_LIMIT` and a presenting rule of the integration guide (one host
  FIFO; the design does not enforce it): by `host_tx_space`, whose worst-case lag (41 host
  cycles on the gateway, 26 on the sensor port, by reasoning) costs one class alone up to 10%
  of the 25G line with 1518-octet frames, or by a software count. `fc_tx_space_25g` follows
  the rule with two classes paused by PFC and presents one frame at a time, so it does not
  measure the rule's throughput. The reaction figures (80 quanta at 25G, 60 at 10G)
  come from public quotations of the IEEE 802.3 Annex 31B table, not from the standard's text;
  no IEEE 802.1Qbb delay figure was found. The 400 ns allowance for the block's own XOFF path
  is not measured.
- Scheduling: the list executor reads two entries per list-RAM read and takes up to three
  per cycle; that every entry of at least 1 ns is the one in effect at its sample and that
  `GCL_LATE` stays 0 with entries of one core cycle and more rests on reasoning and a bench
  of the schedule alone outside the repository (selector page, "Schedule lateness");
  `gcl_sched_25g` (seeds 1, 2), `gcl_sched_10g` and `sensor_gcl_sched_10g` (seeds 1, 2) now
  run lists of 256 (sensor port 8) entries, six in ten of 1, 2, 3, 6 or 8 ns, across a switch
  with cycle extension, with `GCL_LATE` 0 and every frame in its window. Long runs of 1 ns entries (more than two
  entries per cycle) still fall behind and are counted. Durations are integer ns below one
  second. The guard band looks ahead the current entry plus four queued ones; past them, for a
  gate that the operational list does not close again in the current cycle, it counts to the
  gate's first close in the next cycle, at most `VG_TSEL_LEAD_NS` (8192 ns) ahead, and only while
  no ConfigChange is pending (selector page, "Guard band"). While a change is pending, a gate
  open through the look-ahead still counts as closing at its end: frames that do not fit wait
  (a 9216-octet frame waits for the look-ahead to reach the cycle end), so a pending change
  with short entries costs line rate until it takes effect. A frame time above 8192 ns (a
  9216-octet frame at 10G behind a backlog of one more) is never granted on the extension and
  waits for its backlog to drain. The time to hold of a preemptable class is extended past the
  look-ahead the same way (to the next cycle's first Set-And-Hold-MAC entry); no test runs
  preemption under a list of short entries, and whether the preemption schedule tests reach
  that extension was not measured. Shapers charge line octets
  per mPacket with one overhead register (`CBS_LINE_OVH`, IPG at its average of 12);
  idleSlope accrues in the cycle of the overhead charge and in the other overhead cycles only
  while the class waits, and the shaper checker's rise property would flag the refund that a
  `CBS_LINE_OVH` below 7 makes. The shapers' reservation (frames granted and not yet charged)
  has no bound checker yet (its rules are on the selector page, "Checked structures"); a
  preempted frame's further mPacket overheads are not reserved (the frames behind it may start
  that many octets early, until the class is quiet), and a shaped class's frame of unknown
  length (cut-through) is granted only with nothing of the class in flight; no test runs a
  cut-through shaped class. A rewritten hiCredit or loCredit is met from the next update
  (probed only by a directed bench of the shaper alone, outside the repository: loCredit
  lowered from 40,000 to 11,384 bits with the credit at -39,995 and the class waiting; before
  the change the checker's range property fired; after it the credit was below the new bound
  in the one cycle after the write and at -11,384 in the next, and no checker fired). A software hold
  keeps the selection's wake term high while a preemptable frame waits under it, as a list hold
  does. The selector's credit-range and zero-on-empty assertions were never made to fire by a
  planted fault (`cbs_credit_25g` now holds a credit at hiCredit and at -loCredit; no test
  empties a queue with positive credit).
- Preemption: the cut-through sweep's margin to 40 core cycles is 1.87 cycles (seed 1 only,
  `make test-preempt_latency_ct_25g` in the `.ci/run` of 2dc065c; worst at the edge where the
  preemptable frame is left uncut); a frame of unknown length
  (cut-through) is never cut; a verify or respond request that has waited 4095 cycles behind
  ready express frames goes ahead of one (about 11 cycles of delay). After an /E/ end the gap
  on the internal XGMII is 1 to 7 octets longer than the deficit idle count gives (exact on
  the line, where the word with /E/ and /T/ is one error block). The link-event wake is
  reached by `preempt_link_*` but not aimed at a closed merge; the statistics model expects
  `MM_LINK_ABORT` 0 outside the link tests, which compare it with the frames ended. The mCRC
  rule (CRC XOR
  0x0000FFFF) is from the Clause 99 text as recalled, not checked against the standard here.
  An unknown SMD between two fragments discards only that mPacket, not the open reassembly
  (RX MAC page; `preempt_rx_link_25g` and `sensor_preempt_rx_link_10g` check it, with loss of
  block lock and hi_ber inside continuation fragments, and pass on seeds 1 and 2). Whether
  Clause 99 wants the open reassembly discarded there was not checked against the standard.
- Link-failure end of a suspended preemptable frame: the merge sends one aborting word and
  pulses `txmm_pre_abort`; the read context discards the rest without reading it (TX MAC merge
  page, "Link failure"). The case where the frame's eof word is already in the merge's lane
  (no pulse) is not reached with the frame sizes of the tests (a cut leaves at least 76
  octets); the "ready low from the decision to the pulse" rule is checked only in the pulse's
  cycle (the decision is internal). `sensor_preempt_link_rand_10g` tells the old read-to-eof
  RTL from the present one only through the bound checkers (one seed of the old RTL passed
  every test-level check). The tests' fault-ordered-set failures also lose block lock (the
  bench sends the ordered sets by switching the SerDes model to its link-partner encoder), so
  a failure by received faults alone is not run. With short host frames (an odd number of
  beats, queues alternating) the TX writer takes about 0.5 to 0.55 buffer lines per cycle, not
  the 0.32 of the host rate (reasoned, TX queue page). A probe run, not kept, on the earlier
  read-to-eof discard (both contexts read at the line rate at once) with 16- and 44-octet host
  frames at 25G starved the preemptable context; a single context keeps 0.45 lines per cycle
  by the same reasoning, not measured by a make target.
- RX classifier command FIFOs: `vg_rxcls_cmd_sva` (bound to every write context) asserts the
  page's bound and that no push finds a full FIFO; `preempt_rx_cmd_25g` and
  `sensor_preempt_rx_cmd_10g` (minimum frames and fragments of both contexts, discards, runts,
  host RX stalled with tail drops) pass, but never put more than one command in the two FIFOs
  together: the fill levels 2 and 3 of the page's argument are reached by no test (a good
  express EOF followed at once by a discard marker, aimed twelve times per run by a lock loss
  just after the express frame's /T/, did not raise it either; whether the aim met the word
  after the EOF was not probed). A frame dropped anyway (runt, bad FCS, discarded reassembly) that meets a full
  class is counted as a tail drop, as the page's order of records says.
- Statistics: each direction has a third counter pipe in flops (per-class frame and PFC
  counters) and the TX queue's drop counters moved to TX pipe B, so that by reasoning every
  pipe stays below one update per cycle at its worst legal rate (highest 0.94 at 25G with a
  software access every 12 cycles; statistics page, "Worst legal event rate per pipe"; no make
  target measures the per-pipe loads). `stats_pfc_rate_25g` drives RX pipe B at its worst
  rate, but its APB reads of TX pipe B come about every 25 core cycles (an APB read takes 16
  host cycles), so the "reads every 12 cycles" case of TX pipe B is not reached at the top
  level; main lost no TX event there. An RX frame with several error kinds in every slot could
  reach 1.13 updates per cycle in RX pipe A (not legal traffic; a loss would be counted in
  `STATS_OVF_COUNT`). Back-to-back runts every 4 words at 25G give 4 to 5 updates per 4
  cycles in RX pipe A, over one per cycle with software accesses, against the page's one frame
  per 10.5-cycle slot (reasoned, not run; whether a partner sending runts is legal input is not
  settled). The txq drop-record rate of 0.64 per cycle is an upper bound not
  analysed further. The unit clears its counters after every datapath reset by per-counter
  init bits alone (no sweep; `STATS_STATUS.INIT_DONE`); `stats_reset_25g` and
  `sensor_stats_reset_10g` send events from the first cycles after the register reset and
  after a soft reset. The hand-run `stats_noinit` planted bug of
  `dv/scripts/run_mutants_tb.py` takes four `rtl/stats` files of an earlier tree and was not
  run against the present pipe (it may no longer build).
  Starts that are not a frame (a control character in the start word, a start ended at once)
  are no longer counted anywhere (they were counted only in the RX MAC window). MAC control
  frames dropped by the classifier are counted in `RX_FILTER_DROPS` with the address misses.
- Pause at the frame start: a granted frame of a paused class that has not started goes back
  to its queue with every other frame of its read context that has not started; the words of
  it that the merge's lane had taken are not charged to the shaper (the shapers charge from the
  merge's output stream). Returns are reached by the pause tests (their
  pause checkers see no late start) but no test counts them or aims at their races (a return
  during a head reload, both contexts returning at once, an open cut-through frame returned).
  A read context holds at most two frames that have not started (`tx_linerate_25g` keeps line
  rate with 64-octet frames). The power transfer checker does not cover `txmm_X_start`,
  `txmm_X_ret`, `txq_X_requeue` or `pwr_mm_link_chg`.
- TX queue: a cut-through frame at the reset `TXQ_CT_THRESH` has no margin against host
  TVALID pauses at 25G (it ends with /E/, as specified); a read context right behind the
  writer needs three cycles at a page change.
- RX classifier: the command-FIFO bound is argued on the unit page and asserted, not
  stressed. The page-link table (two `vg_ram_1r1w` copies with one write port and registered
  reads) relies on at most one page take per cycle, on no read of an entry in the cycle it is
  written and on the egress holding its page for a page of lines before it uses the link; the
  unit page argues them, no checker asserts them, and the FIFO of returned chains is as deep
  as the page count (4,096 flop bits on the gateway).
- Unshipped parameter sets: with a 128-bit host bus and the 4 KB buffer the TX queue does not
  reach 25G line rate for short frames; with a 64-bit host bus the host side carries at most
  16 Gb/s. The host FIFO depths are chosen from the host bus width inside the units rather
  than passed from the configuration wrappers.
- CI: the top-level, RX-path, flow-control, preemption and power groups share one
  `tb_vg_top` build per configuration (33 bench builds in all, 47 before); the stream-filtering
  tests build their own two (their package replaces the shared one, with their probe and
  checkers); every bench is built with coverage (runs about 1.42 times the CPU); long sweeps
  run on one seed. `make coverage` and `make mutants` run after `make test` (each mutant
  builds its own bench from its copy of the tree). `.ci/run` took 54 min 16 s on 369f6e0 with
  `make synth CFG=sensor` beside it for 15 minutes (53 min 48 s on b6a465f with both
  syntheses beside it; 33 min 30 s on bab4781 with nothing beside it) against the aim of 30
  (results table); the tests added after bab4781 add about 11 CPU-minutes of runs without
  coverage (the list-switch, bank-role and stream-gate switch sweeps) and 4 with it (the
  link-failure end tests, 13 runs of 12 to 39 s in the `.ci/run` of 369f6e0); no `.ci/run`
  with them has run with nothing beside it. The
  planted bugs outside the 30-mutant table
  (`dv/tests/stats/run_mutants.sh`, `dv/scripts/run_mutants_tb.py`, the power checkers'
  planted bugs in the test plan and `dv/formal/README.rst`) are run by hand.
- Mutation campaign (`make mutants`): the copies are taken from the working tree, so a file
  edited while it runs reaches the mutants started after the edit; the top-level tests'
  watchdogs (4 to 20 million core cycles) take longer than the runner's 900 s limit at the
  simulation speed, so a mutant that hangs a test needs a row with a tighter `+WATCHDOG`
  (three rows have one); the control/data class of a drawn line is decided by its assigned
  name, so two list-executor lines acting as control count as data; the waived M19 leaves the
  TX timestamp time-out path without a test (no tsu unit bench).
- Per-stream filtering and policing (new in this release; its 14 tests pass in the `.ci/run` of
  275415f, on seed 1, five also on seed 2): the gate is queried at the frame's start,
  before its length is known, so an oversize frame at a closed gate sets the gate's
  closed-due-to-invalid-RX state, where IEEE 802.1Q drops it at the maximum SDU step first
  (unit page, deviation); a ConfigChangeTime less than 8192 ns ahead is treated as past; a
  passed yellow frame gets its DEI bit set but keeps its received FCS, so the host sees an FCS
  that does not match with FCS_ERR clear; a frame whose gate interval has ended by its end
  passes uncharged; the handle wildcard does not match frames without a stream handle; the
  maximum SDU offsets (16 octets untagged, 20 tagged) are not confirmed against the
  standard's text; the register window refuses gate intervals and cycle times of less than
  256 ns, and an entry cut by the cycle time or a ConfigChangeTime to less than one 2.56 ns
  time sample makes the entry after it one core cycle late; a ConfigChangeTime resolved
  while a gate's list runs discards its prefetched entry, so an entry that starts during the
  refetch takes effect late by the rest of it (unit page, "Timing of the prefetch"); on the
  gateway gate 7's next entry may be up to 13 cycles late when five or more lower gates go
  through two cut entries in a row during one of its 256 ns entries (reasoned, not tested);
  IntervalOctetMax has 28 bits;
  a meter idle for more than 1.07 s gets at most 1.07 s of refill, and a meter write lets the
  frames in that meter's pipeline pass uncharged; the statistics unit does not count the
  classifier's stream-filter discard flag (`VG_STC_PSFP_DROP`). The unit page leaves two
  timings open that the tests settle: the gate state follows the time bus two or three edges
  later (the tests accept either at an edge), and the PTP time of a meter operation was taken
  as the time bus at the frame's last word because that reading made the design's stored
  buckets equal the model's (settled against the design, not the page: the page must state
  it). Not tested: preemptable frames through the filters, a frame abandoned by a new start,
  a time step or gate-enable restart while a list runs, the configuration lock of the window,
  list read-back, clear-on-read and snapshot of the 0xD000 window, clock gating with a list
  running; no mutant was drawn in `rtl/psfp`. Area: on the sensor port the unit is about
  29,700 cells and its two stream gates about 33,000 more (`make synth CFG=sensor` of the
  commit 843ef62, and a flow run of the gates alone on the RTL of 63299ea), the per-filter
  statistics about 4,700 (the statistics unit synthesized alone on ed9f045 and 63299ea);
  `vg_psfp.v` has about 680 lines of logic, past the 600 of the coding standard. The stream
  gates and the per-filter counter pipe have no bound checker of their own beyond
  `vg_psfp_gates_sva`, and the shapers' reservation (`res_ok`) none.
- Resets (integration guide, "Resets"): every reset, `MAC_CTRL.SOFT_RST` included, must stay
  asserted for at least four cycles of the slowest clock (24.8 ns at 10G), and every clock
  must run while another domain's reset is asserted (the earlier cells also asserted without
  the destination clock). That the two sides of a crossing cell enter reset in a safe order
  follows from the cells' latencies; no test aims at it. The interface checker's hold rule
  (`a_stim_hold`) is off while the datapath reset is asserted on `clk_host`, so there only the
  host model keeps the hold. `tx_reset_traffic` reaches a beat held through the reset only as
  a frame's first beat in a forced copy of the test outside the repository; a held TLAST beat
  is reached by no run. `tx_reset_async` shows the old race only through the edge checker
  (`dv/sva/vg_clk_edge_sva.sv`); without it the test passed on commit a1ee19e, as
  zero-delay simulation hides the race. The edge checker's completion-valid, quiesce, wake,
  interrupt and read-data properties were never seen to fire. The exact one-step slot after a
  datapath reset relies on both sides of the PCS TX FIFO leaving reset from the same datapath
  reset; the PCS TX PMA side reads its first block after a reset only in slot 0 (up to 32 PMA
  cycles, 79 ns at 25G and 199 ns at 10G, of idle blocks at start-up). `ptp_onestep_reset_*`
  do not run `rst_core_n` alone (it also resets the registers and the clock, as power-on does).
- Selector, list switch (selector page, "Cycle timer"): when one sample of the time bus
  reaches both the start of the cycle that a change cuts and the switch (a cut cycle of 1 to
  3 ns, shorter than the 2.56 ns step of the time bus), the new list's first entry takes
  effect one core cycle late and `GCL_LATE` does not count it; the guard band's look-ahead
  stops at the last kept entry of a cycle that a change cuts, so a frame near a switch may
  wait longer than the new list's first window requires (conservative). A time step in the
  cycle of a switch leaves the change pending and resolves it again.
- Selector: the roles of the two list banks are on the register reset and kept over a soft
  reset (selector page, "Reset"; `gcl_bank_soft_rst_25g`, `sensor_gcl_bank_soft_rst_10g`). A soft reset
  whose datapath reset meets the switch of a pending change leaves the roles swapped, and
  loses its `GCL_CFG_DONE` cause when the switch falls on the edge at which the reset asserts
  (by reasoning, not run), so software rewrites the administrative list after a soft reset
  made with `CONFIG_PENDING` set. By reasoning, not mended: when both contexts decide in the
  same cycle, or one decides in the other's grant cycle, neither guard band counts the other's
  new frame (older than this tree). A hold entry that starts at the close counts as a cut
  only with `GCL_HOLD_ADV` at least the minimum fragment
  time plus the margin (about 283 ns at 25G, 324 ns at 10G with the reset margin); otherwise
  the frame counts whole and waits. The hold-cut values lag a write of `GCL_GB_MARGIN` or
  `GCL_HOLD_ADV` by one edge, and only the list's releases are taken as the end of a hold (a
  schedule stop or a software hold change is not). The grant proof ties the return pulses
  low, so the no-grant-in-a-return-cycle rule is checked by simulation only
  (`fc_grant_ret_25g`, whose race is hit on 2 of 3 seeds on the RTL of a1ee19e). The gated-gap
  sweep times a frame from its last host beat; the TX queue's delay from there to the
  selector is not measured. With the hold before the close, `gcl_preempt_gb_25g` cuts one
  frame at the hold (12 at 10G); hold and release advances other than 0 are not run.
- Reset values: `reset_values` and `sensor_reset_values` read every register with a reset
  value in the register map after power-on from random initial state (4 seeds), but not the
  line-event counters a silent line may count, `IRQ_CAUSE` [3:0], the statistics counters or
  table read-backs from RAM (RAMs have no reset); the test bench's register model still marks
  `GCL_RD_*` as having no known reset value.
- BASE-R FEC lock: `ev_lock_loss` follows the PCS-facing lock; that the internal lock cannot
  fall before the output reaches the locked candidate is argued on the FEC page, not tested.
- Random stimulus depends on the build: a seed reproduces a run only with the same sources.
- Timing (`make synth`, `make synth CFG=sensor`, before placement): no negative setup slack
  in either configuration (gateway on the RTL of commit a043eed, sensor port on that of
  655d32d; results table); after layout the
  slack will be smaller. With the top-level SDC's
  minimum delays of 0 (`-min`, since the integrator's hold figures are not known) the hold
  check at the top-level ports, by OpenSTA on a synthesized sensor-port netlist with ideal
  clocks and outside a make target (no record names the netlist; by the log, the only
  sensor-port synthesis with these minimum delays (fe2a9ea) before the figure was written is
  `make synth CFG=sensor` on the RTL of a1ee19e), is negative before placement: -16.9 ps (BC) and
  -28.2 ps
  (WC) on about 70 input endpoints (the 64 `pma_rx_data` bits, resets at their synchronizers,
  `capture_in`, signal detect, one TVALID); the old SDC (0.3 x period as the minimum too) had
  hidden them. No layout of the top level's own cells has run, so their hold buffering is not
  shown; outputs are positive (+38.5 / +80.3 ps). Test-mode timing of
  `dft_cg_test_en` is not analysed (mission-mode case setting in the SDC, `syn/README.rst`).
- Layout (`make pnr BLOCKS=<unit> PNR_GLS=0`, sensor-port parameters, unit by unit; table in
  `syn/README.rst` for rxra): of the thirteen units (counted from the RTL by
  `syn/rtl_units.py`; `make pnr` fails on a unit of the top level without a block), three
  have been laid out on earlier RTL (rxra and pwr signed off, txmm not) and two on the RTL of
  commit 21e6c84 (`rtl/pcs_tx`, `rtl/rxmac` and `rtl/fec` unchanged since): pcs_tx
  with its BASE-R FEC encoder signed off, rxmac not (below); pcs_rx
  with the BASE-R FEC decoder that ships (46,194 cells on the RTL of f7741da, past one run
  here) is not. The decoder's five stages, sub-unit blocks of `make pnr`, were laid out and
  signed off (0 DRC, 0 unrouted, no negative slack or TNS, WC / BC setup and hold in ps):
  `fec_dec_out` on the RTL of commit bbb8968 (`rtl/fec` unchanged since; `make pnr
  BLOCKS=fec_dec_out PNR_GLS=0 NUM_CORES=2`, 2026-12-21, 137 minutes) 27,978 cells
  synthesized (70,371 placed), +261.7 / +27.0, +690.2 / +10.3; `fec_dec_lock` on the RTL of commit 21e6c84 (`make pnr BLOCKS=fec_dec_lock
  PNR_GLS=0 NUM_CORES=2`, 2026-12-20) 258 cells +733.4 / +25.6, +938.1 / +10.6 (its report
  carries the platform's `STA-1111` library warnings, `syn/README.rst`); on commit
  6ce3933, whose files of these three stages have not changed since, `fec_dec_syn` 1,298
  cells +625.3 / +32.4, +893.1 / +12.3; `fec_dec_align` 2,237 cells +290.0 / +35.7, +744.4 /
  +13.1; `fec_dec_trap` 5,830 cells +688.7 / +23.5, +918.6 / +9.6.
  The rest of pcs_rx (not a block: the stock flow does not lay out a netlist with the decoder
  left out) is not laid out.
  pcs_tx with its FEC encoder (commit 21e6c84, `make pnr BLOCKS=pcs_tx PNR_GLS=0 NUM_CORES=2`,
  2026-12-20, 81 minutes): 17,303 cells synthesized (46,998 placed with fill and taps), 0 DRC,
  0 of 17,237 nets unrouted, setup +336.3 ps (WC, `clk_core`; `clk_tx_pma` +472.2) and +748.0
  ps (BC), hold +22.2 / +10.7 ps (WC / BC), TNS 0, signed off. rxmac (commit 21e6c84, `make
  pnr BLOCKS=rxmac PNR_GLS=0 NUM_CORES=2`, 64 minutes): 11,688 cells synthesized (31,384
  placed), 0 DRC, 0 of 12,232 unrouted, hold +30.1 / +10.9 ps, but setup -542.0 ps (WC) and
  -408.7 ps (BC), TNS -3783.3 / -2852.6 ps, on the combinational port-to-port paths of the run
  masking (`pwr_run_rxmac` to `rxm_st_valid`, `rxm_mm_st_valid`, `rxm_rb_ack`: 55 % of the
  period as input and as output delay leave no time for the gates between), as txmm's second
  layout; not signed off (one attempt), the same budget or registers needed as for txmm.
  rxra (commit 11c5d6a, rxra RTL of 06e40ea): every net routed, 0 DRC violations, worst setup
  +35.7 ps (WC), hold +25.2 ps (BC). pwr (commit 82a7bd4, before the stream-filtering window and
  interrupt causes,
  the reset crossings and the cut-through wake path reached it): 3,838 cells synthesized
  (12,952 placed with fill and taps), 0 DRC, 0 of 5,528 nets unrouted, setup +531.0 / +868.2
  ps and hold +51.8 / +18.5 ps at WC / BC; its first layout (commit c5a9782) failed setup by -389.7 ps on the one combinational port-to-port
  path, block lock to the merge's link level, now registered (`pwr_link_ok`). pcs_rx without
  FEC (`HAS_FEC` 0, commit c5a9782): 7,777 cells synthesized, 0 DRC, 0 of 9,064
  unrouted, setup +326.0 / +769.5 ps, hold +55.9 / +16.1 ps. txmm: not signed off after two
  attempts: the first stopped in the clock-tree step at the resizer's hold-buffer limit (976
  buffers: every port-to-register path needed the whole insertion delay against a minimum
  input delay at the ideal clock edge); with the minimum input delay taken at a register clock
  pin of the block (SDC, reason there) the second routed with 0 DRC and hold +16.5 / +6.6 ps,
  but setup -484.3 ps (WC) and -370.5 ps (BC): combinational port-to-port paths such as
  `pwr_run_txmm` to `txmm_fc_ready` (the specification's run masking of ready and valid
  outputs) cannot meet an input and an output budget of 55 % of the period each, and the
  reference pin also adds the insertion delay to the maximum input delays. Those paths need
  their own budget (a `set_max_delay` from inputs to outputs derived from the top-level path,
  with its reason) or registers; not done. txfr (14,905 cells) was stopped after 2 h 50 min
  in detailed routing on the loaded machine (2,935 violations after the first pass). stats,
  txq, rxcls, tsu, tsel, psfp and the top level's own cells were not laid out;
  rxcls, tsu, tsel, psfp, stats and pcs_rx are past the 30,000 cells of one run here. rxra,
  pwr and the pcs_rx without FEC were signed off with the minimum input delays at the ideal clock edge (stricter for hold
  than the current SDC). The gate-level checks (reset from X, `sensor_loopback_10g` on the
  netlist) passed on an earlier tree (a working tree on commit a6f2371) and were not
  repeated; the gateway was synthesized on the RTL of commit a043eed (`make synth`) and the
  sensor port on that of 655d32d (`make synth CFG=sensor`, results table).

## Repository

- `rtl/`: one folder per unit, `include/` (localparam definitions), `common/` (synchronizers,
  FIFOs, RAM and clock-gate wrappers, macro simulation models), `top/`, file list
  `rtl/vg_tsn_mac.f`.
- `dv/`: agents, reference model, scoreboard, environment, bound checkers (`sva/`), coverage,
  formal proofs, tests (`tests/`), generated frame sets (`tests/cases/`).
- `doc/`: architecture, interfaces, register map, integration guide, test plan, one
  microarchitecture page per unit (`doc/uarch/`).
- `syn/`: SDC, elaboration script, ASAP7 black boxes. `lint/`: lint scripts and waivers.
  `sw/`: generated register header and a small driver.
