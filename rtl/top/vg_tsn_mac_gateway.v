// Gateway configuration of Volga-MAC: 10/25G, 128-bit host bus, 64 KB buffers, eight classes.
// Port widths are literal here and checked against the parameters from vg_cfg_gateway.vh;
// ports as vg_tsn_mac (doc/uarch/top.rst).
module vg_tsn_mac_gateway (
  // clocks and resets
  input  wire         clk_host,
  input  wire         rst_host_n,
  input  wire         clk_core,
  input  wire         rst_core_n,
  input  wire         clk_tx_pma,
  input  wire         rst_tx_pma_n,
  input  wire         clk_rx_pma,
  input  wire         rst_rx_pma_n,
  // host TX stream (AXI4-Stream slave, clk_host)
  input  wire         s_axis_tx_tvalid,
  output wire         s_axis_tx_tready,
  input  wire [127:0] s_axis_tx_tdata,
  input  wire [ 15:0] s_axis_tx_tkeep,
  input  wire         s_axis_tx_tlast,
  input  wire [  2:0] s_axis_tx_tdest,
  input  wire [ 10:0] s_axis_tx_tuser,
  // host TX space status (clk_host, registered), one bit per class
  output wire [  7:0] host_tx_space,
  // host RX stream (AXI4-Stream master, clk_host)
  output wire         m_axis_rx_tvalid,
  input  wire         m_axis_rx_tready,
  output wire [127:0] m_axis_rx_tdata,
  output wire [ 15:0] m_axis_rx_tkeep,
  output wire         m_axis_rx_tlast,
  output wire [  2:0] m_axis_rx_tdest,
  output wire [ 95:0] m_axis_rx_tuser,
  // timestamp completion stream (AXI4-Stream master, clk_host)
  output wire         m_axis_cpl_tvalid,
  input  wire         m_axis_cpl_tready,
  output wire [ 95:0] m_axis_cpl_tdata,
  output wire         m_axis_cpl_tlast,
  // APB4 slave (clk_host)
  input  wire         apb_psel,
  input  wire         apb_penable,
  input  wire         apb_pwrite,
  input  wire [ 15:0] apb_paddr,
  input  wire [ 31:0] apb_pwdata,
  input  wire [  3:0] apb_pstrb,
  input  wire [  2:0] apb_pprot,
  output wire         apb_pready,
  output wire [ 31:0] apb_prdata,
  output wire         apb_pslverr,
  // interrupt (clk_host level)
  output wire         irq,
  // PMA
  output wire [ 63:0] pma_tx_data,
  input  wire [ 63:0] pma_rx_data,
  input  wire         pma_rx_signal_detect,
  // power controller
  input  wire         quiesce_req,
  output wire         quiesce_accept,
  output wire         quiesce_deny,
  output wire         wake,
  // timing
  output wire         pps_out,
  input  wire         capture_in,
  // DFT
  input  wire         dft_cg_test_en
);
  `include "vg_cfg_gateway.vh"
  generate
    if (128 != VG_GW_HOST_DW) begin : g_bad_hdw
      vg_param_error_wrapper_host_dw u_error ();
    end
    if (8 != VG_GW_NUM_CLASSES) begin : g_bad_nc
      vg_param_error_wrapper_num_classes u_error ();
    end
  endgenerate

  vg_tsn_mac #(
    .HOST_DW         (VG_GW_HOST_DW),
    .NUM_CLASSES     (VG_GW_NUM_CLASSES),
    .TX_BUF_BYTES    (VG_GW_TX_BUF_BYTES),
    .RX_BUF_BYTES    (VG_GW_RX_BUF_BYTES),
    .GCL_ENTRIES     (VG_GW_GCL_ENTRIES),
    .NUM_CBS         (VG_GW_NUM_CBS),
    .HAS_25G         (VG_GW_HAS_25G),
    .HAS_FEC         (VG_GW_HAS_FEC),
    .PSFP_SID_ENTRIES(VG_GW_PSFP_SID_ENTRIES),
    .PSFP_FILTERS    (VG_GW_PSFP_FILTERS),
    .PSFP_GATES      (VG_GW_PSFP_GATES),
    .PSFP_GCL_ENTRIES(VG_GW_PSFP_GCL_ENTRIES),
    .PSFP_METERS     (VG_GW_PSFP_METERS)
  ) u_mac (
    .clk_host            (clk_host),
    .rst_host_n          (rst_host_n),
    .clk_core            (clk_core),
    .rst_core_n          (rst_core_n),
    .clk_tx_pma          (clk_tx_pma),
    .rst_tx_pma_n        (rst_tx_pma_n),
    .clk_rx_pma          (clk_rx_pma),
    .rst_rx_pma_n        (rst_rx_pma_n),
    .s_axis_tx_tvalid    (s_axis_tx_tvalid),
    .s_axis_tx_tready    (s_axis_tx_tready),
    .s_axis_tx_tdata     (s_axis_tx_tdata),
    .s_axis_tx_tkeep     (s_axis_tx_tkeep),
    .s_axis_tx_tlast     (s_axis_tx_tlast),
    .s_axis_tx_tdest     (s_axis_tx_tdest),
    .s_axis_tx_tuser     (s_axis_tx_tuser),
    .host_tx_space       (host_tx_space),
    .m_axis_rx_tvalid    (m_axis_rx_tvalid),
    .m_axis_rx_tready    (m_axis_rx_tready),
    .m_axis_rx_tdata     (m_axis_rx_tdata),
    .m_axis_rx_tkeep     (m_axis_rx_tkeep),
    .m_axis_rx_tlast     (m_axis_rx_tlast),
    .m_axis_rx_tdest     (m_axis_rx_tdest),
    .m_axis_rx_tuser     (m_axis_rx_tuser),
    .m_axis_cpl_tvalid   (m_axis_cpl_tvalid),
    .m_axis_cpl_tready   (m_axis_cpl_tready),
    .m_axis_cpl_tdata    (m_axis_cpl_tdata),
    .m_axis_cpl_tlast    (m_axis_cpl_tlast),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pprot           (apb_pprot),
    .apb_pready          (apb_pready),
    .apb_prdata          (apb_prdata),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq),
    .pma_tx_data         (pma_tx_data),
    .pma_rx_data         (pma_rx_data),
    .pma_rx_signal_detect(pma_rx_signal_detect),
    .quiesce_req         (quiesce_req),
    .quiesce_accept      (quiesce_accept),
    .quiesce_deny        (quiesce_deny),
    .wake                (wake),
    .pps_out             (pps_out),
    .capture_in          (capture_in),
    .dft_cg_test_en      (dft_cg_test_en)
  );
endmodule
