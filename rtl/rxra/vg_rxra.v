// vg_rxra: RX rate adapter, clk_rx_pma to clk_core.
//
// Function: write side (vg_rxra_wr) deletes whole idle columns and repeated sequence columns
// above the high mark and packs the kept columns into whole words; vg_async_fifo crosses them to
// clk_core, each with the link bit of pcs_rx (ra_word_link_ok, in step with the word); the read
// side (vg_rxra_rd) makes the ra_col_en cadence (and ra_col_en_early, one cycle ahead) and
// inserts whole idle words below the low mark, only between frames; vg_rxra_fault runs the
// Clause 46 link-fault state machine on the words sent; vg_rxra_regs holds the register window
// (0x3000). A start word at the write side's W2 stage raises ra_rx_sof_wake in clk_core
// through vg_cdc_pulse.
// Latency: prx word to FIFO push 4 to 5 clk_rx_pma cycles, FIFO SYNC_STAGES + 1 clk_core edges when
// empty plus its level in operation, read side 2 clk_core cycles; wake 3 clk_core edges after
// the W2 edge; see doc/uarch/rxra.rst.
// Handshakes: none on the stream (ra_col_en is the cadence); core register bus answers one
// cycle after its request.
module vg_rxra #(
  parameter integer HAS_25G = 1  // 25G capable: the larger FIFO (rate-adapter page)
) (
  // clocks and resets
  input  wire        clk_rx_pma,
  input  wire        dp_rst_rx_pma_n,
  input  wire        clk_core,
  input  wire        dp_rst_core_n,
  input  wire        rst_core_n,
  // decoded words from pcs_rx (clk_rx_pma)
  input  wire        prx_valid,
  input  wire [63:0] prx_xgd,
  input  wire [ 7:0] prx_xgc,
  input  wire        prx_sof,
  input  wire [ 6:0] prx_sof_phase,
  input  wire        prx_link_ok,
  // link levels from pcs_rx (clk_core)
  // configuration from pwr (clk_core)
  input  wire        pwr_speed_25g,
  // RX line section to rxmac (clk_core)
  output wire        ra_col_en_early,
  output wire        ra_col_en,
  output wire [63:0] ra_xgd,
  output wire [ 7:0] ra_xgc,
  output wire        ra_word_link_ok,
  output wire [ 7:0] ra_sof_depth,
  output wire [ 6:0] ra_sof_phase,
  // link-fault status (pwr) and reaction (txfr)
  output wire [ 1:0] ra_fault_state,
  output wire [ 1:0] ra_rs_tx,
  // interrupt event: [0] RA_ERR
  output wire [ 0:0] ra_irq_ev,
  // start-of-frame wake to pwr (clk_core, one-cycle pulse)
  output wire        ra_rx_sof_wake,
  // core register bus
  input  wire        rb_req_rxra,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        ra_rb_ack,
  output wire [31:0] ra_rb_rdata,
  output wire        ra_rb_err
);
  `include "vg_rx_impl.vh"

  localparam integer AW = (HAS_25G != 0) ? VG_RA_FIFO_AW_25G : VG_RA_FIFO_AW_10G;
  localparam integer START_LEVEL = (HAS_25G != 0) ? VG_RA_START_LEVEL_25G : VG_RA_START_LEVEL_10G;
  localparam integer HIGH_MARK = (HAS_25G != 0) ? VG_RA_HIGH_MARK_25G : VG_RA_HIGH_MARK_10G;
  localparam integer LOW_MARK = (HAS_25G != 0) ? VG_RA_LOW_MARK_25G : VG_RA_LOW_MARK_10G;
  localparam integer FW = VG_RA_WORD_W;  // {link_ok, start sequence, phase, ctrl, data}

  generate
    if ((AW < 2) || (AW > 7) || (HAS_25G < 0) || (HAS_25G > 1)) begin : g_check_aw
      vg_param_error_rxra_fifo_aw u_param_error ();
    end
  endgenerate

  // No register of this window is lockable.
  wire          rxra_unused = rb_lock;

  wire          fifo_wr_en;
  wire [FW-1:0] fifo_wr_data;
  wire          fifo_wr_full;
  wire [  AW:0] fifo_wr_level;
  wire          fifo_rd_en;
  wire [FW-1:0] fifo_rd_data;
  wire          fifo_rd_empty;
  wire [  AW:0] fifo_rd_level;
  wire [   3:0] ev_idle_del_gray;
  wire [   3:0] ev_seq_del_gray;
  wire [   3:0] ev_ovf_gray;
  wire          ev_ins;
  wire          ev_underflow;
  wire          fault_react;
  wire [   2:0] sof_seq_gray;
  wire          sof_w2;

  vg_rxra_wr #(
    .AW       (AW),
    .HIGH_MARK(HIGH_MARK)
  ) u_wr (
    .clk             (clk_rx_pma),
    .rst_n           (dp_rst_rx_pma_n),
    .prx_valid       (prx_valid),
    .prx_xgd         (prx_xgd),
    .prx_xgc         (prx_xgc),
    .prx_sof         (prx_sof),
    .prx_sof_phase   (prx_sof_phase),
    .prx_link_ok     (prx_link_ok),
    .fifo_wr_en      (fifo_wr_en),
    .fifo_wr_data    (fifo_wr_data),
    .fifo_wr_full    (fifo_wr_full),
    .fifo_wr_level   (fifo_wr_level),
    .ev_idle_del_gray(ev_idle_del_gray),
    .ev_seq_del_gray (ev_seq_del_gray),
    .ev_ovf_gray     (ev_ovf_gray),
    .sof_seq_gray    (sof_seq_gray),
    .sof_w2          (sof_w2)
  );

  vg_async_fifo #(
    .W          (FW),
    .AW         (AW),
    .SYNC_STAGES(2)
  ) u_fifo (
    .wr_clk     (clk_rx_pma),
    .wr_rst_n   (dp_rst_rx_pma_n),
    .wr_en      (fifo_wr_en),
    .wr_data    (fifo_wr_data),
    .wr_full    (fifo_wr_full),
    .wr_level   (fifo_wr_level),
    .rd_clk     (clk_core),
    .rd_sync_clk(clk_core),
    .rd_rst_n   (dp_rst_core_n),
    .rd_en      (fifo_rd_en),
    .rd_data    (fifo_rd_data),
    .rd_empty   (fifo_rd_empty),
    .rd_level   (fifo_rd_level)
  );

  // Start-of-frame wake: the W2 start pulse crosses as a toggle. Legal starts are at least
  // nine words apart, far more than the toggle's round trip; a start while the previous one
  // is still crossing (an illegal stream) is merged into it.
  wire sof_wake_busy;

  vg_cdc_pulse u_sof_wake (
    .src_clk  (clk_rx_pma),
    .src_rst_n(dp_rst_rx_pma_n),
    .src_pulse(sof_w2 && !sof_wake_busy),
    .src_busy (sof_wake_busy),
    .dst_clk  (clk_core),
    .dst_rst_n(dp_rst_core_n),
    .dst_pulse(ra_rx_sof_wake)
  );

  vg_rxra_rd #(
    .AW         (AW),
    .START_LEVEL(START_LEVEL),
    .LOW_MARK   (LOW_MARK)
  ) u_rd (
    .clk            (clk_core),
    .rst_n          (dp_rst_core_n),
    .speed_25g      (pwr_speed_25g),
    .fifo_rd_en     (fifo_rd_en),
    .fifo_rd_data   (fifo_rd_data),
    .fifo_rd_empty  (fifo_rd_empty),
    .fifo_rd_level  (fifo_rd_level),
    .sof_seq_gray   (sof_seq_gray),
    .ra_col_en_early(ra_col_en_early),
    .ra_col_en      (ra_col_en),
    .ra_xgd         (ra_xgd),
    .ra_xgc         (ra_xgc),
    .ra_word_link_ok(ra_word_link_ok),
    .ra_sof_depth   (ra_sof_depth),
    .ra_sof_phase   (ra_sof_phase),
    .ev_ins         (ev_ins),
    .ev_underflow   (ev_underflow)
  );

  vg_rxra_fault u_fault (
    .clk        (clk_core),
    .rst_n      (dp_rst_core_n),
    .col_en     (ra_col_en),
    .xgd        (ra_xgd),
    .xgc        (ra_xgc),
    .fault_react(fault_react),
    .fault_state(ra_fault_state),
    .rs_tx      (ra_rs_tx)
  );

  vg_rxra_regs #(
    .AW(AW)
  ) u_regs (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .dp_rst_n     (dp_rst_core_n),
    .rb_req       (rb_req_rxra),
    .rb_wr        (rb_wr),
    .rb_addr      (rb_addr),
    .rb_wdata     (rb_wdata),
    .rb_ack       (ra_rb_ack),
    .rb_rdata     (ra_rb_rdata),
    .rb_err       (ra_rb_err),
    .fault_state  (ra_fault_state),
    .fifo_rd_level(fifo_rd_level),
    .ev_ins       (ev_ins),
    .ev_underflow (ev_underflow),
    .ev_pma_gray  ({ev_ovf_gray, ev_seq_del_gray, ev_idle_del_gray}),
    .fault_react  (fault_react),
    .irq_ra_err   (ra_irq_ev[0])
  );

endmodule
