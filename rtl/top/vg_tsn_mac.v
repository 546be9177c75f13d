// Volga-MAC top level: 10/25 Gb/s time-sensitive Ethernet MAC with 10GBASE-R/25GBASE-R PCS.
// Host TX -> txq -> tsel/txmm -> txfr -> pcs_tx -> PMA; PMA -> pcs_rx -> rxra -> rxmac ->
// rxcls -> host RX; APB4 -> pwr -> core register bus to every unit window; tsu (PTP time to
// tsel and txfr, timestamps, completion stream, PPS, capture); stats (every event record).
// Resets: per domain, a register reset (that domain's external reset, synchronized) and a
// datapath reset (all four external resets and MAC_CTRL.SOFT_RST), asserted at once by the
// domain's own reset and on the domain's clock by any other (doc/integration.rst, "Resets").
// Parameters are checked at elaboration.
// Power: nine gated clocks, each from one vg_clk_gate here with its enable from pwr; the PCS,
// rate adapter, time-stamp unit and pwr run on the free-running clocks (doc/uarch/pwr.rst).
module vg_tsn_mac #(
  parameter integer HOST_DW          = 128,    // host TDATA width: 64 or 128
  parameter integer NUM_CLASSES      = 8,      // traffic classes: 2..8
  parameter integer TX_BUF_BYTES     = 65536,  // TX packet buffer: 4096 or 65536
  parameter integer RX_BUF_BYTES     = 65536,  // RX packet buffer: 4096 or 65536
  parameter integer GCL_ENTRIES      = 256,    // gate control list entries: 8..256, power of two
  parameter integer NUM_CBS          = 4,      // credit-based shapers: 1..4
  parameter integer HAS_25G          = 1,      // 25G capable
  parameter integer HAS_FEC          = 1,      // BASE-R FEC (IEEE 802.3 Clause 74) built
  parameter integer PSFP_SID_ENTRIES = 32,     // stream identification entries: 1..32
  parameter integer PSFP_FILTERS     = 32,     // stream filters: 1..32
  parameter integer PSFP_GATES       = 8,      // stream gates: 1..8
  parameter integer PSFP_GCL_ENTRIES = 16,     // entries of each stream gate's list
  parameter integer PSFP_METERS      = 16      // flow meters: 1..16
) (
  // clocks and resets
  input  wire                 clk_host,
  input  wire                 rst_host_n,
  input  wire                 clk_core,
  input  wire                 rst_core_n,
  input  wire                 clk_tx_pma,
  input  wire                 rst_tx_pma_n,
  input  wire                 clk_rx_pma,
  input  wire                 rst_rx_pma_n,
  // host TX stream (AXI4-Stream slave, clk_host)
  input  wire                 s_axis_tx_tvalid,
  output wire                 s_axis_tx_tready,
  input  wire [  HOST_DW-1:0] s_axis_tx_tdata,
  input  wire [HOST_DW/8-1:0] s_axis_tx_tkeep,
  input  wire                 s_axis_tx_tlast,
  input  wire [          2:0] s_axis_tx_tdest,
  input  wire [         10:0] s_axis_tx_tuser,
  // host TX space status (clk_host, registered): class c can take one more frame of the
  // maximum length (doc/integration.rst, "Host TX space status"); its range is wider than the
  // others, which keep their alignment (formatter off for this line)
  // verilog_format: off
  output wire [NUM_CLASSES-1:0] host_tx_space,
  // verilog_format: on
  // host RX stream (AXI4-Stream master, clk_host)
  output wire                 m_axis_rx_tvalid,
  input  wire                 m_axis_rx_tready,
  output wire [  HOST_DW-1:0] m_axis_rx_tdata,
  output wire [HOST_DW/8-1:0] m_axis_rx_tkeep,
  output wire                 m_axis_rx_tlast,
  output wire [          2:0] m_axis_rx_tdest,
  output wire [         95:0] m_axis_rx_tuser,
  // timestamp completion stream (AXI4-Stream master, clk_host)
  output wire                 m_axis_cpl_tvalid,
  input  wire                 m_axis_cpl_tready,
  output wire [         95:0] m_axis_cpl_tdata,
  output wire                 m_axis_cpl_tlast,
  // APB4 slave (clk_host)
  input  wire                 apb_psel,
  input  wire                 apb_penable,
  input  wire                 apb_pwrite,
  input  wire [         15:0] apb_paddr,
  input  wire [         31:0] apb_pwdata,
  input  wire [          3:0] apb_pstrb,
  input  wire [          2:0] apb_pprot,
  output wire                 apb_pready,
  output wire [         31:0] apb_prdata,
  output wire                 apb_pslverr,
  // interrupt (clk_host level)
  output wire                 irq,
  // PMA
  output wire [         63:0] pma_tx_data,
  input  wire [         63:0] pma_rx_data,
  input  wire                 pma_rx_signal_detect,
  // power controller
  input  wire                 quiesce_req,
  output wire                 quiesce_accept,
  output wire                 quiesce_deny,
  output wire                 wake,
  // timing
  output wire                 pps_out,
  input  wire                 capture_in,
  // DFT
  input  wire                 dft_cg_test_en
);
  `include "vg_regmap.vh"
  `include "vg_sideband.vh"
  localparam integer NC = NUM_CLASSES;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  generate
    if (HOST_DW != 64 && HOST_DW != 128) begin : g_bad_host_dw
      vg_param_error_host_dw u_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_bad_classes
      vg_param_error_num_classes u_error ();
    end
    if (TX_BUF_BYTES != 4096 && TX_BUF_BYTES != 65536) begin : g_bad_tx_buf
      vg_param_error_tx_buf_bytes u_error ();
    end
    if (RX_BUF_BYTES != 4096 && RX_BUF_BYTES != 65536) begin : g_bad_rx_buf
      vg_param_error_rx_buf_bytes u_error ();
    end
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (GCL_ENTRIES & (GCL_ENTRIES - 1)) != 0)
    begin : g_bad_gcl
      vg_param_error_gcl_entries u_error ();
    end
    if (NUM_CBS < 1 || NUM_CBS > 4 || NUM_CBS > NUM_CLASSES) begin : g_bad_cbs
      vg_param_error_num_cbs u_error ();
    end
    if (HAS_25G != 0 && HAS_25G != 1) begin : g_bad_25g
      vg_param_error_has_25g u_error ();
    end
    if (HAS_FEC != 0 && HAS_FEC != 1) begin : g_bad_fec
      vg_param_error_has_fec u_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------
  wire reg_rst_host_n;
  wire reg_rst_core_n;
  wire dp_rst_host_n;
  wire dp_rst_core_n;
  wire dp_rst_tx_pma_n;
  wire dp_rst_rx_pma_n;
  wire pwr_soft_rst;
  wire dp_rst_all_n;
  wire reg_path_rst_n;

  // The register path (APB slave, handshakes, bridge) is reset by either external register reset.
  assign reg_path_rst_n = rst_host_n & rst_core_n;

  // Any external reset or the soft reset resets the datapath of every domain. Each domain takes
  // it through a vg_cdc_rst_sync_sa: its own external reset clears the datapath at once, a
  // reset from another domain (or the soft reset) is asserted and released on the domain's
  // clock, so the datapath flops, and the handshake outputs and register-reset flops that they
  // drive, change only just after a rising edge of that clock. The side of a crossing cell
  // that is reset first shows its partner a pointer, request or toggle change; it reaches the
  // partner's logic no earlier than the partner's datapath reset (integration guide, "Resets").
  assign dp_rst_all_n = rst_host_n & rst_core_n & rst_tx_pma_n & rst_rx_pma_n & ~pwr_soft_rst;

  vg_cdc_rst_sync u_rst_host (
    .clk      (clk_host),
    .rst_in_n (rst_host_n),
    .rst_out_n(reg_rst_host_n)
  );
  vg_cdc_rst_sync u_rst_core (
    .clk      (clk_core),
    .rst_in_n (rst_core_n),
    .rst_out_n(reg_rst_core_n)
  );
  vg_cdc_rst_sync_sa u_dp_rst_host (
    .clk        (clk_host),
    .rst_local_n(rst_host_n),
    .rst_in_n   (dp_rst_all_n),
    .rst_out_n  (dp_rst_host_n)
  );
  vg_cdc_rst_sync_sa u_dp_rst_core (
    .clk        (clk_core),
    .rst_local_n(rst_core_n),
    .rst_in_n   (dp_rst_all_n),
    .rst_out_n  (dp_rst_core_n)
  );
  vg_cdc_rst_sync_sa u_dp_rst_tx_pma (
    .clk        (clk_tx_pma),
    .rst_local_n(rst_tx_pma_n),
    .rst_in_n   (dp_rst_all_n),
    .rst_out_n  (dp_rst_tx_pma_n)
  );
  vg_cdc_rst_sync_sa u_dp_rst_rx_pma (
    .clk        (clk_rx_pma),
    .rst_local_n(rst_rx_pma_n),
    .rst_in_n   (dp_rst_all_n),
    .rst_out_n  (dp_rst_rx_pma_n)
  );

  // ---------------------------------------------------------------------------------------
  // Register bus and global configuration
  // ---------------------------------------------------------------------------------------
  wire [        15:0] rb_req;
  wire                rb_wr;
  wire [        11:0] rb_addr;
  wire [        31:0] rb_wdata;
  wire                rb_lock;
  wire                ptx_rb_ack;
  wire [        31:0] ptx_rb_rdata;
  wire                ptx_rb_err;
  wire                prx_rb_ack;
  wire [        31:0] prx_rb_rdata;
  wire                prx_rb_err;
  wire                ra_rb_ack;
  wire [        31:0] ra_rb_rdata;
  wire                ra_rb_err;
  wire                txq_rb_ack;
  wire [        31:0] txq_rb_rdata;
  wire                txq_rb_err;
  wire                tsel_rb_ack;
  wire [        31:0] tsel_rb_rdata;
  wire                tsel_rb_err;
  wire                txmm_rb_ack;
  wire [        31:0] txmm_rb_rdata;
  wire                txmm_rb_err;
  wire                txfr_rb_ack;
  wire [        31:0] txfr_rb_rdata;
  wire                txfr_rb_err;
  wire                rxm_rb_ack;
  wire [        31:0] rxm_rb_rdata;
  wire                rxm_rb_err;
  wire                rxc_rb_ack;
  wire [        31:0] rxc_rb_rdata;
  wire                rxc_rb_err;
  wire                psf_rb_ack;
  wire [        31:0] psf_rb_rdata;
  wire                psf_rb_err;
  wire                rb_ack_units;
  wire [        31:0] rb_rdata_units;
  wire                rb_err_units;
  wire                pwr_tx_en;
  wire                pwr_rx_en;
  wire                pwr_speed_25g;
  wire [        13:0] pwr_max_len;
  wire [        13:0] pwr_jabber_len;
  wire [VG_IRQ_W-1:0] irq_ev;
  wire [         2:0] pwr_irq_ev;  // sequencer events: accept, deny, wake
  wire [         1:0] ptx_irq_ev;
  wire [         1:0] prx_irq_ev;
  wire                tsel_hold_req;
  wire [         1:0] txq_irq_ev;
  wire                rxc_irq_ev;
  wire [         1:0] psf_irq_ev;
  wire                ra_irq_ev;
  // PTP time, timestamps, flow control, merge control and statistics events
  // (doc/interfaces.rst). Signals of units still to be connected are tied off at the end.
  wire [        47:0] tsu_time_sec;
  wire [        29:0] tsu_time_ns;
  wire                tsu_time_step;
  wire [        47:0] tsu_tx_egress_sec;
  wire [        29:0] tsu_tx_egress_ns;
  wire [        15:0] tsu_tx_egress_fns;
  wire [        79:0] tsu_rx_ts_exp;
  wire [        79:0] tsu_rx_ts_pre;
  wire                tsu_rx_ts_en;
  wire                tsu_rb_ack;
  wire [        31:0] tsu_rb_rdata;
  wire                tsu_rb_err;
  wire [         1:0] tsu_irq_ev;
  wire [         5:0] ptx_fifo_level;
  wire                txfr_ts_req;
  wire [         1:0] txfr_ts_cmd;
  wire [         7:0] txfr_ts_id;
  wire                txfr_ts_pmac;
  wire                txfr_ts_end;
  wire [         1:0] txfr_ts_status;
  wire                txfr_fc_valid;
  wire                txmm_fc_ready;
  wire [        63:0] txfr_fc_data;
  wire [         3:0] txfr_fc_nbytes;
  wire                txfr_fc_sof;
  wire                txfr_fc_eof;
  wire                txfr_fc_auto_en;
  wire                txmm_fc;
  wire                txmm_preempt_active;
  wire                txmm_hold_active;
  wire                txmm_merge_en;
  wire                txmm_cfg_hold;
  wire                txmm_exp_done;
  wire                txmm_pre_done;
  // Frame starts and returns of frames not started (txmm to txq), frames returned to their
  // queues (txq), and the selector's done inputs: a frame finished at the merge or returned.
  wire                txmm_exp_start;
  wire                txmm_pre_start;
  wire                txmm_exp_ret;
  wire                txmm_pre_ret;
  wire                txq_exp_requeue;
  wire                txq_pre_requeue;
  wire                tsel_exp_done_in = txmm_exp_done || txq_exp_requeue;
  wire                tsel_pre_done_in = txmm_pre_done || txq_pre_requeue;
  wire [         1:0] txmm_irq_ev;
  wire                rxm_ts_take;
  wire                rxm_ts_pmac;
  wire                rxm_verify_rx;
  wire                rxm_respond_rx;
  wire                pwr_mm_verify_rx;  // rxm_verify_rx held until TXMM runs (pwr)
  wire                pwr_mm_respond_rx;  // rxm_respond_rx held until TXMM runs (pwr)
  wire                pwr_link_ok;  // block lock, no hi_ber, RS link-fault state OK (pwr)
  wire                pwr_mm_link_chg;  // a change of pwr_link_ok held until TXMM runs (pwr)
  wire [      NC-1:0] rxc_fc_xoff;
  wire [         1:0] tsel_irq_ev;
  wire                stats_rb_ack;
  wire [        31:0] stats_rb_rdata;
  wire                stats_rb_err;
  wire [         1:0] stats_irq_ev;
  // statistics event records: valid, len, class, flags, vec per source
  wire                txq_st_valid;
  wire [        13:0] txq_st_len;
  wire [         2:0] txq_st_class;
  wire [        15:0] txq_st_flags;
  wire [         7:0] txq_st_vec;
  wire                txmm_st_valid;
  wire [        13:0] txmm_st_len;
  wire [         2:0] txmm_st_class;
  wire [        15:0] txmm_st_flags;
  wire [         7:0] txmm_st_vec;
  wire [         2:0] txfr_st_class;
  wire [         7:0] txfr_st_vec;
  wire                tsu_st_valid;
  wire [        13:0] tsu_st_len;
  wire [         2:0] tsu_st_class;
  wire [        15:0] tsu_st_flags;
  wire [         7:0] tsu_st_vec;
  wire [         2:0] rxm_st_class;
  wire [         7:0] rxm_st_vec;
  wire                rxm_mm_st_valid;
  wire [        13:0] rxm_mm_st_len;
  wire [         2:0] rxm_mm_st_class;
  wire [        15:0] rxm_mm_st_flags;
  wire [         7:0] rxm_mm_st_vec;
  wire                rxc_st_valid;
  wire [        13:0] rxc_st_len;
  wire [         2:0] rxc_st_class;
  wire [        15:0] rxc_st_flags;
  wire [         7:0] rxc_st_vec;
  // Stream filter record (psfp to the statistics unit's per stream filter pipe, interfaces
  // page "Stream filtering and policing").
  wire                psf_st_valid;
  wire [         4:0] psf_st_filter;
  wire [         7:0] psf_st_flags;
  wire                stats_psf_rb_ack;
  wire [        31:0] stats_psf_rb_rdata;
  wire                stats_psf_rb_err;

  // Each window drives zero when it is not answering, so the answers are ORed.
  assign rb_ack_units = ptx_rb_ack | prx_rb_ack | ra_rb_ack | txq_rb_ack | tsel_rb_ack |
                        txmm_rb_ack | txfr_rb_ack | rxm_rb_ack | rxc_rb_ack | tsu_rb_ack |
                        stats_rb_ack | stats_psf_rb_ack | psf_rb_ack;
  assign rb_rdata_units = ptx_rb_rdata | prx_rb_rdata | ra_rb_rdata | txq_rb_rdata |
                          tsel_rb_rdata | txmm_rb_rdata | txfr_rb_rdata | rxm_rb_rdata |
                          rxc_rb_rdata | tsu_rb_rdata | stats_rb_rdata | stats_psf_rb_rdata |
                          psf_rb_rdata;
  assign rb_err_units = ptx_rb_err | prx_rb_err | ra_rb_err | txq_rb_err | tsel_rb_err |
                        txmm_rb_err | txfr_rb_err | rxm_rb_err | rxc_rb_err | tsu_rb_err |
                        stats_rb_err | stats_psf_rb_err | psf_rb_err;

  assign irq_ev[3:0]                    = 4'd0; // link causes come from level changes
  assign irq_ev[VG_IRQ_PCS_TX_UFLOW]    = ptx_irq_ev[0];
  assign irq_ev[VG_IRQ_TX_CT_UNDERRUN]  = txq_irq_ev[0];
  assign irq_ev[VG_IRQ_TX_ERR_BLOCK]    = ptx_irq_ev[1];
  assign irq_ev[VG_IRQ_TX_DROP]         = txq_irq_ev[1];
  assign irq_ev[VG_IRQ_RX_DROP]         = rxc_irq_ev;
  assign irq_ev[VG_IRQ_RA_ERR]          = ra_irq_ev;
  assign irq_ev[VG_IRQ_CPL_OVERFLOW]    = tsu_irq_ev[0];
  assign irq_ev[VG_IRQ_TSU]             = tsu_irq_ev[1];
  assign irq_ev[VG_IRQ_MM_VERIFY_OK]    = txmm_irq_ev[0];
  assign irq_ev[VG_IRQ_MM_VERIFY_FAIL]  = txmm_irq_ev[1];
  assign irq_ev[VG_IRQ_GCL_CFG_DONE]    = tsel_irq_ev[0];
  assign irq_ev[VG_IRQ_GCL_CFG_ERR]     = tsel_irq_ev[1];
  assign irq_ev[VG_IRQ_STATS_SNAP]      = stats_irq_ev[0];
  assign irq_ev[VG_IRQ_STATS_OVF]       = stats_irq_ev[1];
  assign irq_ev[VG_IRQ_QUIESCE_ACC]     = pwr_irq_ev[0];
  assign irq_ev[VG_IRQ_QUIESCE_DENY]    = pwr_irq_ev[1];
  assign irq_ev[VG_IRQ_WAKE]            = pwr_irq_ev[2];
  assign irq_ev[VG_IRQ_FEC_LOCK_LOSS]   = prx_irq_ev[0];
  assign irq_ev[VG_IRQ_FEC_UNCORR]      = prx_irq_ev[1];
  assign irq_ev[VG_IRQ_PSFP_FLT_BLOCKED] = psf_irq_ev[0];
  assign irq_ev[VG_IRQ_PSFP_GATE_CLOSED] = psf_irq_ev[1];

  // ---------------------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------------------
  wire             prx_block_lock;
  wire             prx_hi_ber;
  wire             prx_signal_detect;
  wire             prx_valid;
  wire [     63:0] prx_xgd;
  wire [      7:0] prx_xgc;
  wire             prx_sof;
  wire [      6:0] prx_sof_phase;
  wire             prx_link_ok;
  wire             prx_block_lock_pma;
  wire             prx_hi_ber_pma;
  wire             ra_col_en_early;
  wire             ra_col_en;
  wire [     63:0] ra_xgd;
  wire [      7:0] ra_xgc;
  wire             ra_word_link_ok;
  wire [      7:0] ra_sof_depth;
  wire [      6:0] ra_sof_phase;
  wire [      1:0] ra_fault_state;
  wire [      1:0] ra_rs_tx;
  wire             rxm_valid;
  wire [     63:0] rxm_data;
  wire [      3:0] rxm_nbytes;
  wire             rxm_sof;
  wire             rxm_eof;
  wire             rxm_pmac;
  wire [     15:0] rxm_status;
  wire [     13:0] rxm_len;
  wire [     79:0] rxm_ts;
  wire             rxm_st_valid;
  wire [     13:0] rxm_st_len;
  wire [     15:0] rxm_st_flags;
  wire [   NC-1:0] rxm_pause;
  wire [   NC-1:0] txq_q_nonempty;
  wire [NC*14-1:0] txq_q_head_len;
  wire             tsel_exp_grant;
  wire [      2:0] tsel_exp_class;
  wire             tsel_pre_grant;
  wire [      2:0] tsel_pre_class;
  wire             txq_exp_busy;
  wire             txq_pre_busy;
  wire [   NC-1:0] tsel_pmac_map;
  wire             txq_exp_valid;
  wire             txmm_exp_ready;
  wire [     63:0] txq_exp_data;
  wire [      3:0] txq_exp_nbytes;
  wire             txq_exp_sof;
  wire             txq_exp_eof;
  wire             txq_exp_err;
  wire [      2:0] txq_exp_class;
  wire [      1:0] txq_exp_tscmd;
  wire [      7:0] txq_exp_tsid;
  wire [     13:0] txq_exp_len;
  wire             txmm_exp_drop;
  wire             txq_pre_valid;
  wire             txmm_pre_ready;
  wire [     63:0] txq_pre_data;
  wire [      3:0] txq_pre_nbytes;
  wire             txq_pre_sof;
  wire             txq_pre_eof;
  wire             txq_pre_err;
  wire [      2:0] txq_pre_class;
  wire [      1:0] txq_pre_tscmd;
  wire [      7:0] txq_pre_tsid;
  wire [     13:0] txq_pre_len;
  wire             txmm_pre_drop;
  wire             txmm_pre_abort;
  wire             txmm_valid;
  wire             txfr_ready;
  wire [     63:0] txmm_data;
  wire [      3:0] txmm_nbytes;
  wire             txmm_sop;
  wire             txmm_eop;
  wire [      7:0] txmm_smd;
  wire             txmm_cont;
  wire [      7:0] txmm_fcnt;
  wire             txmm_pmac;
  wire             txmm_final;
  wire             txmm_err;
  wire [      1:0] txmm_tscmd;
  wire [      7:0] txmm_tsid;
  wire [      2:0] txmm_class;
  wire [     63:0] txfr_xgd;
  wire [      7:0] txfr_xgc;
  wire             txfr_ts_mark;
  wire             txfr_st_valid;
  wire [     13:0] txfr_st_len;
  wire [     15:0] txfr_st_flags;
  wire             ptx_col_en;
  wire             ptx_ts_valid;
  wire [      6:0] ptx_ts_phase;
  wire [      7:0] ptx_ts_idles;
  wire [      5:0] ptx_ts_depth;
  wire             ptx_fec_en;
  wire             prx_fec_en;

  // ---------------------------------------------------------------------------------------
  // Power: gated clocks, idle flags, run levels, wake and quiesce stops (doc/interfaces.rst,
  // "Power and control")
  // ---------------------------------------------------------------------------------------
  wire             clk_txq_host;
  wire             clk_txq_core;
  wire             clk_tsel;
  wire             clk_txmm;
  wire             clk_txfr;
  wire             clk_rxmac;
  wire             clk_rxcls_core;
  wire             clk_rxcls_host;
  wire             clk_stats;
  wire             txq_host_idle;
  wire             txq_core_idle;
  wire             tsel_idle;
  wire             txmm_idle;
  wire             txfr_idle;
  wire             rxmac_idle;
  wire             rxcls_core_idle;
  wire             psf_idle;
  wire             psf_gate_wake;
  wire [      1:0] psf_hdr_drop;  // psfp results to the classifier (per context)
  wire [      1:0] psf_hdr_ipv_valid;
  wire [      5:0] psf_hdr_ipv;
  wire [      1:0] psf_eof_drop;
  wire [      1:0] psf_eof_yellow;
  wire             rxcls_host_idle;
  wire             stats_idle;
  wire             pwr_run_txq_host;
  wire             pwr_run_txq_core;
  wire             pwr_run_tsel;
  wire             pwr_run_txmm;
  wire             pwr_run_txfr;
  wire             pwr_run_rxmac;
  wire             pwr_run_rxcls_core;
  wire             pwr_run_rxcls_host;
  wire             pwr_run_stats;
  wire             tsel_tx_wake;
  wire             ra_rx_sof_wake;
  wire             pwr_q_stop_ingress;
  wire             txq_ingress_stopped;
  wire             pwr_q_stop_tx;
  wire             pwr_q_stop_egress;
  wire             rxc_egress_stopped;

  wire [      8:0] pwr_gate_en;  // gate enables from pwr, bit = gate number
  wire [      8:0] pwr_run;  // gates as applied, bit = gate number, each in its gate's domain
  wire [      8:0] unit_idle;
  wire             stats_ev_pending;

  // One vg_clk_gate per gated clock; dft_cg_test_en forces every gate open.
  vg_clk_gate u_cg_txq_host (
    .clk_in (clk_host),
    .en     (pwr_gate_en[VG_GATE_TXQ_HOST]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_txq_host)
  );
  vg_clk_gate u_cg_txq_core (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_TXQ_CORE]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_txq_core)
  );
  vg_clk_gate u_cg_tsel (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_TSEL]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_tsel)
  );
  vg_clk_gate u_cg_txmm (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_TXMM]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_txmm)
  );
  vg_clk_gate u_cg_txfr (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_TXFR]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_txfr)
  );
  vg_clk_gate u_cg_rxmac (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_RXMAC]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_rxmac)
  );
  vg_clk_gate u_cg_rxcls_core (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_RXCLS_CORE]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_rxcls_core)
  );
  vg_clk_gate u_cg_rxcls_host (
    .clk_in (clk_host),
    .en     (pwr_gate_en[VG_GATE_RXCLS_HOST]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_rxcls_host)
  );
  vg_clk_gate u_cg_stats (
    .clk_in (clk_core),
    .en     (pwr_gate_en[VG_GATE_STATS]),
    .test_en(dft_cg_test_en),
    .clk_out(clk_stats)
  );

  assign pwr_run_txq_host = pwr_run[VG_GATE_TXQ_HOST];
  assign pwr_run_txq_core = pwr_run[VG_GATE_TXQ_CORE];
  assign pwr_run_tsel = pwr_run[VG_GATE_TSEL];
  assign pwr_run_txmm = pwr_run[VG_GATE_TXMM];
  assign pwr_run_txfr = pwr_run[VG_GATE_TXFR];
  assign pwr_run_rxmac = pwr_run[VG_GATE_RXMAC];
  assign pwr_run_rxcls_core = pwr_run[VG_GATE_RXCLS_CORE];
  assign pwr_run_rxcls_host = pwr_run[VG_GATE_RXCLS_HOST];
  assign pwr_run_stats = pwr_run[VG_GATE_STATS];

  assign unit_idle[VG_GATE_TXQ_HOST] = txq_host_idle;
  assign unit_idle[VG_GATE_TXQ_CORE] = txq_core_idle;
  assign unit_idle[VG_GATE_TSEL] = tsel_idle;
  assign unit_idle[VG_GATE_TXMM] = txmm_idle;
  assign unit_idle[VG_GATE_TXFR] = txfr_idle;
  assign unit_idle[VG_GATE_RXMAC] = rxmac_idle;
  // psfp runs on the RXCLS_CORE clock: both idle flags close that gate.
  assign unit_idle[VG_GATE_RXCLS_CORE] = rxcls_core_idle && psf_idle;
  assign unit_idle[VG_GATE_RXCLS_HOST] = rxcls_host_idle;
  assign unit_idle[VG_GATE_STATS] = stats_idle;

  // Unit-driven power signals not driven by their unit yet: idle 0, wake 0, stopped 1. Each
  // line goes when its unit drives the wire.

  // ---------------------------------------------------------------------------------------
  // Power and control
  // ---------------------------------------------------------------------------------------
  vg_pwr #(
    .HOST_DW      (HOST_DW),
    .NUM_CLASSES  (NUM_CLASSES),
    .TX_BUF_BYTES (TX_BUF_BYTES),
    .RX_BUF_BYTES (RX_BUF_BYTES),
    .GCL_ENTRIES  (GCL_ENTRIES),
    .NUM_CBS      (NUM_CBS),
    .HAS_25G      (HAS_25G),
    .BUILT_WINDOWS(16'h3fff)
  ) u_pwr (
    .clk_host           (clk_host),
    .rst_host_n         (reg_rst_host_n),
    .clk_core           (clk_core),
    .rst_core_n         (reg_rst_core_n),
    .rst_path_n         (reg_path_rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pready         (apb_pready),
    .apb_prdata         (apb_prdata),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
    .rb_req             (rb_req),
    .rb_wr              (rb_wr),
    .rb_addr            (rb_addr),
    .rb_wdata           (rb_wdata),
    .rb_lock            (rb_lock),
    .rb_ack_units       (rb_ack_units),
    .rb_rdata_units     (rb_rdata_units),
    .rb_err_units       (rb_err_units),
    .pwr_tx_en          (pwr_tx_en),
    .pwr_rx_en          (pwr_rx_en),
    .pwr_speed_25g      (pwr_speed_25g),
    .pwr_soft_rst       (pwr_soft_rst),
    .pwr_max_len        (pwr_max_len),
    .pwr_jabber_len     (pwr_jabber_len),
    .irq_ev             (irq_ev),
    .prx_block_lock     (prx_block_lock),
    .prx_hi_ber         (prx_hi_ber),
    .prx_signal_detect  (prx_signal_detect),
    .ra_fault_state     (ra_fault_state),
    .dft_cg_test_en     (dft_cg_test_en),
    .unit_idle          (unit_idle),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .tsel_tx_wake       (tsel_tx_wake),
    .ra_rx_sof_wake     (ra_rx_sof_wake),
    .psf_gate_wake      (psf_gate_wake),
    .txfr_fc_valid      (txfr_fc_valid),
    .tsel_hold_req      (tsel_hold_req),
    .txmm_cfg_hold      (txmm_cfg_hold),
    .txmm_hold_active   (txmm_hold_active),
    .txmm_preempt_active(txmm_preempt_active),
    .txmm_merge_en      (txmm_merge_en),
    .txq_exp_valid      (txq_exp_valid),
    .txq_pre_valid      (txq_pre_valid),
    .rxc_fc_xoff        (rxc_fc_xoff),
    .txfr_fc_auto_en    (txfr_fc_auto_en),
    .stats_ev_pending   (stats_ev_pending),
    .rxm_verify_rx      (rxm_verify_rx),
    .rxm_respond_rx     (rxm_respond_rx),
    .pwr_mm_verify_rx   (pwr_mm_verify_rx),
    .pwr_mm_respond_rx  (pwr_mm_respond_rx),
    .pwr_link_ok        (pwr_link_ok),
    .pwr_mm_link_chg    (pwr_mm_link_chg),
    .pwr_gate_en        (pwr_gate_en),
    .pwr_run            (pwr_run),
    .quiesce_req        (quiesce_req),
    .quiesce_accept     (quiesce_accept),
    .quiesce_deny       (quiesce_deny),
    .wake               (wake),
    .pwr_q_stop_ingress (pwr_q_stop_ingress),
    .txq_ingress_stopped(txq_ingress_stopped),
    .pwr_q_stop_tx      (pwr_q_stop_tx),
    .pwr_q_stop_egress  (pwr_q_stop_egress),
    .rxc_egress_stopped (rxc_egress_stopped),
    .pwr_irq_ev         (pwr_irq_ev)
  );

  // ---------------------------------------------------------------------------------------
  // TX path
  // ---------------------------------------------------------------------------------------
  vg_txq #(
    .HOST_DW     (HOST_DW),
    .NUM_CLASSES (NUM_CLASSES),
    .TX_BUF_BYTES(TX_BUF_BYTES)
  ) u_txq (
    .clk_host           (clk_txq_host),
    .rst_host_n         (reg_rst_host_n),
    .dp_rst_host_n      (dp_rst_host_n),
    .clk_core           (clk_txq_core),
    .dp_rst_core_n      (dp_rst_core_n),
    .rst_core_n         (reg_rst_core_n),
    .clk_host_aon       (clk_host),
    .clk_core_aon       (clk_core),
    .pwr_run_txq_host   (pwr_run_txq_host),
    .pwr_run_txq_core   (pwr_run_txq_core),
    .pwr_q_stop_ingress (pwr_q_stop_ingress),
    .txq_ingress_stopped(txq_ingress_stopped),
    .txq_host_idle      (txq_host_idle),
    .txq_core_idle      (txq_core_idle),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .s_axis_tx_tready   (s_axis_tx_tready),
    .s_axis_tx_tdata    (s_axis_tx_tdata),
    .s_axis_tx_tkeep    (s_axis_tx_tkeep),
    .s_axis_tx_tlast    (s_axis_tx_tlast),
    .s_axis_tx_tdest    (s_axis_tx_tdest),
    .s_axis_tx_tuser    (s_axis_tx_tuser),
    .txq_tx_space       (host_tx_space),
    .rb_req_txq         (rb_req[VG_WIN_TXQ]),
    .rb_wr              (rb_wr),
    .rb_addr            (rb_addr),
    .rb_wdata           (rb_wdata),
    .rb_lock            (rb_lock),
    .txq_rb_ack         (txq_rb_ack),
    .txq_rb_rdata       (txq_rb_rdata),
    .txq_rb_err         (txq_rb_err),
    .txq_irq_ev         (txq_irq_ev),
    .pwr_max_len        (pwr_max_len),
    .tsel_pmac_map      (tsel_pmac_map),
    .txq_q_nonempty     (txq_q_nonempty),
    .txq_q_head_len     (txq_q_head_len),
    .tsel_exp_grant     (tsel_exp_grant),
    .tsel_exp_class     (tsel_exp_class),
    .txq_exp_busy       (txq_exp_busy),
    .txq_exp_valid      (txq_exp_valid),
    .txmm_exp_ready     (txmm_exp_ready),
    .txq_exp_data       (txq_exp_data),
    .txq_exp_nbytes     (txq_exp_nbytes),
    .txq_exp_sof        (txq_exp_sof),
    .txq_exp_eof        (txq_exp_eof),
    .txq_exp_err        (txq_exp_err),
    .txq_exp_class      (txq_exp_class),
    .txq_exp_tscmd      (txq_exp_tscmd),
    .txq_exp_tsid       (txq_exp_tsid),
    .txq_exp_len        (txq_exp_len),
    .txmm_exp_drop      (txmm_exp_drop),
    .txmm_exp_start     (txmm_exp_start),
    .txmm_exp_ret       (txmm_exp_ret),
    .txq_exp_requeue    (txq_exp_requeue),
    .tsel_pre_grant     (tsel_pre_grant),
    .tsel_pre_class     (tsel_pre_class),
    .txq_pre_busy       (txq_pre_busy),
    .txq_pre_valid      (txq_pre_valid),
    .txmm_pre_ready     (txmm_pre_ready),
    .txq_pre_data       (txq_pre_data),
    .txq_pre_nbytes     (txq_pre_nbytes),
    .txq_pre_sof        (txq_pre_sof),
    .txq_pre_eof        (txq_pre_eof),
    .txq_pre_err        (txq_pre_err),
    .txq_pre_class      (txq_pre_class),
    .txq_pre_tscmd      (txq_pre_tscmd),
    .txq_pre_tsid       (txq_pre_tsid),
    .txq_pre_len        (txq_pre_len),
    .txmm_pre_drop      (txmm_pre_drop),
    .txmm_pre_abort     (txmm_pre_abort),
    .txmm_pre_start     (txmm_pre_start),
    .txmm_pre_ret       (txmm_pre_ret),
    .txq_pre_requeue    (txq_pre_requeue),
    .txq_st_valid       (txq_st_valid),
    .txq_st_len         (txq_st_len),
    .txq_st_class       (txq_st_class),
    .txq_st_flags       (txq_st_flags),
    .txq_st_vec         (txq_st_vec)
  );


  vg_tsel #(
    .NUM_CLASSES(NUM_CLASSES),
    .GCL_ENTRIES(GCL_ENTRIES),
    .NUM_CBS    (NUM_CBS),
    .HAS_25G    (HAS_25G)
  ) u_tsel (
    .clk_core           (clk_tsel),
    .clk_core_aon       (clk_core),
    .dp_rst_core_n      (dp_rst_core_n),
    .pwr_run_tsel       (pwr_run_tsel),
    .pwr_q_stop_tx      (pwr_q_stop_tx),
    .rst_core_n         (reg_rst_core_n),
    .txq_q_nonempty     (txq_q_nonempty),
    .txq_q_head_len     (txq_q_head_len),
    .txq_exp_busy       (txq_exp_busy),
    .txq_pre_busy       (txq_pre_busy),
    .rxm_pause          (rxm_pause),
    .pwr_tx_en          (pwr_tx_en),
    .pwr_speed_25g      (pwr_speed_25g),
    .pwr_max_len        (pwr_max_len),
    .tsu_time_sec       (tsu_time_sec),
    .tsu_time_ns        (tsu_time_ns),
    .tsu_time_step      (tsu_time_step),
    .txmm_preempt_active(txmm_preempt_active),
    .txmm_cfg_hold      (txmm_cfg_hold),
    .txmm_exp_done      (tsel_exp_done_in),
    .txmm_pre_done      (tsel_pre_done_in),
    .txmm_exp_ret       (txmm_exp_ret),
    .txmm_pre_ret       (txmm_pre_ret),
    .txmm_valid         (txmm_valid),
    .txfr_ready         (txfr_ready),
    .txmm_nbytes        (txmm_nbytes),
    .txmm_sop           (txmm_sop),
    .txmm_eop           (txmm_eop),
    .txmm_smd           (txmm_smd),
    .txmm_cont          (txmm_cont),
    .txmm_final         (txmm_final),
    .txmm_pmac          (txmm_pmac),
    .txmm_fc            (txmm_fc),
    .txmm_class         (txmm_class),
    .tsel_exp_grant     (tsel_exp_grant),
    .tsel_exp_class     (tsel_exp_class),
    .tsel_pre_grant     (tsel_pre_grant),
    .tsel_pre_class     (tsel_pre_class),
    .tsel_pmac_map      (tsel_pmac_map),
    .tsel_hold_req      (tsel_hold_req),
    .tsel_irq_ev        (tsel_irq_ev),
    .tsel_idle          (tsel_idle),
    .tsel_tx_wake       (tsel_tx_wake),
    .rb_req_tsel        (rb_req[VG_WIN_TSEL]),
    .rb_wr              (rb_wr),
    .rb_addr            (rb_addr),
    .rb_wdata           (rb_wdata),
    .rb_lock            (rb_lock),
    .tsel_rb_ack        (tsel_rb_ack),
    .tsel_rb_rdata      (tsel_rb_rdata),
    .tsel_rb_err        (tsel_rb_err)
  );


  vg_txmm #(
    .NUM_CLASSES(NUM_CLASSES)
  ) u_txmm (
    .clk_core           (clk_txmm),
    .dp_rst_core_n      (dp_rst_core_n),
    .rst_core_n         (reg_rst_core_n),
    .pwr_run_txmm       (pwr_run_txmm),
    .txmm_idle          (txmm_idle),
    .txq_exp_valid      (txq_exp_valid),
    .txmm_exp_ready     (txmm_exp_ready),
    .txq_exp_data       (txq_exp_data),
    .txq_exp_nbytes     (txq_exp_nbytes),
    .txq_exp_sof        (txq_exp_sof),
    .txq_exp_eof        (txq_exp_eof),
    .txq_exp_err        (txq_exp_err),
    .txq_exp_class      (txq_exp_class),
    .txq_exp_tscmd      (txq_exp_tscmd),
    .txq_exp_tsid       (txq_exp_tsid),
    .txq_exp_len        (txq_exp_len),
    .txmm_exp_drop      (txmm_exp_drop),
    .txmm_exp_start     (txmm_exp_start),
    .txmm_exp_ret       (txmm_exp_ret),
    .txq_pre_valid      (txq_pre_valid),
    .txmm_pre_ready     (txmm_pre_ready),
    .txq_pre_data       (txq_pre_data),
    .txq_pre_nbytes     (txq_pre_nbytes),
    .txq_pre_sof        (txq_pre_sof),
    .txq_pre_eof        (txq_pre_eof),
    .txq_pre_err        (txq_pre_err),
    .txq_pre_class      (txq_pre_class),
    .txq_pre_tscmd      (txq_pre_tscmd),
    .txq_pre_tsid       (txq_pre_tsid),
    .txq_pre_len        (txq_pre_len),
    .txmm_pre_drop      (txmm_pre_drop),
    .txmm_pre_abort     (txmm_pre_abort),
    .txmm_pre_start     (txmm_pre_start),
    .txmm_pre_ret       (txmm_pre_ret),
    .txfr_fc_valid      (txfr_fc_valid),
    .txmm_fc_ready      (txmm_fc_ready),
    .txfr_fc_data       (txfr_fc_data),
    .txfr_fc_nbytes     (txfr_fc_nbytes),
    .txfr_fc_sof        (txfr_fc_sof),
    .txfr_fc_eof        (txfr_fc_eof),
    .tsel_pmac_map      (tsel_pmac_map),
    .tsel_hold_req      (tsel_hold_req),
    .rxm_verify_rx      (pwr_mm_verify_rx),
    .rxm_respond_rx     (pwr_mm_respond_rx),
    .rxm_pause          (rxm_pause),
    .pwr_link_ok        (pwr_link_ok),
    .pwr_mm_link_chg    (pwr_mm_link_chg),
    .txmm_preempt_active(txmm_preempt_active),
    .txmm_hold_active   (txmm_hold_active),
    .txmm_merge_en      (txmm_merge_en),
    .txmm_cfg_hold      (txmm_cfg_hold),
    .txmm_exp_done      (txmm_exp_done),
    .txmm_pre_done      (txmm_pre_done),
    .txmm_irq_ev        (txmm_irq_ev),
    .txmm_st_valid      (txmm_st_valid),
    .txmm_st_len        (txmm_st_len),
    .txmm_st_class      (txmm_st_class),
    .txmm_st_flags      (txmm_st_flags),
    .txmm_st_vec        (txmm_st_vec),
    .txmm_valid         (txmm_valid),
    .txfr_ready         (txfr_ready),
    .txmm_data          (txmm_data),
    .txmm_nbytes        (txmm_nbytes),
    .txmm_sop           (txmm_sop),
    .txmm_eop           (txmm_eop),
    .txmm_smd           (txmm_smd),
    .txmm_cont          (txmm_cont),
    .txmm_fcnt          (txmm_fcnt),
    .txmm_pmac          (txmm_pmac),
    .txmm_final         (txmm_final),
    .txmm_err           (txmm_err),
    .txmm_fc            (txmm_fc),
    .txmm_tscmd         (txmm_tscmd),
    .txmm_tsid          (txmm_tsid),
    .txmm_class         (txmm_class),
    .rb_req_txmm        (rb_req[VG_WIN_TXMM]),
    .rb_wr              (rb_wr),
    .rb_addr            (rb_addr),
    .rb_wdata           (rb_wdata),
    .rb_lock            (rb_lock),
    .txmm_rb_ack        (txmm_rb_ack),
    .txmm_rb_rdata      (txmm_rb_rdata),
    .txmm_rb_err        (txmm_rb_err)
  );


  vg_txfr #(
    .NUM_CLASSES(NUM_CLASSES)
  ) u_txfr (
    .clk_core         (clk_txfr),
    .clk_core_aon     (clk_core),
    .dp_rst_core_n    (dp_rst_core_n),
    .rst_core_n       (reg_rst_core_n),
    .pwr_run_txfr     (pwr_run_txfr),
    .txfr_idle        (txfr_idle),
    .txfr_fc_auto_en  (txfr_fc_auto_en),
    .ptx_col_en       (ptx_col_en),
    .txmm_valid       (txmm_valid),
    .txfr_ready       (txfr_ready),
    .txmm_data        (txmm_data),
    .txmm_nbytes      (txmm_nbytes),
    .txmm_sop         (txmm_sop),
    .txmm_eop         (txmm_eop),
    .txmm_smd         (txmm_smd),
    .txmm_cont        (txmm_cont),
    .txmm_fcnt        (txmm_fcnt),
    .txmm_pmac        (txmm_pmac),
    .txmm_final       (txmm_final),
    .txmm_err         (txmm_err),
    .txmm_tscmd       (txmm_tscmd),
    .txmm_tsid        (txmm_tsid),
    .txmm_class       (txmm_class),
    .txmm_fc          (txmm_fc),
    .txfr_fc_valid    (txfr_fc_valid),
    .txmm_fc_ready    (txmm_fc_ready),
    .txfr_fc_data     (txfr_fc_data),
    .txfr_fc_nbytes   (txfr_fc_nbytes),
    .txfr_fc_sof      (txfr_fc_sof),
    .txfr_fc_eof      (txfr_fc_eof),
    .rxc_fc_xoff      (rxc_fc_xoff),
    .tsu_tx_egress_sec(tsu_tx_egress_sec),
    .tsu_tx_egress_ns (tsu_tx_egress_ns),
    .tsu_tx_egress_fns(tsu_tx_egress_fns),
    .txfr_ts_req      (txfr_ts_req),
    .txfr_ts_cmd      (txfr_ts_cmd),
    .txfr_ts_id       (txfr_ts_id),
    .txfr_ts_pmac     (txfr_ts_pmac),
    .txfr_ts_end      (txfr_ts_end),
    .txfr_ts_status   (txfr_ts_status),
    .txfr_xgd         (txfr_xgd),
    .txfr_xgc         (txfr_xgc),
    .txfr_ts_mark     (txfr_ts_mark),
    .ra_rs_tx         (ra_rs_tx),
    .txfr_st_valid    (txfr_st_valid),
    .txfr_st_len      (txfr_st_len),
    .txfr_st_class    (txfr_st_class),
    .txfr_st_flags    (txfr_st_flags),
    .txfr_st_vec      (txfr_st_vec),
    .rb_req_txfr      (rb_req[VG_WIN_TXFR]),
    .rb_wr            (rb_wr),
    .rb_addr          (rb_addr),
    .rb_wdata         (rb_wdata),
    .rb_lock          (rb_lock),
    .txfr_rb_ack      (txfr_rb_ack),
    .txfr_rb_rdata    (txfr_rb_rdata),
    .txfr_rb_err      (txfr_rb_err)
  );


  vg_pcs_tx #(
    .HAS_FEC(HAS_FEC)
  ) u_pcs_tx (
    .clk_core       (clk_core),
    .dp_rst_core_n  (dp_rst_core_n),
    .rst_core_n     (reg_rst_core_n),
    .clk_tx_pma     (clk_tx_pma),
    .dp_rst_tx_pma_n(dp_rst_tx_pma_n),
    .txfr_xgd       (txfr_xgd),
    .txfr_xgc       (txfr_xgc),
    .txfr_ts_mark   (txfr_ts_mark),
    .ptx_col_en     (ptx_col_en),
    .ptx_fifo_level (ptx_fifo_level),
    .ptx_ts_valid   (ptx_ts_valid),
    .ptx_ts_phase   (ptx_ts_phase),
    .ptx_ts_idles   (ptx_ts_idles),
    .ptx_ts_depth   (ptx_ts_depth),
    .ptx_fec_en     (ptx_fec_en),
    .pma_tx_data    (pma_tx_data),
    .ptx_irq_ev     (ptx_irq_ev),
    .rb_req_pcs_tx  (rb_req[VG_WIN_PCS_TX]),
    .rb_wr          (rb_wr),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_lock        (rb_lock),
    .ptx_rb_ack     (ptx_rb_ack),
    .ptx_rb_rdata   (ptx_rb_rdata),
    .ptx_rb_err     (ptx_rb_err)
  );


  // ---------------------------------------------------------------------------------------
  // RX path
  // ---------------------------------------------------------------------------------------
  vg_pcs_rx #(
    .HAS_FEC(HAS_FEC)
  ) u_pcs_rx (
    .clk_rx_pma          (clk_rx_pma),
    .dp_rst_rx_pma_n     (dp_rst_rx_pma_n),
    .clk_core            (clk_core),
    .dp_rst_core_n       (dp_rst_core_n),
    .rst_core_n          (reg_rst_core_n),
    .pma_rx_data         (pma_rx_data),
    .pma_rx_signal_detect(pma_rx_signal_detect),
    .pwr_speed_25g       (pwr_speed_25g),
    .prx_valid           (prx_valid),
    .prx_xgd             (prx_xgd),
    .prx_xgc             (prx_xgc),
    .prx_sof             (prx_sof),
    .prx_sof_phase       (prx_sof_phase),
    .prx_link_ok         (prx_link_ok),
    .prx_block_lock_pma  (prx_block_lock_pma),
    .prx_hi_ber_pma      (prx_hi_ber_pma),
    .prx_block_lock      (prx_block_lock),
    .prx_hi_ber          (prx_hi_ber),
    .prx_signal_detect   (prx_signal_detect),
    .prx_fec_en          (prx_fec_en),
    .prx_irq_ev          (prx_irq_ev),
    .rb_req_pcs_rx       (rb_req[VG_WIN_PCS_RX]),
    .rb_wr               (rb_wr),
    .rb_addr             (rb_addr),
    .rb_wdata            (rb_wdata),
    .rb_lock             (rb_lock),
    .prx_rb_ack          (prx_rb_ack),
    .prx_rb_rdata        (prx_rb_rdata),
    .prx_rb_err          (prx_rb_err)
  );


  vg_rxra #(
    .HAS_25G(HAS_25G)
  ) u_rxra (
    .clk_rx_pma     (clk_rx_pma),
    .dp_rst_rx_pma_n(dp_rst_rx_pma_n),
    .clk_core       (clk_core),
    .dp_rst_core_n  (dp_rst_core_n),
    .rst_core_n     (reg_rst_core_n),
    .prx_valid      (prx_valid),
    .prx_xgd        (prx_xgd),
    .prx_xgc        (prx_xgc),
    .prx_sof        (prx_sof),
    .prx_sof_phase  (prx_sof_phase),
    .prx_link_ok    (prx_link_ok),
    .pwr_speed_25g  (pwr_speed_25g),
    .ra_col_en_early(ra_col_en_early),
    .ra_col_en      (ra_col_en),
    .ra_xgd         (ra_xgd),
    .ra_xgc         (ra_xgc),
    .ra_word_link_ok(ra_word_link_ok),
    .ra_sof_depth   (ra_sof_depth),
    .ra_sof_phase   (ra_sof_phase),
    .ra_fault_state (ra_fault_state),
    .ra_rs_tx       (ra_rs_tx),
    .ra_irq_ev      (ra_irq_ev),
    .ra_rx_sof_wake (ra_rx_sof_wake),
    .rb_req_rxra    (rb_req[VG_WIN_RXRA]),
    .rb_wr          (rb_wr),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_lock        (rb_lock),
    .ra_rb_ack      (ra_rb_ack),
    .ra_rb_rdata    (ra_rb_rdata),
    .ra_rb_err      (ra_rb_err)
  );


  vg_rxmac #(
    .NUM_CLASSES(NUM_CLASSES)
  ) u_rxmac (
    .clk_core       (clk_rxmac),
    .clk_core_aon   (clk_core),
    .dp_rst_core_n  (dp_rst_core_n),
    .rst_core_n     (reg_rst_core_n),
    .ra_col_en_early(ra_col_en_early),
    .ra_col_en      (ra_col_en),
    .ra_xgd         (ra_xgd),
    .ra_xgc         (ra_xgc),
    .ra_word_link_ok(ra_word_link_ok),
    .pwr_run_rxmac  (pwr_run_rxmac),
    .rxmac_idle     (rxmac_idle),
    .pwr_rx_en      (pwr_rx_en),
    .pwr_max_len    (pwr_max_len),
    .pwr_jabber_len (pwr_jabber_len),
    .rxm_ts_take    (rxm_ts_take),
    .rxm_ts_pmac    (rxm_ts_pmac),
    .tsu_rx_ts_exp  (tsu_rx_ts_exp),
    .tsu_rx_ts_pre  (tsu_rx_ts_pre),
    .tsu_rx_ts_en   (tsu_rx_ts_en),
    .rxm_valid      (rxm_valid),
    .rxm_data       (rxm_data),
    .rxm_nbytes     (rxm_nbytes),
    .rxm_sof        (rxm_sof),
    .rxm_eof        (rxm_eof),
    .rxm_pmac       (rxm_pmac),
    .rxm_status     (rxm_status),
    .rxm_len        (rxm_len),
    .rxm_ts         (rxm_ts),
    .rxm_verify_rx  (rxm_verify_rx),
    .rxm_respond_rx (rxm_respond_rx),
    .rxm_st_valid   (rxm_st_valid),
    .rxm_st_len     (rxm_st_len),
    .rxm_st_class   (rxm_st_class),
    .rxm_st_flags   (rxm_st_flags),
    .rxm_st_vec     (rxm_st_vec),
    .rxm_mm_st_valid(rxm_mm_st_valid),
    .rxm_mm_st_len  (rxm_mm_st_len),
    .rxm_mm_st_class(rxm_mm_st_class),
    .rxm_mm_st_flags(rxm_mm_st_flags),
    .rxm_mm_st_vec  (rxm_mm_st_vec),
    .rxm_pause      (rxm_pause),
    .rb_req_rxmac   (rb_req[VG_WIN_RXMAC]),
    .rb_wr          (rb_wr),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_lock        (rb_lock),
    .rxm_rb_ack     (rxm_rb_ack),
    .rxm_rb_rdata   (rxm_rb_rdata),
    .rxm_rb_err     (rxm_rb_err)
  );


  vg_rxcls #(
    .HOST_DW     (HOST_DW),
    .NUM_CLASSES (NUM_CLASSES),
    .RX_BUF_BYTES(RX_BUF_BYTES),
    .HAS_25G     (HAS_25G)
  ) u_rxcls (
    .clk_core          (clk_rxcls_core),
    .dp_rst_core_n     (dp_rst_core_n),
    .rst_core_n        (reg_rst_core_n),
    .clk_host          (clk_rxcls_host),
    .dp_rst_host_n     (dp_rst_host_n),
    .pwr_run_rxcls_core(pwr_run_rxcls_core),
    .pwr_run_rxcls_host(pwr_run_rxcls_host),
    .rxcls_core_idle   (rxcls_core_idle),
    .rxcls_host_idle   (rxcls_host_idle),
    .pwr_q_stop_egress (pwr_q_stop_egress),
    .rxc_egress_stopped(rxc_egress_stopped),
    .rxm_valid         (rxm_valid),
    .rxm_data          (rxm_data),
    .rxm_nbytes        (rxm_nbytes),
    .rxm_sof           (rxm_sof),
    .rxm_eof           (rxm_eof),
    .rxm_pmac          (rxm_pmac),
    .rxm_status        (rxm_status),
    .rxm_len           (rxm_len),
    .rxm_ts            (rxm_ts),
    .psf_hdr_drop      (psf_hdr_drop),
    .psf_hdr_ipv_valid (psf_hdr_ipv_valid),
    .psf_hdr_ipv       (psf_hdr_ipv),
    .psf_eof_drop      (psf_eof_drop),
    .psf_eof_yellow    (psf_eof_yellow),
    .m_axis_rx_tvalid  (m_axis_rx_tvalid),
    .m_axis_rx_tready  (m_axis_rx_tready),
    .m_axis_rx_tdata   (m_axis_rx_tdata),
    .m_axis_rx_tkeep   (m_axis_rx_tkeep),
    .m_axis_rx_tlast   (m_axis_rx_tlast),
    .m_axis_rx_tdest   (m_axis_rx_tdest),
    .m_axis_rx_tuser   (m_axis_rx_tuser),
    .rb_req_rxcls      (rb_req[VG_WIN_RXCLS]),
    .rb_wr             (rb_wr),
    .rb_addr           (rb_addr),
    .rb_wdata          (rb_wdata),
    .rb_lock           (rb_lock),
    .rxc_rb_ack        (rxc_rb_ack),
    .rxc_rb_rdata      (rxc_rb_rdata),
    .rxc_rb_err        (rxc_rb_err),
    .rxc_irq_ev        (rxc_irq_ev),
    .rxc_fc_xoff       (rxc_fc_xoff),
    .rxc_st_valid      (rxc_st_valid),
    .rxc_st_len        (rxc_st_len),
    .rxc_st_class      (rxc_st_class),
    .rxc_st_flags      (rxc_st_flags),
    .rxc_st_vec        (rxc_st_vec)
  );



  // ---------------------------------------------------------------------------------------
  // Per-stream filtering and policing (beside the classifier, on its core clock)
  // ---------------------------------------------------------------------------------------

  vg_psfp #(
    .SID_ENTRIES(PSFP_SID_ENTRIES),
    .FILTERS    (PSFP_FILTERS),
    .GATES      (PSFP_GATES),
    .GCL_ENTRIES(PSFP_GCL_ENTRIES),
    .METERS     (PSFP_METERS)
  ) u_psfp (
    .clk               (clk_rxcls_core),
    .clk_aon           (clk_core),
    .dp_rst_n          (dp_rst_core_n),
    .rst_n             (reg_rst_core_n),
    .rxm_valid         (rxm_valid),
    .rxm_data          (rxm_data),
    .rxm_nbytes        (rxm_nbytes),
    .rxm_sof           (rxm_sof),
    .rxm_eof           (rxm_eof),
    .rxm_pmac          (rxm_pmac),
    .rxm_status        (rxm_status),
    .tsu_time_sec      (tsu_time_sec),
    .tsu_time_ns       (tsu_time_ns),
    .tsu_time_step     (tsu_time_step),
    .psf_hdr_drop      (psf_hdr_drop),
    .psf_hdr_ipv_valid (psf_hdr_ipv_valid),
    .psf_hdr_ipv       (psf_hdr_ipv),
    .psf_eof_drop      (psf_eof_drop),
    .psf_eof_yellow    (psf_eof_yellow),
    .rb_req_psfp       (rb_req[VG_WIN_PSFP]),
    .rb_wr             (rb_wr),
    .rb_addr           (rb_addr),
    .rb_wdata          (rb_wdata),
    .rb_lock           (rb_lock),
    .psf_rb_ack        (psf_rb_ack),
    .psf_rb_rdata      (psf_rb_rdata),
    .psf_rb_err        (psf_rb_err),
    .psf_st_valid      (psf_st_valid),
    .psf_st_filter     (psf_st_filter),
    .psf_st_flags      (psf_st_flags),
    .psf_irq_ev        (psf_irq_ev),
    .pwr_run_rxcls_core(pwr_run_rxcls_core),
    .psf_idle          (psf_idle),
    .psf_gate_wake     (psf_gate_wake)
  );

  // ---------------------------------------------------------------------------------------
  // Time-stamp unit
  // ---------------------------------------------------------------------------------------
  vg_tsu u_tsu (
    .clk_core         (clk_core),
    .rst_core_n       (reg_rst_core_n),
    .dp_rst_core_n    (dp_rst_core_n),
    .clk_host         (clk_host),
    .dp_rst_host_n    (dp_rst_host_n),
    .pwr_speed_25g    (pwr_speed_25g),
    .tsu_time_sec     (tsu_time_sec),
    .tsu_time_ns      (tsu_time_ns),
    .tsu_time_step    (tsu_time_step),
    .pps_out          (pps_out),
    .capture_in       (capture_in),
    .ptx_col_en       (ptx_col_en),
    .ptx_fifo_level   (ptx_fifo_level),
    .txfr_ts_mark     (txfr_ts_mark),
    .tsu_tx_egress_sec(tsu_tx_egress_sec),
    .tsu_tx_egress_ns (tsu_tx_egress_ns),
    .tsu_tx_egress_fns(tsu_tx_egress_fns),
    .txfr_ts_req      (txfr_ts_req),
    .txfr_ts_cmd      (txfr_ts_cmd),
    .txfr_ts_id       (txfr_ts_id),
    .txfr_ts_pmac     (txfr_ts_pmac),
    .txfr_ts_end      (txfr_ts_end),
    .txfr_ts_status   (txfr_ts_status),
    .ptx_ts_valid     (ptx_ts_valid),
    .ptx_ts_phase     (ptx_ts_phase),
    .ptx_ts_idles     (ptx_ts_idles),
    .ptx_ts_depth     (ptx_ts_depth),
    .ptx_fec_en       (ptx_fec_en),
    .prx_fec_en       (prx_fec_en),
    .ra_col_en        (ra_col_en),
    .ra_xgd           (ra_xgd),
    .ra_xgc           (ra_xgc),
    .ra_sof_depth     (ra_sof_depth),
    .ra_sof_phase     (ra_sof_phase),
    .rxm_ts_take      (rxm_ts_take),
    .rxm_ts_pmac      (rxm_ts_pmac),
    .tsu_rx_ts_exp    (tsu_rx_ts_exp),
    .tsu_rx_ts_pre    (tsu_rx_ts_pre),
    .tsu_rx_ts_en     (tsu_rx_ts_en),
    .m_axis_cpl_tvalid(m_axis_cpl_tvalid),
    .m_axis_cpl_tready(m_axis_cpl_tready),
    .m_axis_cpl_tdata (m_axis_cpl_tdata),
    .m_axis_cpl_tlast (m_axis_cpl_tlast),
    .tsu_irq_ev       (tsu_irq_ev),
    .tsu_st_valid     (tsu_st_valid),
    .tsu_st_len       (tsu_st_len),
    .tsu_st_class     (tsu_st_class),
    .tsu_st_flags     (tsu_st_flags),
    .tsu_st_vec       (tsu_st_vec),
    .rb_req_tsu       (rb_req[VG_WIN_TSU]),
    .rb_wr            (rb_wr),
    .rb_addr          (rb_addr),
    .rb_wdata         (rb_wdata),
    .rb_lock          (rb_lock),
    .tsu_rb_ack       (tsu_rb_ack),
    .tsu_rb_rdata     (tsu_rb_rdata),
    .tsu_rb_err       (tsu_rb_err)
  );

  // ---------------------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------------------
  vg_stats #(
    .NUM_CLASSES (NUM_CLASSES),
    .PSFP_FILTERS(PSFP_FILTERS)
  ) u_stats (
    .clk_core            (clk_stats),
    .dp_rst_core_n       (dp_rst_core_n),
    .rst_core_n          (reg_rst_core_n),
    .clk_core_aon        (clk_core),
    .pwr_run_stats       (pwr_run_stats),
    .stats_idle          (stats_idle),
    .stats_tsu_ev_pending(stats_ev_pending),
    .txq_st_valid        (txq_st_valid),
    .txq_st_len          (txq_st_len),
    .txq_st_class        (txq_st_class),
    .txq_st_flags        (txq_st_flags),
    .txq_st_vec          (txq_st_vec),
    .txmm_st_valid       (txmm_st_valid),
    .txmm_st_len         (txmm_st_len),
    .txmm_st_class       (txmm_st_class),
    .txmm_st_flags       (txmm_st_flags),
    .txmm_st_vec         (txmm_st_vec),
    .txfr_st_valid       (txfr_st_valid),
    .txfr_st_len         (txfr_st_len),
    .txfr_st_class       (txfr_st_class),
    .txfr_st_flags       (txfr_st_flags),
    .txfr_st_vec         (txfr_st_vec),
    .tsu_st_valid        (tsu_st_valid),
    .tsu_st_len          (tsu_st_len),
    .tsu_st_class        (tsu_st_class),
    .tsu_st_flags        (tsu_st_flags),
    .tsu_st_vec          (tsu_st_vec),
    .rxm_st_valid        (rxm_st_valid),
    .rxm_st_len          (rxm_st_len),
    .rxm_st_class        (rxm_st_class),
    .rxm_st_flags        (rxm_st_flags),
    .rxm_st_vec          (rxm_st_vec),
    .rxm_mm_st_valid     (rxm_mm_st_valid),
    .rxm_mm_st_len       (rxm_mm_st_len),
    .rxm_mm_st_class     (rxm_mm_st_class),
    .rxm_mm_st_flags     (rxm_mm_st_flags),
    .rxm_mm_st_vec       (rxm_mm_st_vec),
    .rxc_st_valid        (rxc_st_valid),
    .rxc_st_len          (rxc_st_len),
    .rxc_st_class        (rxc_st_class),
    .rxc_st_flags        (rxc_st_flags),
    .rxc_st_vec          (rxc_st_vec),
    .psf_st_valid        (psf_st_valid),
    .psf_st_filter       (psf_st_filter),
    .psf_st_flags        (psf_st_flags),
    .rb_req_stats        (rb_req[VG_WIN_STATS]),
    .rb_wr               (rb_wr),
    .rb_addr             (rb_addr),
    .rb_wdata            (rb_wdata),
    .rb_lock             (rb_lock),
    .stats_rb_ack        (stats_rb_ack),
    .stats_rb_rdata      (stats_rb_rdata),
    .stats_rb_err        (stats_rb_err),
    .rb_req_stats_psf    (rb_req[VG_WIN_STATS_PSF]),
    .stats_psf_rb_ack    (stats_psf_rb_ack),
    .stats_psf_rb_rdata  (stats_psf_rb_rdata),
    .stats_psf_rb_err    (stats_psf_rb_err),
    .stats_irq_ev        (stats_irq_ev)
  );

  // ---------------------------------------------------------------------------------------
  // Inputs that the design does not use
  // ---------------------------------------------------------------------------------------
  // APB4 PPROT is accepted and not checked (every access is served alike; top page, "Ports").
  // The PMA-domain lock and hi_ber levels of pcs_rx (interfaces page, "PCS RX to rate
  // adapter") have no consumer: the rate adapter follows prx_link_ok, and pwr takes the copies
  // that pcs_rx synchronizes to clk_core.
  wire unused_inputs_w;
  assign unused_inputs_w = &{1'b0, apb_pprot, prx_block_lock_pma, prx_hi_ber_pma};
endmodule
