Top level ``vg_tsn_mac``
========================

Parameters
----------

==============  =========  ======================================================
parameter       default    meaning (checked at elaboration)
==============  =========  ======================================================
HOST_DW         128        host TX/RX TDATA width: 64 or 128, with either buffer
                           size
NUM_CLASSES     8          traffic classes: 2 to 8
TX_BUF_BYTES    65536      TX packet buffer: 4096 (128-bit lines) or 65536
                           (256-bit lines), with either HOST_DW
RX_BUF_BYTES    65536      RX packet buffer: 4096 or 65536
GCL_ENTRIES     256        gate control list entries: 8 to 256, power of two
NUM_CBS         4          credit-based shapers: 1 to 4, at most NUM_CLASSES
HAS_25G         1          25G capable: 0 or 1
==============  =========  ======================================================

Wrappers ``vg_tsn_mac_gateway`` and ``vg_tsn_mac_sensor`` set these from
``vg_cfg_gateway.vh`` and ``vg_cfg_sensor.vh`` and have the same ports.

Ports
-----

=============================  ===  ==========  ===============================================
port                           dir  width       meaning
=============================  ===  ==========  ===============================================
**clocks and resets**
clk_host                       in   1           host and APB clock, 250 MHz
rst_host_n                     in   1           asynchronous active-low reset
clk_core                       in   1           MAC core clock, 390.625 MHz
rst_core_n                     in   1
clk_tx_pma                     in   1           TX PMA clock, 402.83 MHz (25G) / 161.13 MHz (10G)
rst_tx_pma_n                   in   1
clk_rx_pma                     in   1           recovered RX PMA clock, same rates
rst_rx_pma_n                   in   1
**host TX stream**                              AXI4-Stream slave, ``clk_host``
s_axis_tx_tvalid               in   1
s_axis_tx_tready               out  1
s_axis_tx_tdata                in   HOST_DW
s_axis_tx_tkeep                in   HOST_DW/8
s_axis_tx_tlast                in   1
s_axis_tx_tdest                in   3           traffic class
s_axis_tx_tuser                in   11          timestamp command, ID, abort
**host TX space status**                        ``clk_host``, registered
host_tx_space                  out  NC          ``NC`` = ``NUM_CLASSES``; bit ``c``: class
                                                ``c`` can take one more frame of
                                                ``MAX_FRAME_LEN`` within its limit and the
                                                free pages; 0 during a datapath reset
                                                (integration guide, "Host TX space status")
**host RX stream**                              AXI4-Stream master, ``clk_host``
m_axis_rx_tvalid               out  1
m_axis_rx_tready               in   1
m_axis_rx_tdata                out  HOST_DW
m_axis_rx_tkeep                out  HOST_DW/8
m_axis_rx_tlast                out  1
m_axis_rx_tdest                out  3
m_axis_rx_tuser                out  96          status and timestamp, last beat
**completion stream**                           AXI4-Stream master, ``clk_host``
m_axis_cpl_tvalid              out  1
m_axis_cpl_tready              in   1
m_axis_cpl_tdata               out  96
m_axis_cpl_tlast               out  1
**APB4 slave**                                  ``clk_host``
apb_psel                       in   1
apb_penable                    in   1
apb_pwrite                     in   1
apb_paddr                      in   16
apb_pwdata                     in   32
apb_pstrb                      in   4
apb_pprot                      in   3           accepted, not checked
apb_pready                     out  1
apb_prdata                     out  32
apb_pslverr                    out  1
**interrupt**
irq                            out  1           level, ``clk_host``
**PMA**
pma_tx_data                    out  64          ``clk_tx_pma``, bit 0 first on the line
pma_rx_data                    in   64          ``clk_rx_pma``, bit 0 first
pma_rx_signal_detect           in   1           asynchronous level
**power**
quiesce_req                    in   1           asynchronous level from the power controller
quiesce_accept                 out  1           ``clk_host`` level: the block is quiesced
quiesce_deny                   out  1           ``clk_host`` level: the request is denied
wake                           out  1           ``clk_host`` level: a wake event while quiesced
**timing**
pps_out                        out  1           ``clk_core``
capture_in                     in   1           asynchronous
**DFT**
dft_cg_test_en                 in   1           forces every clock gate open
=============================  ===  ==========  ===============================================

The port groups are the architecture's final list with one group added: the host TX space
status (``host_tx_space``), so that a host can keep the frames of a class that PFC holds, or
that is at its TX queue limit, out of the single host TX stream, where they would block every
other class (TX queue page, "Host TX space status"). No other port is added. ``apb_pprot`` is
the one input the design does not use.

Clock gating
------------

The top level holds the nine clock gates, one ``vg_clk_gate`` each (``u_cg_<u>``), with
``en`` from ``pwr_gate_en[g]`` of ``vg_pwr`` (bit = gate number, ``doc/registers.rst``) and
``test_en`` from ``dft_cg_test_en``. Each gate's output ``clk_<u>`` is the clock pin of its
unit's logic: ``clk_host`` and ``clk_core`` of ``vg_txq`` take ``clk_txq_host`` and
``clk_txq_core``, ``clk_core`` and ``clk_host`` of ``vg_rxcls`` take ``clk_rxcls_core`` and
``clk_rxcls_host``, and ``clk_core`` of ``vg_tsel``, ``vg_txmm``, ``vg_txfr``, ``vg_rxmac`` and
``vg_stats`` take ``clk_tsel``, ``clk_txmm``, ``clk_txfr``, ``clk_rxmac`` and ``clk_stats``. A
unit with an ungated part takes the free-running ``clk_core`` on ``clk_core_aon``;
``vg_txq`` takes the free-running ``clk_host`` on ``clk_host_aon`` for the synchronizer of
``host_tx_space``, and the free-running ``clk_core`` on ``clk_core_aon`` for the host FIFO's
write-pointer synchronizer. The PCS, the
rate adapter, the time-stamp unit, ``vg_pwr`` and the reset synchronizers run on the
free-running clocks.

``pwr_run[g]`` reaches each unit as ``pwr_run_<u>``; the unit idle flags go to ``vg_pwr`` as
``unit_idle[g]``. The quiesce ports connect straight to ``vg_pwr``, which synchronizes them
(power page, "Quiesce"). The sequencer's interrupt events enter the global registers as causes
18 to 20.

Timing: ``syn/vg_tsn_mac.sdc`` has no constraint for the gated clocks. The ASAP7 cell behind
``vg_clk_gate`` (``ICGx1_ASAP7_75t_R``) is described in its Liberty model as an integrated
clock-gate cell (``latch_posedge_precontrol``) with timing arcs from ``CLK`` to ``GCLK`` and
setup and hold checks of ``ENA`` against the rising ``CLK``, so static timing carries each
clock through the cell to the gated unit and checks the enable without a generated clock. This
was read from the Liberty model; no synthesis or timing run was made with the gates in place.
The enable comes from a flop of the same clock in ``vg_pwr`` through one OR of registered terms
and the hold compare.
