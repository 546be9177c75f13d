// vg_pcs_rx: 10GBASE-R / 25GBASE-R 64b/66b receive PCS (IEEE 802.3 Clause 49).
//
// Function: in clk_rx_pma, the 64:66 gearbox with bit slip (vg_pcs_rx_gbx), the lock state
// machine (vg_pcs_rx_lock), the BER monitor (vg_pcs_rx_ber), and the descrambler, decoder and
// receive state machine (vg_pcs_rx_dec), which sends one XGMII word per block to the rate
// adapter, with prx_link_ok telling whether the word was decoded while block locked and not
// hi_ber (low on the local-fault words sent otherwise). Signal detect is synchronized into
// both domains; block_lock and hi_ber into clk_core. BER settings come from the register
// window (vg_pcs_rx_regs) through vg_cdc_handshake; PMA event counts return as deltas
// (vg_pcs_rx_evacc).
// Latency: the prx_* word of a block is registered 7 clk_rx_pma edges after the edge that
// registers the line word completing the block (G1, G2, D1, C1, C2, H, O), 8 across the slot
// without a block.
// Handshakes: prx_valid marks each word (no back-pressure); register bus ack one cycle after
// the request.
module vg_pcs_rx (
  // RX PMA clock and datapath reset
  input  wire        clk_rx_pma,
  input  wire        dp_rst_rx_pma_n,
  // Core clock, datapath reset and register reset
  input  wire        clk_core,
  input  wire        dp_rst_core_n,
  input  wire        rst_core_n,
  // PMA word (clk_rx_pma) and asynchronous signal detect
  input  wire [63:0] pma_rx_data,
  input  wire        pma_rx_signal_detect,
  // Speed (clk_core level)
  input  wire        pwr_speed_25g,
  // To the rate adapter (clk_rx_pma)
  output wire        prx_valid,
  output wire [63:0] prx_xgd,
  output wire [ 7:0] prx_xgc,
  output wire        prx_sof,
  output wire [ 6:0] prx_sof_phase,
  output wire        prx_link_ok,
  output wire        prx_block_lock_pma,
  output wire        prx_hi_ber_pma,
  // Link status (clk_core, synchronized)
  output wire        prx_block_lock,
  output wire        prx_hi_ber,
  output wire        prx_signal_detect,
  // Core register bus (clk_core)
  input  wire        rb_req_pcs_rx,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        prx_rb_ack,
  output wire [31:0] prx_rb_rdata,
  output wire        prx_rb_err
);

  `include "vg_pcs.vh"
  `include "vg_xgmii.vh"
  `include "vg_pcs_impl.vh"

  // The settings word and the event deltas are wired for these layouts.
  generate
    if ((VG_PRX_CFG_W != VG_PRX_THR_W + VG_PRX_TMR_W) || (VG_PRX_EV_N != 5) ||
        (VG_PRX_EV_DW != 8)) begin : g_check_fields
      vg_param_error_pcs_rx_fields u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Signal detect
  // ---------------------------------------------------------------------------------------------
  wire sig_pma;

  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (2)
  ) u_sync_sig_pma (
    .clk  (clk_rx_pma),
    .rst_n(dp_rst_rx_pma_n),
    .d    (pma_rx_signal_detect),
    .q    (sig_pma)
  );

  // ---------------------------------------------------------------------------------------------
  // BER settings from clk_core
  // ---------------------------------------------------------------------------------------------
  wire                    cfg_valid;
  wire                    cfg_ready;
  wire [VG_PRX_CFG_W-1:0] cfg_data;
  wire                    cfg_pma_valid;
  wire [VG_PRX_CFG_W-1:0] cfg_pma_data;
  reg  [VG_PRX_THR_W-1:0] thr_pma_q;
  reg  [VG_PRX_TMR_W-1:0] tmr_pma_q;

  vg_cdc_handshake #(
    .W(VG_PRX_CFG_W)
  ) u_cfg_hs (
    .src_clk  (clk_core),
    .src_rst_n(dp_rst_core_n),
    .src_valid(cfg_valid),
    .src_ready(cfg_ready),
    .src_data (cfg_data),
    .dst_clk  (clk_rx_pma),
    .dst_rst_n(dp_rst_rx_pma_n),
    .dst_valid(cfg_pma_valid),
    .dst_ready(1'b1),
    .dst_data (cfg_pma_data)
  );

  // Defaults until the first settings word arrives after reset.
  always @(posedge clk_rx_pma or negedge dp_rst_rx_pma_n) begin
    if (!dp_rst_rx_pma_n) begin
      thr_pma_q <= VG_PRX_THR_DEF;
      tmr_pma_q <= VG_PRX_TMR10_DEF;
    end else if (cfg_pma_valid) begin
      thr_pma_q <= cfg_pma_data[VG_PRX_THR_W-1:0];
      tmr_pma_q <= cfg_pma_data[VG_PRX_THR_W+:VG_PRX_TMR_W];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Gearbox, lock, BER monitor, decoder
  // ---------------------------------------------------------------------------------------------
  wire                   gb_valid;
  wire [           65:0] gb_blk;
  wire [            5:0] gb_phase;
  wire                   gb_tag;
  wire                   slip;
  wire                   block_lock;
  wire                   eval;
  wire                   sh_valid;
  wire                   hi_ber;
  wire [VG_PRX_EV_N-1:0] ev;

  vg_pcs_rx_gbx u_gbx (
    .clk        (clk_rx_pma),
    .rst_n      (dp_rst_rx_pma_n),
    .pma_rx_data(pma_rx_data),
    .slip       (slip),
    .out_valid  (gb_valid),
    .out_blk    (gb_blk),
    .out_phase  (gb_phase),
    .out_tag    (gb_tag)
  );

  vg_pcs_rx_lock u_lock (
    .clk       (clk_rx_pma),
    .rst_n     (dp_rst_rx_pma_n),
    .signal_ok (sig_pma),
    .in_valid  (gb_valid),
    .in_sh     (gb_blk[1:0]),
    .in_tag    (gb_tag),
    .block_lock(block_lock),
    .slip      (slip),
    .eval      (eval),
    .sh_valid  (sh_valid),
    .ev_invalid(ev[VG_PRX_EV_INVSH]),
    .ev_ber    (ev[VG_PRX_EV_BER]),
    .ev_loss   (ev[VG_PRX_EV_LOSS])
  );

  vg_pcs_rx_ber u_ber (
    .clk       (clk_rx_pma),
    .rst_n     (dp_rst_rx_pma_n),
    .thresh    (thr_pma_q),
    .period    (tmr_pma_q),
    .block_lock(block_lock),
    .eval      (eval),
    .sh_valid  (sh_valid),
    .hi_ber    (hi_ber),
    .ev_rise   (ev[VG_PRX_EV_HIBER])
  );

  vg_pcs_rx_dec u_dec (
    .clk          (clk_rx_pma),
    .rst_n        (dp_rst_rx_pma_n),
    .in_valid     (gb_valid),
    .in_blk       (gb_blk),
    .in_phase     (gb_phase),
    .block_lock   (block_lock),
    .hi_ber       (hi_ber),
    .out_valid    (prx_valid),
    .out_xgd      (prx_xgd),
    .out_xgc      (prx_xgc),
    .out_sof      (prx_sof),
    .out_sof_phase(prx_sof_phase),
    .out_link_ok  (prx_link_ok),
    .ev_err       (ev[VG_PRX_EV_ERR])
  );

  assign prx_block_lock_pma = block_lock;
  assign prx_hi_ber_pma     = hi_ber;

  // ---------------------------------------------------------------------------------------------
  // Status to clk_core, event deltas, register window
  // ---------------------------------------------------------------------------------------------
  vg_cdc_sync2 #(
    .W        (2),
    .RESET_VAL(2'b00),
    .STAGES   (2)
  ) u_sync_status (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    ({hi_ber, block_lock}),
    .q    ({prx_hi_ber, prx_block_lock})
  );

  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (2)
  ) u_sync_sig_core (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (pma_rx_signal_detect),
    .q    (prx_signal_detect)
  );

  wire                                delta_valid;
  wire [VG_PRX_EV_N*VG_PRX_EV_DW-1:0] delta;

  vg_pcs_rx_evacc #(
    .N (VG_PRX_EV_N),
    .DW(VG_PRX_EV_DW)
  ) u_evacc (
    .src_clk  (clk_rx_pma),
    .src_rst_n(dp_rst_rx_pma_n),
    .ev       (ev),
    .dst_clk  (clk_core),
    .dst_rst_n(dp_rst_core_n),
    .dst_valid(delta_valid),
    .dst_delta(delta)
  );

  vg_pcs_rx_regs u_regs (
    .clk             (clk_core),
    .rst_n           (rst_core_n),
    .dp_rst_n        (dp_rst_core_n),
    .rb_req          (rb_req_pcs_rx),
    .rb_wr           (rb_wr),
    .rb_addr         (rb_addr),
    .rb_wdata        (rb_wdata),
    .rb_lock         (rb_lock),
    .rb_ack          (prx_rb_ack),
    .rb_rdata        (prx_rb_rdata),
    .rb_err          (prx_rb_err),
    .speed_25g       (pwr_speed_25g),
    .st_block_lock   (prx_block_lock),
    .st_hi_ber       (prx_hi_ber),
    .st_signal_detect(prx_signal_detect),
    .delta_valid     (delta_valid),
    .delta           (delta),
    .cfg_valid       (cfg_valid),
    .cfg_ready       (cfg_ready),
    .cfg_data        (cfg_data)
  );

endmodule
