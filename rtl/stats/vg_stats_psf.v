// vg_stats_psf: per stream filter counters of the statistics unit (pipe PSF).
//
// Function: the psfp record (filter, VG_STP_* flags) enters a source FIFO tagged with the
// arrival epoch; the decoder serves one record per cycle of its own epoch and pushes one 8-slot
// mask (slot k: counter k of the filter, doc/uarch/stats.rst "Per stream filter counters") with
// the filter's counter base into the emitter of the filter's pipe (filters 0..15: pipe 0,
// 16..31: pipe 1); each pipe (vg_stats_pipe) is an emitter and a read-modify-write pipeline
// over its live and snapshot RAMs. Epochs move as in vg_stats_dir, so the snapshot rule holds
// for these counters.
// Latency: a record reaches its counter RAM 5 cycles after it arrives when its pipe is idle.
// Handshakes: rec_valid is a one-cycle event (a record that finds the FIFO full is lost and
// counted on lost); software operations as in vg_stats_rmw, one pipe per request.
module vg_stats_psf #(
  parameter integer FILTERS = 32
) (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // psfp statistics record
  input  wire        rec_valid,
  input  wire [ 4:0] rec_filter,
  input  wire [ 7:0] rec_flags,
  output wire        lost,
  // Snapshot and clear
  input  wire        arr_epoch,
  input  wire        clr_start,
  output wire        snap_busy,
  output wire        clr_busy,
  output wire        init_busy,
  // Nothing queued: FIFO and masks empty, no update offered, no snapshot or clear
  output wire        quiet,
  // Software operations: pipe select (bit p: pipe p), operation, answer
  input  wire [ 1:0] sw_req,
  input  wire [ 2:0] sw_kind,
  input  wire [ 6:0] sw_idx,
  input  wire [63:0] sw_wdata,
  input  wire        sw_cor,
  output wire        sw_ack,
  output wire [63:0] sw_rdata
);
  `include "vg_stats_impl.vh"
  `include "vg_sideband.vh"

  generate
    if (FILTERS < 1 || FILTERS > 32) begin : g_bad_filters
      vg_param_error_psf_filters u_error ();
    end
  endgenerate

  localparam integer NP = (FILTERS > 16) ? 2 : 1;  // pipes
  localparam integer FPP = (FILTERS > 16) ? 16 : FILTERS;  // filters per pipe
  // Counters per pipe: 8 slots per filter, at least the RMW minimum.
  localparam integer SLOTS = (FPP * 8 < 8) ? 8 : FPP * 8;
  localparam integer RW = 1 + 5 + 6;  // FIFO word: epoch, filter, six flags

  // ---------------------------------------------------------------------------------------
  // Source FIFO and decode
  // ---------------------------------------------------------------------------------------
  wire [RW-1:0] head_w;
  wire          full_w;
  wire          empty_w;
  wire [   3:0] level_w;
  wire          head_cur_w;
  wire          pop_w;
  reg           dec_epoch_q;
  wire [   5:0] flags6_w;
  wire [   4:0] h_filter_w;
  wire [   7:0] h_mask_w;
  wire          h_pipe_w;
  wire [NP-1:0] mfull_w;
  wire          tgt_full_w;

  assign flags6_w = {
    rec_flags[VG_STP_RED],
    rec_flags[VG_STP_SDU_DROP],
    rec_flags[VG_STP_SDU_PASS],
    rec_flags[VG_STP_GATE_DROP],
    rec_flags[VG_STP_PASS],
    rec_flags[VG_STP_MATCH]
  };

  vg_sync_fifo #(
    .W    (RW),
    .DEPTH(VG_SST_SRC_DEPTH)
  ) u_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (rec_valid && !full_w),
    .wr_data({arr_epoch, rec_filter, flags6_w}),
    .full   (full_w),
    .rd_en  (pop_w),
    .rd_data(head_w),
    .empty  (empty_w),
    .level  (level_w)
  );

  assign lost       = rec_valid && full_w;
  assign head_cur_w = !empty_w && (head_w[RW-1] == dec_epoch_q);
  assign h_filter_w = head_w[10:6];
  // Slot k counts counter k: MATCH, PASS, NOT_PASS, SDU_PASS, SDU_DROP, RED.
  assign h_mask_w   = {2'b00, head_w[5:0]};
  assign h_pipe_w   = (NP > 1) && h_filter_w[4];
  assign tgt_full_w = mfull_w[h_pipe_w];
  assign pop_w      = head_cur_w && !tgt_full_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_epoch_q <= 1'b0;
    end else if (arr_epoch != dec_epoch_q && !head_cur_w) begin
      dec_epoch_q <= arr_epoch;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counter pipes
  // ---------------------------------------------------------------------------------------
  wire [   NP-1:0] ack_w;
  wire [NP*64-1:0] rdata_w;
  wire [   NP-1:0] snap_busy_w;
  wire [   NP-1:0] clr_busy_w;
  wire [   NP-1:0] init_busy_w;
  wire [   NP-1:0] quiet_w;

  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_pipe
      vg_stats_pipe #(
        .MW      (8),
        .DEPTH   (VG_SST_MSK_DEPTH),
        .LEN_MASK(8'h00),
        .HAS_BASE(1),
        .SLOTS   (SLOTS)
      ) u_pipe (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (pop_w && (h_pipe_w == p) && (h_mask_w != 8'd0)),
        .dec_epoch(dec_epoch_q),
        .push_len (14'd0),
        .push_mask(h_mask_w),
        .push_base({h_filter_w[3:0], 3'b000}),
        .full     (mfull_w[p]),
        .arr_epoch(arr_epoch),
        .clr_start(clr_start),
        .snap_busy(snap_busy_w[p]),
        .clr_busy (clr_busy_w[p]),
        .init_busy(init_busy_w[p]),
        .quiet    (quiet_w[p]),
        .sw_req   (sw_req[p]),
        .sw_kind  (sw_kind),
        .sw_idx   (sw_idx),
        .sw_wdata (sw_wdata),
        .sw_cor   (sw_cor),
        .sw_ack   (ack_w[p]),
        .sw_rdata (rdata_w[p*64+:64])
      );
    end
    if (NP == 1) begin : g_one
      wire unused_w;

      assign unused_w = &{1'b0, sw_req[1], h_filter_w[4]};
      assign sw_ack   = ack_w[0];
      assign sw_rdata = rdata_w[63:0];
    end else begin : g_two
      assign sw_ack   = ack_w[0] || ack_w[1];
      assign sw_rdata = ack_w[1] ? rdata_w[127:64] : rdata_w[63:0];
    end
  endgenerate

  assign snap_busy = (arr_epoch != dec_epoch_q) || (snap_busy_w != {NP{1'b0}});
  assign clr_busy  = clr_busy_w != {NP{1'b0}};
  assign init_busy = init_busy_w != {NP{1'b0}};
  assign quiet     = empty_w && (&quiet_w) && !snap_busy && !clr_busy;

  wire unused_lvl_w;
  assign unused_lvl_w = &{1'b0, level_w, rec_flags[7:6]};
endmodule
