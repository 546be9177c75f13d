Volga-MAC architecture
======================

Volga-MAC is a 10/25 Gb/s time-sensitive Ethernet MAC with a 10GBASE-R / 25GBASE-R 64b/66b PCS,
for the zonal gateways and camera aggregation ports of an automotive SoC. This page gives the
domains, rates, units, memories, crossings, reset scheme and error behaviour. Unit-to-unit
signals are in ``interfaces.rst``; each unit's structure is in ``uarch/``; the register map in
``registers.rst``.

Block diagram
-------------

::

   host TX AXI4-S ─► txq ──► tsel grants ──► txq read contexts ─► txmm ─► txfr ─► pcs_tx ─► PMA TX
   (clk_host)        │ packet buffer SRAM       (express, preemptable)    CRC, DIC  encode,
                     │                                                    /S/ /T/   FIFO, scramble,
                     │                                                              gearbox
   host RX AXI4-S ◄─ rxcls ◄──────────── rxmac ◄──────── rxra ◄────────────── pcs_rx ◄── PMA RX
   (clk_host)        filter, classes,    SFD, FCS,       FIFO, idle          gearbox, lock, BER,
                     packet buffer SRAM  runt, jabber    insert/delete, RS   descramble, decode
   APB4 ──► pwr: APB slave, register bridge, global registers, interrupt ──► irq

Configurations
--------------

==================  ==================  ====================
parameter           gateway (main)      sensor port
==================  ==================  ====================
host data width     128                 64
classes             8                   2 (one express, one preemptable)
TX / RX buffer      64 KB / 64 KB       4 KB / 4 KB
GCL entries         256                 8
shapers             4                   1
25G                 yes                 no (10G only)
==================  ==================  ====================

The wrappers ``vg_tsn_mac_gateway`` and ``vg_tsn_mac_sensor`` take these values from
``rtl/include/vg_cfg_gateway.vh`` and ``vg_cfg_sensor.vh``.

Clock domains and rates
-----------------------

============  ======================================  ============================================
clock         frequency                               logic
============  ======================================  ============================================
clk_host      250 MHz                                 host ends of the TX, RX and completion
                                                      streams, APB4 slave, interrupt output
clk_core      390.625 MHz                             queue managers, selector, merge, framer, PCS
                                                      encoder, RX MAC, classifier, registers
clk_tx_pma    402.83 MHz (25G) / 161.13 MHz (10G)     PCS TX: idle insertion, scrambler, test
                                                      pattern, 66:64 gearbox
clk_rx_pma    recovered, same rates                   PCS RX: gearbox and slip, block lock, BER
                                                      monitor, descrambler, decoder, rate-adapter
                                                      write side
============  ======================================  ============================================

The core datapath is a 64-bit internal XGMII: 64 data bits and 8 control bits, two 4-octet
columns per word. At 25G the core moves one word per cycle (64 b x 390.625 MHz = 25 Gb/s); at
10G it moves a word on 2 cycles in 5.

* The TX line section (merge output to PCS encoder) advances in lockstep on one registered
  enable, ``ptx_col_en``, made by pcs_tx from the fill level of its core-to-PMA block FIFO. The
  PMA side reads a block on 32 of 33 cycles (66 bits in 64-bit words), so this back-pressure
  paces the MAC to the line at either speed and at any clock offset within +-100 ppm. Upstream of
  the merge everything uses valid/ready.
* The RX line section (rate-adapter output to the RX MAC) advances on ``ra_col_en``: every cycle
  at 25G, 2 in 5 at 10G. The rate adapter inserts or deletes whole idle columns to keep its FIFO
  centred.

Clock and reset crossings
-------------------------

Every crossing goes through a cell of ``rtl/common`` (``uarch/common.rst``):

==========================================  =======================================  ========================
crossing                                    from -> to                               cell
==========================================  =======================================  ========================
host TX beats                               clk_host -> clk_core                     vg_async_fifo (txq)
host RX beats                               clk_core -> clk_host                     vg_async_fifo (rxcls)
PCS TX blocks                               clk_core -> clk_tx_pma                   vg_async_fifo (pcs_tx)
PCS TX test-pattern enable                  clk_core -> clk_tx_pma                   vg_cdc_sync2 (quasi-static)
PCS TX timestamp phase, PMA-side counters   clk_tx_pma -> clk_core                   vg_cdc_handshake
RX words                                    clk_rx_pma -> clk_core                   vg_async_fifo (rxra)
BER threshold and timer                     clk_core -> clk_rx_pma                   vg_cdc_handshake
PCS RX status levels                        clk_rx_pma -> clk_core                   vg_cdc_sync2
PCS RX counters                             clk_rx_pma -> clk_core                   vg_cdc_handshake
APB request / answer                        clk_host <-> clk_core                    vg_cdc_handshake (pwr)
interrupt                                   clk_core -> clk_host                     vg_cdc_sync2
signal detect                               asynchronous -> clk_rx_pma vg_cdc_sync2
resets                                      any -> each domain                       vg_cdc_rst_sync,
                                                                                         vg_cdc_rst_sync_sa
