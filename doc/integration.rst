Integration guide
=================

How to put ``vg_tsn_mac`` into an SoC: files, clocks, resets, constraints, macros and software.

Files
-----

* ``rtl/vg_tsn_mac.f``: every RTL file of the design, paths relative to the repository root,
  include directory ``rtl/include``. Top modules: ``vg_tsn_mac`` (parameterized),
  ``vg_tsn_mac_gateway`` and ``vg_tsn_mac_sensor`` (the two shipped configurations).
* ``rtl/common/tech/sim/sim_models.f``: behavioural simulation models of the ASAP7 SRAM macros.
  For synthesis read the platform's Liberty and LEF files instead; ``syn/asap7_blackboxes.v``
  declares the macros and the clock-gate cell as black boxes for tools that need a module.
* Define ``VG_ASAP7`` for synthesis: the clock-gate wrapper then instantiates the ASAP7
  integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` instead of its behavioural latch model.

Clocks
------

==============  ===============================  ==============================================
clock           frequency                        source
==============  ===============================  ==============================================
clk_host        250 MHz                          SoC interconnect clock of the host streams
                                                 and APB
clk_core        390.625 MHz                      MAC core; must be within +-100 ppm of the
                                                 nominal rate
clk_tx_pma      402.83 MHz (25G), 161.13 MHz     SerDes TX parallel clock (64-bit words)
                (10G)
clk_rx_pma      same rates                       SerDes recovered RX parallel clock
==============  ===============================  ==============================================

The four clocks are asynchronous to each other. The PMA clocks change frequency with the speed;
change them only while ``MAC_CTRL.SOFT_RST`` is set.

``dft_cg_test_en`` forces every clock gate open and reaches the gated units' ready and valid
outputs through their run terms without a register (power page), so it is a static level: hold
it low in mission mode and change it only while the host streams are idle, just after a
``clk_host`` edge (as ``pwr_dft_25g`` does), or the host TX TREADY can change between
``clk_host`` edges.

Resets
------

``rst_host_n``, ``rst_core_n``, ``rst_tx_pma_n``, ``rst_rx_pma_n``: active-low, asserted
asynchronously, any order; each is synchronized inside. The datapath of every domain is held in
reset while any of them is low or ``MAC_CTRL.SOFT_RST`` is set. Register windows are reset only
by ``rst_core_n``. The APB slave and the register bridge are reset while either ``rst_host_n``
or ``rst_core_n`` is low; an APB access made then waits (PREADY low) until both are released.
The host streams treat ``MAC_CTRL.SOFT_RST`` like a reset: ``m_axis_rx_tvalid`` is low while it
is set and a frame in progress on the host RX stream is cut without TLAST, so the host
software discards a partly received frame when it sets ``SOFT_RST`` (interface page, "Host RX
stream"). After reset software sets the speed under
soft reset, then enables TX and RX (``sw/vg_drv.c``, ``vg_init``).

A domain's own external reset acts on it at once, without its clock. A reset that comes from
another domain, and ``MAC_CTRL.SOFT_RST``, is asserted and released on the domain's clock
(``vg_cdc_rst_sync_sa``, common cells page), 2 to 3 of its rising edges after the cause, so the
flops it clears, and everything they drive (the handshake outputs of the host streams, the
register bus, register-reset flops and counters), change only just after a rising edge of that
clock. Every crossing of a reset into a domain:

=================  ==================================  =====================================
into               reset (made by)                     from, and its treatment
=================  ==================================  =====================================
``clk_host``       register reset                      ``rst_host_n`` (own): asserted at
                   (``vg_cdc_rst_sync u_rst_host``)    once; no reset from another domain
``clk_host``       datapath reset ``dp_rst_host_n``    ``rst_host_n`` (own): at once;
                   (``vg_cdc_rst_sync_sa               ``rst_core_n``, ``rst_tx_pma_n``,
                   u_dp_rst_host``)                    ``rst_rx_pma_n``, ``SOFT_RST``
                                                       (``clk_core`` register): on
                                                       ``clk_host`` edges
``clk_host``       register path (APB slave, host      ``rst_host_n`` (own, through the
                   sides of the two handshakes;        register reset): at once;
                   ``vg_cdc_rst_sync_sa                ``rst_core_n``: on ``clk_host`` edges
                   u_rst_path_host`` in pwr)
``clk_core``       register reset                      ``rst_core_n`` (own): at once; no
                   (``vg_cdc_rst_sync u_rst_core``)    reset from another domain
``clk_core``       datapath reset ``dp_rst_core_n``    ``rst_core_n`` (own): at once;
                   (``vg_cdc_rst_sync_sa               ``rst_host_n``, ``rst_tx_pma_n``,
                   u_dp_rst_core``)                    ``rst_rx_pma_n``: on ``clk_core``
                                                       edges; ``SOFT_RST`` through the same
                                                       two flops
``clk_core``       register path (bridge, core sides   ``rst_core_n`` (own, through the
                   of the two handshakes;              register reset): at once;
                   ``vg_cdc_rst_sync_sa                ``rst_host_n``: on ``clk_core`` edges
                   u_rst_path_core`` in pwr)
``clk_tx_pma``     datapath reset ``dp_rst_tx_pma_n``  ``rst_tx_pma_n`` (own): at once;
                   (``vg_cdc_rst_sync_sa               ``rst_host_n``, ``rst_core_n``,
                   u_dp_rst_tx_pma``)                  ``rst_rx_pma_n``, ``SOFT_RST``: on
                                                       ``clk_tx_pma`` edges
``clk_rx_pma``     datapath reset ``dp_rst_rx_pma_n``  ``rst_rx_pma_n`` (own): at once;
                   (``vg_cdc_rst_sync_sa               ``rst_host_n``, ``rst_core_n``,
                   u_dp_rst_rx_pma``)                  ``rst_tx_pma_n``, ``SOFT_RST``: on
                                                       ``clk_rx_pma`` edges
=================  ==================================  =====================================

The PMA domains have no register reset. The gated clocks are cut from the free-running clocks
on which the reset synchronizers run, so a flop on a gated clock is cleared just after an edge
of its free-running clock, whether its gate is open or not.

Consequences:

* Host streams: under any reset other than ``rst_host_n``, ``s_axis_tx_tready``,
  ``m_axis_rx_tvalid`` and ``m_axis_cpl_tvalid`` fall just after a rising edge of
  ``clk_host``, so the host and the TX queue manager's frame-position flop (reset by the
  register reset only; TX queue page, "Host side") see the same transfers, and the rest of an
  interrupted frame is discarded to its TLAST (interface page, "Host TX stream").
* Register bus: under ``rst_host_n`` alone the bridge and ``rb_req`` are cleared just after a
  ``clk_core`` edge: a register write is taken whole, or not at all. Under ``rst_core_n`` alone
  PREADY, PRDATA and PSLVERR change only just after a ``clk_host`` edge.
* Crossing cells: the two sides of an asynchronous FIFO, pulse or handshake cell are reset on
  their own clocks, up to 3 edges of each apart. The side reset first shows the other a pointer,
  toggle or request change. A FIFO output, ``dst_valid`` and ``dst_pulse`` change on the third
  edge of the partner's clock after it at the earliest, and ``src_ready`` (handshake) and
  ``src_busy`` (pulse) on the second; the partner's reset is asserted by its third edge after
  the cause, and only logic in that same reset samples ``src_ready`` and ``src_busy``. No flop
  that the partner's reset does not clear takes such a change. (This follows from the cells'
  latencies; no test aims at it.)
* Minimum assertion: both sides of every crossing cell must be in reset at the same time, so a
  reset, or ``SOFT_RST``, must stay asserted for at least four cycles of the slowest of the four
  clocks (24.8 ns with the PMA clocks at the 10G rate). ``SOFT_RST``, set and cleared by two APB
  writes, is always longer.
* Clocks: every clock must run while a reset of another domain or ``SOFT_RST`` is asserted,
  since that assertion is taken on the clock; a domain's own reset acts without it. Release
  needs the clock in every case.

The first two points are checked in every top-level bench by the bound edge checker
(``dv/sva/vg_clk_edge_sva.sv``, ``dv/sva/clk_edge_bind.sv``); ``make test-tx_reset_async``
asserts each reset at random points inside a clock cycle under host traffic and a register
write.

Constraints (SDC intent)
------------------------

``syn/vg_tsn_mac.sdc``: the four clocks at the rates above (PMA clocks at the 25G rate). Every
crossing is a synchronizer, a gray-coded FIFO pointer or a handshake whose data is held stable
while its request crosses; each pair of clocks gets a ``set_max_delay -ignore_clock_latency`` of
the smaller of the two periods (so that the bits of a gray pointer, and held handshake data,
arrive within one destination cycle) and ``set_false_path -hold``. No clock-group exception is
used, so no crossing is left untimed. Every port has a maximum input or output delay of 30% of
the period against the clock of its interface (setup) and a minimum delay of 0 (hold), given
apart with ``-max`` and ``-min``; asynchronous inputs (resets, signal detect, quiesce request,
capture input) are timed against the clock of their first synchronizer in the same way. The
minimum of 0 is not a figure of the SoC: it checks an input as if it changed at the clock edge
and an output as if its receiver had no hold time. Replace it with the SoC's figures where they
are known: the earliest change of the driving register after the edge as ``-min`` input delay,
and the receiving register's hold time ``Th`` as ``-min`` output delay ``-Th``. No flow of this
repository checks hold at these ports: ``make synth`` times setup only, before placement, and
``make pnr`` lays out the units, whose ports have their own delays ("Synthesis and layout",
"Constraints"); the hold check at the top-level ports is the SoC's layout's. No multicycle or
false path inside a domain.

Macros
------

==========================  ==============  =====================================================
macro                       gateway         sensor port
==========================  ==============  =====================================================
fakeram7_256x256            16              \- (TX and RX packet buffers, eight each)
fakeram_256x128             \-              2 (TX and RX packet buffers)
fakeram_256x64              2               \- (gateway: TX queue manager descriptor RAM;
                                            stream-gate list RAM, 8 gates x 2 banks x 16
                                            entries of 64 bits)
fakeram7_128x64             8               \- (gateway selector list banks: two banks of two
                                            halves, two macros side by side each)
fakeregfile_128x64          12              10 (statistics: live and snapshot RAMs of the four
                                            pipes, and of the per-stream-filter pipe, two
                                            each on the gateway, one each on the sensor port)
==========================  ==============  =====================================================

Counts are those of the elaborated design of each configuration as the RAM wrappers map it
(``make elab``: the Yosys ``stat`` of the flattened design in ``build/elab/<cfg>.log``), not of
a synthesized netlist. The macros have no write mask and no reset; the RAM wrappers write whole
words and the design never reads a word it has not written.

Software
--------

``sw/vg_regs.h`` is generated from ``rtl/include/vg_regmap.vh`` by ``sw/gen_regs_h.py``
(``make lint`` checks that they match); ``sw/vg_drv.c`` is a small driver (bring-up, address
filter, interrupt service, lock). The register map is ``doc/registers.rst``.

Flow control
------------

The block acts on received PAUSE frames (IEEE 802.3 Annex 31B) or PFC frames (IEEE 802.1Q
Clause 36) by pausing the selector (``RXM_CTRL``), and sends PFC (or PAUSE) frames from the
per-class levels of the RX buffer (``RXC_XOFF[c]``, ``RXC_XON[c]``, ``TXFR_FC_CTRL.AUTO_EN``;
RX classifier page, "Flow-control levels"; TX framer page, "PAUSE/PFC generator"). A class is
lossless only when its XOFF threshold leaves room for everything that can still arrive after
the fill reaches it, and when the other classes cannot take that room. The reset values never
raise XOFF. ``vg_fc_setup`` in ``sw/vg_drv.c`` applies the settings of the examples below.

Headroom of a lossless class
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From the octet at the PMA RX input that brings the class fill to ``RXC_XOFF``, frames of the
class may keep arriving at line rate until the end of the partner's last frame. The line time
of that round trip, in octets (0.32 ns an octet at 25G, 0.8 ns at 10G), is the sum of:

==========  ===========================================================  ======================
term        what                                                         figure
==========  ===========================================================  ======================
D_blk       the block's own path: PCS RX, rate adapter, RX MAC, the      400 ns allowance
            class fill, the level, the generator, merge, framer and
            PCS TX to the PMA TX output
T_tx        the frame on the TX line that the PFC frame waits for (a     L_max + 24 octets
            control frame never cuts a frame; preamble 8, IPG up to 15
            with the deficit idle count, one octet spare)
T_pfc       the PFC frame with preamble and IPG                          84 octets
T_link      link response: from the last bit of the PFC frame at this    per example
            block's PMA TX output to the start of the partner's last
            frame of the class at its PMA RX input (both PHYs, the
            cable both ways, the partner's reaction)
T_last      the partner's last frame with preamble and IPG               L_max + 20 octets
==========  ===========================================================  ======================

``L_max`` is the longest frame on any class, octets with FCS (``MAX_FRAME_LEN``, which the
design enforces on both directions). D_blk is an allowance that covers the pipelines of the
unit pages; it is not measured on its own by any make target (the tests named below check
each example as a whole). A frame of ``L`` octets takes ``ceil((ceil(L / line octets) + 1) /
8)`` RX pages (RX classifier page, "Buffer organisation"), so at line rate the most pages per
line octet is the largest ``pages(L) / (L + 20)`` for ``L`` from 64 to ``L_max``: one page per
84 line octets (64-octet frames) in both examples below. The headroom is

``H = ceil(W / 84) + 2`` pages, ``W = D_blk + T_tx + T_pfc + T_link + T_last``,

the two pages covering the frame being received when the fill reaches XOFF and the rounding
(the 20 octets of preamble and IPG a frame are an average: the deficit idle count lets single
gaps fall to 9 octets, and at 100 ppm the rate adapter deletes a column about every 10,000
words; both are far below one page over the round trip).
The settings must keep

``RXC_XOFF[lossless] + H + (sum of RXC_LIMIT[c] over the other classes) <= pages - 2``

(two pages are the spare pages of the two write contexts), with every other class's
``RXC_LIMIT`` at least the pages of one ``L_max`` frame (a frame that needs more is always
dropped), the lossless class's ``RXC_LIMIT`` at its reset value, and ``RXC_XON`` below
``RXC_XOFF`` (the examples take half). The frames of the other classes are tail-dropped at
their limits and never take the lossless class's room.

Figures of the standards (their tables were not at hand here; the figures are those that the
"E-tile Hard IP User Guide", register "PFC Holdoff Quanta", and "How to Compute Headroom for
Lossless Ethernet Links (Part 2)", section "Worst-case delay components", quote from them; test
plan, "Flow control"):

* pause_quanta: 512 bit times.
* Reaction time, IEEE 802.3 Annex 31B, "Timing considerations for PAUSE operation" (table of
  PAUSE reaction timing), which PFC takes over (IEEE 802.3 Annex 31D): 60 pause_quanta at
  10 Gb/s (30,720 bit times, 3072 ns), 80 pause_quanta at 25 Gb/s (40,960 bit times,
  1638.4 ns).
* PHY delay, the sum of the transmit and receive data delays of one PHY in the IEEE 802.3
  delay constraints: 8192 bit times at 10 Gb/s (819.2 ns), 6144 bit times at 25 Gb/s
  (245.76 ns). The examples count it for both ends, which also covers this block's PCS a
  second time (it is in D_blk).
* Cable: 5 ns per metre.

Worked example: gateway
~~~~~~~~~~~~~~~~~~~~~~~

64 KB RX buffer: 256 pages of 256 octets, 254 usable. A standard link partner (reaction time
and PHY delay as above) on a link of at most 15 m (user's rule), ``L_max`` 1518:

==============================  ==============================  ==============================
term                            25G                             10G
==============================  ==============================  ==============================
D_blk (400 ns)                  1250 octets                     500 octets
T_tx (1518 + 24)                1542                            1542
T_pfc                           84                              84
T_link                          150 ns cable + 2 x 245.76 ns    150 ns cable + 2 x 819.2 ns
                                PHY + 1638.4 ns reaction =      PHY + 3072 ns reaction =
                                2279.92 ns: 7124.75 octets      4860.4 ns: 6075.5 octets
T_last (1518 + 20)              1538                            1538
W                               11,538.75 octets                9739.5 octets
H = ceil(W / 84) + 2            138 + 2 = 140 pages             116 + 2 = 118 pages
==============================  ==============================  ==============================

Settings (the same at both speeds; 25G needs the larger headroom): ``MAX_FRAME_LEN`` 1518; class
6 lossless, ``RXC_XOFF[6]`` 44, ``RXC_XON[6]`` 22; classes 0 to 5 and 7 ``RXC_LIMIT`` 10 pages
(a 1518-octet frame takes 7), ``RXC_XOFF`` at reset; check ``44 + 140 + 7 x 10 = 254 <= 254``
(232 at 10G). The buffer holds the headroom of one lossless class only: a second one would need
another 140 pages at 25G. ``TXFR_FC_XOFF_QUANTA`` 1000, ``TXFR_FC_REFRESH`` 600 quanta (the
refresh reaches the partner after at most 600 quanta plus T_tx, T_pfc and one way of the link,
about 45 quanta at either speed, well before the 1000 quanta lapse), ``TXFR_FC_CTRL`` PFC mode with ``AUTO_EN``,
``RXM_CTRL`` FC_EN with PFC_MODE, the TX queue limits of the rule below (32 pages a class).
Checked at 25G by ``make test-fc_tx_xoff_25g`` (a partner that honours the PFC frames as late
as the example allows, host TX frames of 1138 to 1518 octets ahead of the PFC frames) and
``make test-fc_loopback_pfc_25g`` (the block as its own partner); the 10G column is not run
by a test. Measured (one run per seed on commit 2378d13, before the later RTL commits):
``fc_xoff_burst_fill_pages`` 118 and 113
pages (seeds 1, 2; 64-octet frames back to back with the host RX stalled, against the 184 of
XOFF plus headroom) and ``fc_xoff_tail_drops`` 0 (``make test-fc_tx_xoff_25g``);
``fc_loopback_tail_drops`` 0 (``make test-fc_loopback_pfc_25g``).

Worked example: sensor port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

4 KB RX buffer: 32 pages of 128 octets, 30 usable, 10G. The standard's reaction time alone is
3840 line octets at 10G, 30 pages even at the best page use (a 1518-octet frame takes 12 pages
for 1538 line octets): the buffer cannot make a class lossless against a partner that takes
the time the standard allows. The example therefore rests on a user's rule for the link:
``T_link`` at most 600 ns (partner, both PHYs and the cable both ways). This block as the
partner, with no cable, keeps it (``make test-fc_sensor_loopback_pfc_10g`` checks its worst
reaction against 600 ns).

==============================  ==============================
term                            10G
==============================  ==============================
D_blk (400 ns)                  500 octets
T_tx (112 + 24)                 136
T_pfc                           84
T_link (600 ns)                 750
T_last (112 + 20)               132
W                               1602 octets
H = ceil(W / 84) + 2            20 + 2 = 22 pages
==============================  ==============================

Settings: ``MAX_FRAME_LEN`` 112, the largest frame for which the buffer suffices: a frame of
113 to 240 octets takes two pages (nine lines or more), the page use rises to two pages per 133
line octets, and with ``L_max`` 113 the headroom is ``ceil(1604 / 66.5) + 2 = 27`` pages, which
with the other class's two-page limit leaves an XOFF of 1 page, no room for an XON between
empty and XOFF. Class 0 lossless, ``RXC_XOFF[0]`` 4, ``RXC_XON[0]`` 2; class 1 ``RXC_LIMIT`` 4
pages (four frames); check ``4 + 22 + 4 = 30 <= 30``. The quanta, refresh and mode as for the
gateway; TX queue limits 16 pages a class. A variant that is not run by a test: the other
class's frames up to 368 octets (``MAX_FRAME_LEN`` 368, T_tx 392, H = ceil(1858 / 84) + 2 =
25, class 1 ``RXC_LIMIT`` 3, ``RXC_XOFF[0]`` 2, ``RXC_XON[0]`` 1) with the lossless class
kept to 112 octets by the user (the design has one frame limit for every class). Checked by
``make test-fc_sensor_tx_xoff_10g`` and ``make test-fc_sensor_loopback_pfc_10g``. Measured (one
run per seed on commit 2378d13, before the later RTL commits): ``fc_xoff_burst_fill_pages`` 19
pages in both seeds (against the 26
of XOFF plus headroom), ``fc_xoff_tail_drops`` 0 (``make test-fc_sensor_tx_xoff_10g``); the
block's worst reaction as its own partner 3972 bit times, 397 ns, within the 600 ns of the
rule, and ``fc_loopback_tail_drops`` 0 (``make test-fc_sensor_loopback_pfc_10g``, seed 1).

Paused classes and the TX buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host TX stream is one FIFO: a frame that cannot get a page (its class at ``TXQ_LIMIT``, or
no free page) waits in it and every frame behind it waits too (TX queue page, "Writer and
admission"). A class paused by the partner keeps its frames in the buffer; at the reset limits
(every class may take the whole buffer) its frames fill it and host TX stops for every class
until the pause ends, indefinitely with a partner that keeps refreshing XOFF. When
``RXM_CTRL.FC_EN`` is set:

1. Give every class a ``TXQ_LIMIT`` with the sum over the classes at most the TX pages
   (``TXQ_PAGE_INFO``), so that a paused class never takes the pages of another class, and
   each limit at least the pages of the class's longest frame (``ceil(L / page octets)``; a
   frame that needs more is dropped) and at least ``P``, the pages of a frame of
   ``MAX_FRAME_LEN`` (below). The driver shares the pages out equally: gateway 256 / 8 = 32
   pages a class (8 KB, five 1518-octet frames of 6 pages); sensor port 32 / 2 = 16 pages a
   class (2 KB, one 1518-octet frame of 12 pages, or sixteen frames of up to 128 octets).
2. Present a frame of class ``c`` on the host stream only when it fits. A host DMA engine does
   so with the ``host_tx_space`` port and its presenting rule ("Host TX space status" below).
   Software that feeds the stream itself may instead count: the pages of the frames of ``c``
   presented and not yet sent, plus its own, at most ``TXQ_LIMIT[c]``; software that does not
   track when its frames leave counts from ``TXQ_FILL[c]`` plus the pages of the frames of
   ``c`` presented since that read (``vg_fc_tx_room`` in ``sw/vg_drv.c``). The design does not
   enforce this step (user's rule).

Then no accepted frame waits for a page behind a paused class, and the other classes keep the
line. With limits of 32 pages a class the gateway keeps 25G busy with one class alone as long
as software presents the next frame when room appears (8 KB is 2.6 us of line time; by
reasoning, not measured by a make target). The flow-control tests obey both steps
(``host_frames_fit`` in ``dv/tests/fc/vg_fc_test_base.svh``, the software count), and the
resume check of their pause checker runs at every idle check.

Host TX space status
~~~~~~~~~~~~~~~~~~~~

``host_tx_space[NUM_CLASSES-1:0]`` (``clk_host``, registered; TX queue page, "Host TX space
status"): bit ``c`` is 1 while queue ``c`` can take one more frame of ``MAX_FRAME_LEN`` within
``TXQ_LIMIT[c]`` and the free pages. With ``P = ceil((MAX_FRAME_LEN - 4) / page octets)`` (page
octets from ``TXQ_PAGE_INFO``: 256 on the gateway, 128 on the sensor port; 6 and 12 pages at
``MAX_FRAME_LEN`` 1518) the bit is ``TXQ_FILL[c] + P <= TXQ_LIMIT[c]`` and ``TXQ_FREE >= P`` as
the TX queue counted them a few cycles earlier. It is 0 during any datapath reset (any external
reset or ``MAC_CTRL.SOFT_RST``). ``TXQ_TX_SPACE`` (0x4070) reads the same status on the core
side, for software.

The bit is computed in ``clk_core`` and synchronized bit by bit to ``clk_host``, so it can be
late: ``W``, the worst-case lag from the transfer of a frame's TLAST beat to a bit that counts
all of that frame's pages, is **41 host cycles on the gateway and 26 on the sensor port**
(design figures from the pipeline: the beats that can wait in the host FIFO ahead of the
frame, the counters and the crossing; TX queue page). A late bit is safe only under this rule:

* A frame of class ``c`` is *uncounted* from the cycle in which its first beat is presented
  until ``W`` host cycles after the cycle in which its TLAST beat is transferred. The frames
  still being sent, those waiting in the host FIFO behind others, and those whose pages are
  still crossing are all uncounted.
* Present the first beat of a frame of class ``c`` of ``L`` octets (without FCS) only in a
  cycle in which ``host_tx_space[c]`` is 1 and the pages of the uncounted frames of class
  ``c`` plus ``ceil(L / page octets)`` are at most ``P``. AXI4-Stream then holds the beat until
  it is taken; the host does not withdraw it.
* The simplest form: at most one uncounted frame per class. A host that keeps one descriptor
  ring per class presents the head frame of a ring whose bit is 1 and whose previous frame's
  TLAST went at least ``W`` cycles ago, and skips the rings whose bit is 0 (for example a class
  held by PFC) instead of waiting on them.
* The limits obey step 1 above (sum at most the TX pages, each at least ``P``); then the free
  pages always hold every class's room and the rule is per class. With limits that overbook
  the buffer (the reset values), count the uncounted frames of every class, not only of
  ``c``. ``TXQ_LIMIT`` and ``MAX_FRAME_LEN`` are not changed while frames are uncounted (they
  are lockable configuration).

Under the rule every page a presented frame needs is free and within its limit when the
writer gets to it, so the frame enters the buffer at once and no frame of another class waits
behind it. The rule costs throughput on one class alone: at most ``P`` pages per ``W`` cycles
beyond the frames' transfer time, which on the gateway at 25G is about 90% of the line with
1518-octet frames and 98% with 64-octet frames (by reasoning; no make target measures it); two
or more active classes fill the line. The design does not enforce the rule: a frame presented
against it is still stored whole once room appears, with the head-of-line wait of step 2.
