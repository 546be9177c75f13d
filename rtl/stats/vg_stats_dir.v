// vg_stats_dir: one direction of the statistics unit (TX when DIR = 0, RX when DIR = 1).
//
// Function: NSRC source FIFOs take the event records, each tagged with the arrival epoch; the
// decoder serves one event per cycle (lowest source first) whose tag is its own epoch and
// pushes the update masks of pipes A, B and C; three counter pipes (vg_stats_pipe) count
// them. Epochs: the decoder moves to the arrival epoch once no source head holds an
// event of its old epoch; each pipe moves once the decoder has and its mask FIFO holds no old
// mask. So every event that arrived before a snapshot command is issued before its pipe's
// snapshot instant, and every later one after it.
// Latency: an event reaches its counter RAM 5 cycles after its record when the pipes are idle.
// Handshakes: src_valid is a one-cycle event per source (an event that finds its FIFO full is
// lost and counted on lost); software operations as in vg_stats_rmw.
module vg_stats_dir #(
  parameter integer DIR         = 0,  // 0: TX (txq, txmm, txfr, tsu), 1: RX (rxm, rxm_mm, rxc)
  parameter integer NSRC        = 4,
  parameter integer NUM_CLASSES = 8
) (
  // Clock and datapath reset
  input  wire               clk,
  input  wire               rst_n,
  // Event records: {len[13:0], class[2:0], flags[15:0], vec[7:0]} per source
  input  wire [   NSRC-1:0] src_valid,
  input  wire [NSRC*41-1:0] src_rec,
  output wire [        2:0] lost,
  // Snapshot and clear
  input  wire               arr_epoch,
  input  wire               clr_start,
  output wire               snap_busy,
  output wire               clr_busy,
  // Init sweep after the datapath reset still running in a pipe
  output wire               init_busy,
  // Nothing queued: source and mask FIFOs empty, no update issued, no snapshot or clear
  output wire               quiet,
  // Software operations: a counter of register window A (sw_req_a) or B (sw_req_b)
  input  wire               sw_req_a,
  input  wire               sw_req_b,
  input  wire [        2:0] sw_kind,
  input  wire [        6:0] sw_idx,
  input  wire [       63:0] sw_wdata,
  input  wire               sw_cor,
  output wire               sw_ack,
  output wire [       63:0] sw_rdata
);
  `include "vg_regmap.vh"
  `include "vg_stats_impl.vh"

  generate
    if (DIR != 0 && DIR != 1) begin : g_bad_dir
      vg_param_error_dir u_error ();
    end
    if ((DIR == 1 && NSRC != 3) || (DIR == 0 && NSRC != 4)) begin : g_bad_nsrc
      vg_param_error_nsrc u_error ();
    end
  endgenerate

  localparam integer EW = VG_SST_EV_W;
  localparam [31:0] LEN_A = (DIR == 0) ? VG_SC_TXA_LEN : VG_SC_RXA_LEN;
  localparam [63:0] LEN_B = (DIR == 0) ? VG_SC_TXB_LEN : VG_SC_RXB_LEN;
  localparam integer SLOTS_A = VG_SST_A_SLOTS;

  // ---------------------------------------------------------------------------------------
  // Source FIFOs
  // ---------------------------------------------------------------------------------------
  wire [       NSRC-1:0] full_w;
  wire [       NSRC-1:0] empty_w;
  wire [       NSRC-1:0] pop_w;
  wire [NSRC*(EW+1)-1:0] head_w;
  wire [       NSRC-1:0] head_cur_w;
  wire [       NSRC-1:0] lost_w;
  reg                    dec_epoch_q;
  wire [     NSRC*4-1:0] level_w;

  genvar s;
  generate
    for (s = 0; s < NSRC; s = s + 1) begin : g_src
      vg_sync_fifo #(
        .W    (EW + 1),
        .DEPTH(VG_SST_SRC_DEPTH)
      ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (src_valid[s] && !full_w[s]),
        .wr_data({arr_epoch, src_rec[s*EW+:EW]}),
        .full   (full_w[s]),
        .rd_en  (pop_w[s]),
        .rd_data(head_w[s*(EW+1)+:EW+1]),
        .empty  (empty_w[s]),
        .level  (level_w[s*4+:4])
      );
      assign head_cur_w[s] = !empty_w[s] && (head_w[s*(EW+1)+EW] == dec_epoch_q);
      assign lost_w[s]     = src_valid[s] && full_w[s];
    end
  endgenerate

  assign lost = {2'd0, lost_w[0]} + {2'd0, lost_w[1]} + {2'd0, lost_w[2]} +
                {2'd0, (NSRC > 3) ? lost_w[NSRC-1] : 1'b0};

  // ---------------------------------------------------------------------------------------
  // Source select (lowest eligible source) and decode
  // ---------------------------------------------------------------------------------------
  reg     [   1:0] sel_w;
  reg              sel_any_w;
  reg     [EW-1:0] sel_rec_w;
  wire    [  31:0] mask_a_w;
  wire    [  63:0] mask_b_w;
  wire             full_a_w;
  wire             full_b_w;
  wire             full_c_w;
  wire             dec_take_w;
  integer          k;

  always @* begin
    sel_w     = 2'd0;
    sel_any_w = 1'b0;
    sel_rec_w = head_w[0+:EW];
    for (k = NSRC - 1; k >= 0; k = k - 1) begin
      if (head_cur_w[k]) begin
        sel_w     = k[1:0];
        sel_any_w = 1'b1;
        sel_rec_w = head_w[k*(EW+1)+:EW];
      end
    end
  end

  assign dec_take_w = sel_any_w && !full_a_w && !full_b_w && !full_c_w;

  generate
    for (s = 0; s < NSRC; s = s + 1) begin : g_pop
      assign pop_w[s] = dec_take_w && (sel_w == s);
    end
    if (DIR == 0) begin : g_tx
      vg_stats_dec_tx #(
        .NUM_CLASSES(NUM_CLASSES)
      ) u_dec (
        .src   (sel_w),
        .len   (sel_rec_w[40:27]),
        .cls   (sel_rec_w[26:24]),
        .flags (sel_rec_w[23:8]),
        .vec   (sel_rec_w[7:0]),
        .mask_a(mask_a_w),
        .mask_b(mask_b_w)
      );
    end else begin : g_rx
      vg_stats_dec_rx #(
        .NUM_CLASSES(NUM_CLASSES)
      ) u_dec (
        .src   (sel_w),
        .len   (sel_rec_w[40:27]),
        .cls   (sel_rec_w[26:24]),
        .flags (sel_rec_w[23:8]),
        .vec   (sel_rec_w[7:0]),
        .mask_a(mask_a_w),
        .mask_b(mask_b_w)
      );
    end
  endgenerate

  // The decoder moves on once no source head holds an event of its epoch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_epoch_q <= 1'b0;
    end else if (arr_epoch != dec_epoch_q && head_cur_w == {NSRC{1'b0}}) begin
      dec_epoch_q <= arr_epoch;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Three counter pipes. The decoder's masks name window counters (A: 32, B: 64); each is
  // counted in the pipe that holds it (doc/uarch/stats.rst, "Pipes"): TX window A counters
  // 10..15 (txq) in TX pipe B at the same number; the per-class counters of window B from
  // C_BASE on in pipe C (TX: class frames 16 + c at c, PFC classes 32 + c at CR + c; RX: PFC
  // classes 40 + c at c); every other counter in the pipe of its window at its number. So the
  // counters of one PFC frame spread over the three pipes. Pipe C keeps its counters in flops.
  // ---------------------------------------------------------------------------------------
  localparam integer CR = (NUM_CLASSES <= 2) ? 2 : ((NUM_CLASSES <= 4) ? 4 : 8);
  localparam integer MW_B = (DIR == 0) ? 16 : 64;
  localparam integer MW_C = (DIR == 0) ? 16 : 8;
  localparam integer SLOTS_B = (DIR == 0) ? VG_SST_TXB_SLOTS : VG_SST_RXB_SLOTS;
  localparam integer SLOTS_C = (DIR == 0) ? 2 * CR : CR;
  localparam integer C_BASE = (DIR == 0) ? VG_SC_TXB_C_BASE : VG_SC_RXB_C_BASE;
  localparam [31:0] A_IN_B = (DIR == 0) ? VG_SC_TXA_IN_B : 32'd0;
  localparam [63:0] B_LOW = (64'd1 << C_BASE) - 64'd1;
  localparam [6:0] CR_7 = CR[6:0];

  wire [31:0] pmask_a_w;
  wire [63:0] pmask_b_w;
  wire [15:0] pmask_c_w;
  wire        a_in_b_w;
  wire        b_in_c_w;
  wire        req_a_w;
  wire        req_b_w;
  wire        req_c_w;
  wire [ 6:0] idx_b_w;
  wire [ 6:0] idx_c_w;
  wire        snap_busy_a_w;
  wire        snap_busy_b_w;
  wire        snap_busy_c_w;
  wire        quiet_a_w;
  wire        quiet_b_w;
  wire        quiet_c_w;
  wire        clr_busy_a_w;
  wire        clr_busy_b_w;
  wire        clr_busy_c_w;
  wire        init_busy_a_w;
  wire        init_busy_b_w;
  wire        init_busy_c_w;
  wire        ack_a_w;
  wire        ack_b_w;
  wire        ack_c_w;
  wire [63:0] rdata_a_w;
  wire [63:0] rdata_b_w;
  wire [63:0] rdata_c_w;

  assign pmask_a_w = mask_a_w & ~A_IN_B;
  assign pmask_b_w = (mask_b_w & B_LOW) | {32'd0, mask_a_w & A_IN_B};
  generate
    if (DIR == 0) begin : g_c_tx
      assign pmask_c_w = {{(16 - 2 * CR) {1'b0}}, mask_b_w[VG_SC_TX_PFC_CLASS+:CR],
                          mask_b_w[VG_SC_TX_CLASS_FRAMES+:CR]};
      assign idx_c_w   = sw_idx[5] ? (CR_7 + {4'd0, sw_idx[2:0]}) : {4'd0, sw_idx[2:0]};
    end else begin : g_c_rx
      assign pmask_c_w = {8'd0, mask_b_w[VG_SC_RX_PFC_CLASS+:8]};
      assign idx_c_w   = {4'd0, sw_idx[2:0]};
    end
  endgenerate

  // Software operations: the window of the request and the counter number give the pipe.
  assign a_in_b_w = A_IN_B[sw_idx[4:0]];
  assign b_in_c_w = {1'b0, sw_idx} >= C_BASE[7:0];
  assign req_a_w  = sw_req_a && !a_in_b_w;
  assign req_b_w  = (sw_req_a && a_in_b_w) || (sw_req_b && !b_in_c_w);
  assign req_c_w  = sw_req_b && b_in_c_w;
  assign idx_b_w  = sw_idx;

  vg_stats_pipe #(
    .MW      (32),
    .DEPTH   (VG_SST_MSK_DEPTH),
    .LEN_MASK(LEN_A),
    .HAS_BASE(0),
    .SLOTS   (SLOTS_A),
    .FLOPS   (0)
  ) u_pipe_a (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (dec_take_w && pmask_a_w != 32'd0),
    .dec_epoch(dec_epoch_q),
    .push_len (sel_rec_w[40:27]),
    .push_mask(pmask_a_w),
    .push_base(7'd0),
    .full     (full_a_w),
    .arr_epoch(arr_epoch),
    .clr_start(clr_start),
    .snap_busy(snap_busy_a_w),
    .clr_busy (clr_busy_a_w),
    .init_busy(init_busy_a_w),
    .quiet    (quiet_a_w),
    .sw_req   (req_a_w),
    .sw_kind  (sw_kind),
    .sw_idx   (sw_idx),
    .sw_wdata (sw_wdata),
    .sw_cor   (sw_cor),
    .sw_ack   (ack_a_w),
    .sw_rdata (rdata_a_w)
  );

  vg_stats_pipe #(
    .MW      (MW_B),
    .DEPTH   (VG_SST_MSK_DEPTH),
    .LEN_MASK(LEN_B[MW_B-1:0]),
    .HAS_BASE(0),
    .SLOTS   (SLOTS_B),
    .FLOPS   (0)
  ) u_pipe_b (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (dec_take_w && pmask_b_w != 64'd0),
    .dec_epoch(dec_epoch_q),
    .push_len (sel_rec_w[40:27]),
    .push_mask(pmask_b_w[MW_B-1:0]),
    .push_base(7'd0),
    .full     (full_b_w),
    .arr_epoch(arr_epoch),
    .clr_start(clr_start),
    .snap_busy(snap_busy_b_w),
    .clr_busy (clr_busy_b_w),
    .init_busy(init_busy_b_w),
    .quiet    (quiet_b_w),
    .sw_req   (req_b_w),
    .sw_kind  (sw_kind),
    .sw_idx   (idx_b_w),
    .sw_wdata (sw_wdata),
    .sw_cor   (sw_cor),
    .sw_ack   (ack_b_w),
    .sw_rdata (rdata_b_w)
  );

  vg_stats_pipe #(
    .MW      (MW_C),
    .DEPTH   (VG_SST_MSK_DEPTH),
    .LEN_MASK({MW_C{1'b0}}),
    .HAS_BASE(0),
    .SLOTS   (SLOTS_C),
    .FLOPS   (1)
  ) u_pipe_c (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (dec_take_w && pmask_c_w != 16'd0),
    .dec_epoch(dec_epoch_q),
    .push_len (sel_rec_w[40:27]),
    .push_mask(pmask_c_w[MW_C-1:0]),
    .push_base(7'd0),
    .full     (full_c_w),
    .arr_epoch(arr_epoch),
    .clr_start(clr_start),
    .snap_busy(snap_busy_c_w),
    .clr_busy (clr_busy_c_w),
    .init_busy(init_busy_c_w),
    .quiet    (quiet_c_w),
    .sw_req   (req_c_w),
    .sw_kind  (sw_kind),
    .sw_idx   (idx_c_w),
    .sw_wdata (sw_wdata),
    .sw_cor   (sw_cor),
    .sw_ack   (ack_c_w),
    .sw_rdata (rdata_c_w)
  );

  assign sw_ack    = ack_a_w || ack_b_w || ack_c_w;
  assign sw_rdata  = ack_c_w ? rdata_c_w : (ack_b_w ? rdata_b_w : rdata_a_w);
  assign snap_busy = (arr_epoch != dec_epoch_q) || snap_busy_a_w || snap_busy_b_w ||
      snap_busy_c_w;
  assign clr_busy  = clr_busy_a_w || clr_busy_b_w || clr_busy_c_w;
  assign init_busy = init_busy_a_w || init_busy_b_w || init_busy_c_w;
  assign quiet     = (&empty_w) && quiet_a_w && quiet_b_w && quiet_c_w && !snap_busy &&
      !clr_busy;

  wire unused_mask_w;
  assign unused_mask_w = &{1'b0, pmask_b_w, pmask_c_w, mask_b_w, sw_idx};

  wire unused_w;
  assign unused_w = &{1'b0, level_w};
endmodule