==========================================  =======================================  ========================

Reset scheme
------------

Four external active-low asynchronous resets, one per clock. In each domain a
``vg_cdc_rst_sync`` makes the register reset (asynchronous assert, synchronous release). The
datapath reset of each domain comes from a ``vg_cdc_rst_sync_sa`` fed by the AND of all four
external resets and the inverse of ``MAC_CTRL.SOFT_RST``: any external reset or a soft reset
resets the whole datapath in every domain. The domain's own external reset asserts it at once;
a reset from another domain and the soft reset are asserted and released on the domain's
clock, so that no flop changes inside a cycle of its clock because of another domain's reset.
Both sides of each crossing cell are in reset together for part of every reset (integration
guide, "Resets"). Register windows keep their configuration through a soft reset; datapath
counters clear. The speed (``MAC_CTRL.SPEED_25G``) is applied under the soft reset.

Units
-----

===================  ======  =========================  ==============================================
unit                 folder  domain                     function
===================  ======  =========================  ==============================================
TX queue             txq     host, core                 AXI4-Stream ingress, host-to-core FIFO, paged
manager                                                 SRAM buffer, descriptor lists per class,
                                                        store-and-forward and cut-through, two read
                                                        contexts with prefetch FIFOs
Transmission         tsel    core                       per-class eligibility, class-to-MAC map, strict
selector                                                priority, one grant per read context
TX MAC merge         txmm    core                       express and preemptable MACs into one mPacket
                                                        stream with SFD / SMD-S
TX framer            txfr    core                       CRC-32 per MAC, FCS, padding, preamble,
                                                        /S/ /T/ /E/, deficit idle count, RS fault
                                                        reaction
PCS transmit         pcs_tx  core, tx_pma               encoder, block FIFO, idle insertion,
                                                        scrambler, test pattern, gearbox
PCS receive          pcs_rx  rx_pma                     gearbox and slip, lock, BER monitor,
                                                        descrambler, decoder, counters
BASE-R FEC           fec     tx_pma, rx_pma             Clause 74 encoder (in pcs_tx) and decoder
                                                        (in pcs_rx): lock, burst correction,
                                                        counters (``uarch/fec.rst``)
RX rate              rxra    rx_pma, core               FIFO, idle-column deletion and insertion, RS
adapter                                                 link-fault state machine
RX MAC               rxmac   core                       alignment, SFD/SMD, FCS, runt, jabber,
                                                        oversize, status and counters
RX classifier rxcls          core, host                 address filter, VLAN PCP map, per-class
and buffer                                              queues in SRAM, tail drop, egress
Time-stamp unit      tsu     core, host                 PTP clock, PPS, capture, TX/RX timestamps, completions (``uarch/tsu.rst``)
Power and            pwr     host, core                 APB4 slave, register bridge, global registers,
control                                                 interrupt
===================  ======  =========================  ==============================================

Memories
--------

All through ``vg_ram_sp`` / ``vg_ram_1r1w``; arrays over 4,096 bits map to ASAP7 macros, smaller
ones to flops. The macros have no write mask: every write is a whole word.

==========================  ==========================================  ================================
memory                      gateway                                     sensor port
==========================  ==========================================  ================================
TX packet buffer            2048 x 256, 8 x fakeram7_256x256            256 x 128, 1 x fakeram_256x128
RX packet buffer            2048 x 256, 8 x fakeram7_256x256            256 x 128, 1 x fakeram_256x128
descriptors, page links     see ``uarch/txq.rst``, ``uarch/rxcls.rst``
==========================  ==========================================  ================================

Errors
------

==========================================  ==================================================
event                                       behaviour
==========================================  ==================================================
host abort, store-and-forward               frame dropped, counted, TX_DROP interrupt cause
host abort or underrun, cut-through         frame ended with /E/, counted, interrupt cause
TX frame over the maximum length            store-and-forward: dropped; cut-through: truncated
                                            with /E/; counted
invalid XGMII on TX                         encoder sends the error block, counted
RX sync header 00/11 or invalid block       /E/ on the XGMII, counted
RX lock loss or hi_ber mid-frame            frame ended with error (LINK_ERR), local fault
RX FCS error                                frame dropped, or forwarded with status by register
runt, jabber, oversize                      counted; runt dropped, jabber truncated and marked
RX buffer or class limit full               whole frame tail-dropped, counted
APB undefined or locked address             PSLVERR, no state change
==========================================  ==================================================

Timing budget
-------------

2.56 ns (core) and 2.48 ns (PMA) periods on ASAP7 at the slow corner hold about two 32-bit adds
per stage. Time arithmetic, CRC final-word selection, the gearbox barrel shift and SRAM outputs
each get their own stage; broadcast enables such as ``ptx_col_en`` are registered; priority
selects over classes are parallel.
