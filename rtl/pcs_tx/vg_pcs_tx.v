// vg_pcs_tx: 10GBASE-R / 25GBASE-R 64b/66b transmit PCS (IEEE 802.3 Clause 49).
//
// Function: encoder and transmit state machine in clk_core (vg_pcs_tx_enc), a 32-block
// asynchronous FIFO to clk_tx_pma whose write-side level makes the registered ptx_col_en that
// paces the TX line section (five equal registered copies: port, S0..S2, FIFO write), and on
// the PMA side idle-block insertion and underflow handling (vg_pcs_tx_pma), the scrambled-idle
// test pattern and scrambler (vg_pcs_tx_scr, one stage with the read decision) and the 66:64
// gearbox (vg_pcs_tx_gbx). Timestamp records (gearbox phase, idles inserted, FIFO depth) of
// marked blocks return to clk_core through vg_cdc_handshake (vg_pcs_tx_tsret) and are
// presented at a fixed time after the block's pop (vg_pcs_tx_tsdly); PMA event
// counts and timestamp record drops return as deltas (vg_pcs_tx_evacc). Register window in
// vg_pcs_tx_regs. With HAS_FEC the BASE-R FEC encoder (vg_fec_enc, IEEE 802.3 Clause 74) forms
// FEC words from the scrambled blocks; while PTX_CTRL.FEC_EN is set the line register takes
// them instead of the gearbox words (same slot pattern, same edge).
// Latency: a word on txfr_xgd in a ptx_col_en cycle is in S0 at the edge ending that cycle and
// written into the FIFO two ptx_col_en edges later (S1, S2); FIFO crossing SYNC_STAGES + 1
// clk_tx_pma edges; FIFO pop to pma_tx_data: two clk_tx_pma edges (P0, P1).
// Handshakes: txfr_* is taken on every cycle with ptx_col_en high (no valid/ready); register
// bus ack one cycle after the request; ptx_ts_valid and ptx_irq_ev are one-cycle strobes.
module vg_pcs_tx #(
  parameter integer HAS_FEC = 0  // 1: BASE-R FEC encoder built (PTX_CTRL.FEC_EN)
) (
  // Core clock, datapath reset and register reset
  input  wire        clk_core,
  input  wire        dp_rst_core_n,
  input  wire        rst_core_n,
  // TX PMA clock and datapath reset
  input  wire        clk_tx_pma,
  input  wire        dp_rst_tx_pma_n,
  // TX line section (clk_core)
  input  wire [63:0] txfr_xgd,
  input  wire [ 7:0] txfr_xgc,
  input  wire        txfr_ts_mark,
  output wire        ptx_col_en,
  // FIFO level for the time-stamp unit's egress estimate (clk_core, registered)
  output wire [ 5:0] ptx_fifo_level,
  // Timestamp phase return (clk_core)
  output wire        ptx_ts_valid,
  output wire [ 6:0] ptx_ts_phase,
  output wire [ 7:0] ptx_ts_idles,
  output wire [ 5:0] ptx_ts_depth,
  // PTX_CTRL.FEC_EN for the time-stamp unit (clk_core register level, quasi-static)
  output wire        ptx_fec_en,
  // PMA word (clk_tx_pma)
  output wire [63:0] pma_tx_data,
  // Interrupt events (clk_core): [0] PCS_TX_UFLOW, [1] TX_ERR_BLOCK
  output wire [ 1:0] ptx_irq_ev,
  // Core register bus (clk_core)
  input  wire        rb_req_pcs_tx,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        ptx_rb_ack,
  output wire [31:0] ptx_rb_rdata,
  output wire        ptx_rb_err
);

  `include "vg_pcs.vh"
  `include "vg_xgmii.vh"
  `include "vg_pcs_impl.vh"

  localparam integer AW = VG_PTX_FIFO_AW;
  localparam integer COLEN_HI_I = VG_PTX_COLEN_HI;
  localparam [AW:0] COLEN_HI = COLEN_HI_I[AW:0];

  generate
    if ((VG_PTX_COLEN_HI < 1) || (VG_PTX_COLEN_HI > (1 << AW) - 1)) begin : g_check_colen
      vg_param_error_colen_hi u_param_error ();
    end
    // The two marks must not act together (PCS transmit page, "Block FIFO and ptx_col_en").
    if ((VG_PTX_LOW_MARK < 1) || (VG_PTX_COLEN_HI - VG_PTX_LOW_MARK < VG_PTX_MARK_GAP))
    begin : g_check_low
      vg_param_error_low_mark u_param_error ();
    end
    // ptx_fifo_level and the depth field of a FIFO entry are 6 bits: FIFOs up to 32 blocks.
    if ((VG_PTX_FIFO_AW < 4) || (VG_PTX_FIFO_AW > 5) || (VG_PTX_DEP_W != 6)) begin : g_check_level_w
      vg_param_error_ptx_fifo_level_w u_param_error ();
    end
    // The event deltas are wired as {timestamp drops, underflows, idle inserts}; the record
    // fields as in vg_pcs_impl.vh.
    if ((VG_PTX_EV_N != 3) || (VG_PTX_EV_DW != 16) || (VG_PTX_TS_W != 24)) begin : g_check_ev
      vg_param_error_pcs_tx_ev_fields u_param_error ();
    end
    if ((HAS_FEC != 0) && (HAS_FEC != 1)) begin : g_check_has_fec
      vg_param_error_has_fec u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Core side: column enable, encoder, FIFO write
  // ---------------------------------------------------------------------------------------------
  wire                       col_en_port_q;  // copy for the port (TX framer)
  wire                       col_en_s0_q;  // copies for the encoder stages
  wire                       col_en_s1_q;
  wire                       col_en_s2_q;
  wire                       col_en_wr_q;  // copy for the FIFO write
  wire                       enc_valid;
  wire    [            65:0] enc_blk;
  wire                       enc_in_frame;
  wire                       enc_mark;
  wire                       enc_err_ev;
  wire                       fifo_full;
  wire    [            AW:0] fifo_wr_level;
  wire                       fifo_push = col_en_wr_q && enc_valid;
  wire    [VG_PTX_INS_W-1:0] ins_gray_pma;  // from the PMA side
  wire    [VG_PTX_INS_W-1:0] ins_gray_core;
  reg     [VG_PTX_INS_W-1:0] ins_bin_core;
  integer                    b;

  // The level after this cycle's push, with the read pointer as last seen; the column enable
  // of the next cycle allows one more push only below the mark, so the FIFO never fills.
  wire    [            AW:0] level_next = fifo_wr_level + {{AW{1'b0}}, fifo_push};
  wire                       col_en_next = (level_next < COLEN_HI);

  // Level for the egress estimate: the level after the last cycle's push, with the read
  // pointer as seen in that cycle (time-stamp unit page, "TX egress estimate").
  reg     [            AW:0] fifo_level_q;
  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      fifo_level_q <= {(AW + 1) {1'b0}};
    end else begin
      fifo_level_q <= level_next;
    end
  end
  assign ptx_fifo_level = {{(5 - AW) {1'b0}}, fifo_level_q};

  // Registered copies of the column enable, all from col_en_next and reset to 0, so they are
  // equal in every cycle; each drives one consumer group (fan-out).
  vg_pcs_tx_en_flop u_col_en_port (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (col_en_next),
    .q    (col_en_port_q)
  );

  vg_pcs_tx_en_flop u_col_en_s0 (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (col_en_next),
    .q    (col_en_s0_q)
  );

  vg_pcs_tx_en_flop u_col_en_s1 (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (col_en_next),
    .q    (col_en_s1_q)
  );

  vg_pcs_tx_en_flop u_col_en_s2 (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (col_en_next),
    .q    (col_en_s2_q)
  );

  vg_pcs_tx_en_flop u_col_en_wr (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (col_en_next),
    .q    (col_en_wr_q)
  );

  vg_pcs_tx_enc u_enc (
    .clk         (clk_core),
    .rst_n       (dp_rst_core_n),
    .col_en_s0   (col_en_s0_q),
    .col_en_s1   (col_en_s1_q),
    .col_en_s2   (col_en_s2_q),
    .xgd         (txfr_xgd),
    .xgc         (txfr_xgc),
    .ts_mark     (txfr_ts_mark),
    .blk_valid   (enc_valid),
    .blk         (enc_blk),
    .blk_in_frame(enc_in_frame),
    .blk_mark    (enc_mark),
    .err_ev      (enc_err_ev)
  );

  // PMA insertion count, Gray coded, sampled into each FIFO entry.
  vg_cdc_sync2 #(
    .W        (VG_PTX_INS_W),
    .RESET_VAL({VG_PTX_INS_W{1'b0}}),
    .STAGES   (2)
  ) u_sync_ins (
    .clk  (clk_core),
    .rst_n(dp_rst_core_n),
    .d    (ins_gray_pma),
    .q    (ins_gray_core)
  );

  always @* begin
    ins_bin_core[VG_PTX_INS_W-1] = ins_gray_core[VG_PTX_INS_W-1];
    for (b = VG_PTX_INS_W - 2; b >= 0; b = b - 1) begin
      ins_bin_core[b] = ins_bin_core[b+1] ^ ins_gray_core[b];
    end
  end

  wire [5:0] wr_level6 = {{(5 - AW) {1'b0}}, fifo_wr_level};
  wire [VG_PTX_FIFO_W-1:0] fifo_wr_data = {
    wr_level6, ins_bin_core, enc_mark, enc_in_frame, enc_blk
  };
  wire unused_fifo_full = fifo_full;  // the column enable keeps the level below the mark

  // ---------------------------------------------------------------------------------------------
  // Block FIFO
  // ---------------------------------------------------------------------------------------------
  wire [VG_PTX_FIFO_W-1:0] fifo_rd_data;
  wire fifo_empty;
  wire [AW:0] fifo_rd_level;
  wire fifo_pop;

  vg_async_fifo #(
    .W          (VG_PTX_FIFO_W),
    .AW         (AW),
    .SYNC_STAGES(2)
  ) u_fifo (
    .wr_clk     (clk_core),
    .wr_rst_n   (dp_rst_core_n),
    .wr_en      (fifo_push),
    .wr_data    (fifo_wr_data),
    .wr_full    (fifo_full),
    .wr_level   (fifo_wr_level),
    .rd_clk     (clk_tx_pma),
    .rd_sync_clk(clk_tx_pma),
    .rd_rst_n   (dp_rst_tx_pma_n),
    .rd_en      (fifo_pop),
    .rd_data    (fifo_rd_data),
    .rd_empty   (fifo_empty),
    .rd_level   (fifo_rd_level)
  );

  // ---------------------------------------------------------------------------------------------
  // PMA side: block source, scrambler, gearbox
  // ---------------------------------------------------------------------------------------------
  wire                   src_valid;
  wire [           65:0] src_blk;
  wire [            5:0] src_phase;
  wire                   ts_push;
  wire [VG_PTX_TS_W-1:0] ts_rec;
  wire [VG_PTX_MK_W-1:0] mk_gray_pma;
  wire                   ev_idle;
  wire                   ev_uflow;
  wire                   test_pattern_core;
  wire                   test_pattern_pma;
  wire                   fec_en_core;
  wire                   fec_en_pma;
  wire [           63:0] fec_word;
  wire                   scr_valid;
  wire [           65:0] scr_blk;
  wire [            5:0] scr_phase;

  vg_pcs_tx_pma u_pma (
    .clk       (clk_tx_pma),
    .rst_n     (dp_rst_tx_pma_n),
    .fec_en    (fec_en_pma),
    .fifo_data (fifo_rd_data),
    .fifo_empty(fifo_empty),
    .fifo_level({{(5 - AW) {1'b0}}, fifo_rd_level}),
    .fifo_rd_en(fifo_pop),
    .blk_valid (src_valid),
    .blk       (src_blk),
    .blk_phase (src_phase),
    .ts_push   (ts_push),
    .ts_rec    (ts_rec),
    .mk_gray   (mk_gray_pma),
    .ev_idle   (ev_idle),
    .ev_uflow  (ev_uflow),
    .ins_gray  (ins_gray_pma)
  );

  // PTX_CTRL.TEST_PATTERN is a quasi-static level.
  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (2)
  ) u_sync_tp (
    .clk  (clk_tx_pma),
    .rst_n(dp_rst_tx_pma_n),
    .d    (test_pattern_core),
    .q    (test_pattern_pma)
  );

  vg_pcs_tx_scr u_scr (
    .clk         (clk_tx_pma),
    .rst_n       (dp_rst_tx_pma_n),
    .test_pattern(test_pattern_pma),
    .in_valid    (src_valid),
    .in_blk      (src_blk),
    .in_phase    (src_phase),
    .out_valid   (scr_valid),
    .out_blk     (scr_blk),
    .out_phase   (scr_phase)
  );

  // BASE-R FEC encoder: PTX_CTRL.FEC_EN is quasi-static (changed only under soft reset).
  generate
    if (HAS_FEC != 0) begin : g_fec
      vg_cdc_sync2 #(
        .W        (1),
        .RESET_VAL(1'b0),
        .STAGES   (2)
      ) u_sync_fec (
        .clk  (clk_tx_pma),
        .rst_n(dp_rst_tx_pma_n),
        .d    (fec_en_core),
        .q    (fec_en_pma)
      );

      vg_fec_enc u_fec_enc (
        .clk     (clk_tx_pma),
        .rst_n   (dp_rst_tx_pma_n),
        .en      (fec_en_pma),
        .in_valid(scr_valid),
        .in_blk  (scr_blk),
        .in_slot (scr_phase[5:1]),
        .out_word(fec_word)
      );
    end else begin : g_no_fec
      assign fec_en_pma = 1'b0;
      assign fec_word   = 64'h0;
    end
  endgenerate

  vg_pcs_tx_gbx u_gbx (
    .clk        (clk_tx_pma),
    .rst_n      (dp_rst_tx_pma_n),
    .in_valid   (scr_valid),
    .in_blk     (scr_blk),
    .in_phase   (scr_phase),
    .fec_sel    (fec_en_pma),
    .fec_word   (fec_word),
    .pma_tx_data(pma_tx_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Timestamp records to clk_core
  // ---------------------------------------------------------------------------------------------
  wire                   ts_drop;
  wire                   ts_ret_valid;
  wire [VG_PTX_TS_W-1:0] ts_ret_rec;
  wire                   ts_core_valid;
  wire [           20:0] ts_core_rec;

  vg_pcs_tx_tsret #(
    .W    (VG_PTX_TS_W),
    .DEPTH(VG_PTX_TS_DEPTH)
  ) u_tsret (
    .src_clk  (clk_tx_pma),
    .src_rst_n(dp_rst_tx_pma_n),
    .rec_push (ts_push),
    .rec      (ts_rec),
    .drop     (ts_drop),
    .dst_clk  (clk_core),
    .dst_rst_n(dp_rst_core_n),
    .ts_valid (ts_ret_valid),
    .ts_rec   (ts_ret_rec)
  );

  vg_pcs_tx_tsdly u_tsdly (
    .clk      (clk_core),
    .rst_n    (dp_rst_core_n),
    .mk_gray  (mk_gray_pma),
    .rec_valid(ts_ret_valid),
    .rec      (ts_ret_rec),
    .ts_valid (ts_core_valid),
    .ts_rec   (ts_core_rec)
  );

  assign ptx_ts_valid = ts_core_valid;
  assign ptx_ts_phase = ts_core_rec[6:0];
  assign ptx_ts_idles = ts_core_rec[14:7];
  assign ptx_ts_depth = ts_core_rec[20:15];

  // ---------------------------------------------------------------------------------------------
  // PMA event counts (idle inserts, underflows, timestamp record drops) and the register window
  // ---------------------------------------------------------------------------------------------
  wire                                delta_valid;
  wire [VG_PTX_EV_N*VG_PTX_EV_DW-1:0] delta;
  wire                                irq_uflow;

  vg_pcs_tx_evacc #(
    .N (VG_PTX_EV_N),
    .DW(VG_PTX_EV_DW)
  ) u_evacc (
    .src_clk  (clk_tx_pma),
    .src_rst_n(dp_rst_tx_pma_n),
    .ev       ({ts_drop, ev_uflow, ev_idle}),
    .dst_clk  (clk_core),
    .dst_rst_n(dp_rst_core_n),
    .dst_valid(delta_valid),
    .dst_delta(delta)
  );

  vg_pcs_tx_regs #(
    .HAS_FEC(HAS_FEC)
  ) u_regs (
    .clk         (clk_core),
    .rst_n       (rst_core_n),
    .dp_rst_n    (dp_rst_core_n),
    .rb_req      (rb_req_pcs_tx),
    .rb_wr       (rb_wr),
    .rb_addr     (rb_addr),
    .rb_wdata    (rb_wdata),
    .rb_lock     (rb_lock),
    .rb_ack      (ptx_rb_ack),
    .rb_rdata    (ptx_rb_rdata),
    .rb_err      (ptx_rb_err),
    .err_ev      (enc_err_ev),
    .delta_valid (delta_valid),
    .delta       (delta),
    .fifo_level  (wr_level6),
    .test_pattern(test_pattern_core),
    .fec_en      (fec_en_core),
    .irq_uflow   (irq_uflow)
  );

  assign ptx_fec_en = fec_en_core;

  assign ptx_col_en = col_en_port_q;
  assign ptx_irq_ev = {enc_err_ev, irq_uflow};

endmodule
