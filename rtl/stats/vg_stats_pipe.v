// vg_stats_pipe: one counter pipe of the statistics unit: the emitter (vg_stats_emit), the
// pipe's issue epoch and the read-modify-write pipeline (vg_stats_rmw) over its live and
// snapshot RAMs.
//
// Function: the decoder pushes masks tagged with its epoch; the pipe moves to the decoder's
// epoch once its mask FIFO holds no mask of the old one (empty, or the head is of the new one:
// the FIFO is in order), which is the pipe's snapshot instant (doc/uarch/stats.rst,
// "Snapshot"). snap_busy: the pipe has not reached the arrival epoch or its copy sweep runs.
// Latency: an update is presented in the cycle after its mask is pushed and is in the RAM two
// cycles after it issues; software answers three cycles after sw_req (vg_stats_rmw).
// Handshakes: push must not be high while full; sw_req one cycle, one every four at most.
module vg_stats_pipe #(
  parameter integer          MW       = 32,          // mask slots: 8, 16, 32 or 64
  parameter integer          DEPTH    = 4,           // mask FIFO words
  parameter         [MW-1:0] LEN_MASK = {MW{1'b0}},  // slots that add the length
  parameter integer          HAS_BASE = 0,           // 1: masks carry a counter base
  parameter integer          SLOTS    = 32,          // counters, a power of two 2..128
  parameter integer          FLOPS    = 0            // 1: counters in flops, 0: in macros
) (
  // Clock and datapath reset
  input  wire          clk,
  input  wire          rst_n,
  // Masks from the decoder, tagged with the decoder's epoch
  input  wire          push,
  input  wire          dec_epoch,
  input  wire [  13:0] push_len,
  input  wire [MW-1:0] push_mask,
  input  wire [   6:0] push_base,
  output wire          full,
  // Snapshot and clear
  input  wire          arr_epoch,
  input  wire          clr_start,
  output wire          snap_busy,
  output wire          clr_busy,
  output wire          init_busy,
  // No mask queued and no update offered
  output wire          quiet,
  // Software operations
  input  wire          sw_req,
  input  wire [   2:0] sw_kind,
  input  wire [   6:0] sw_idx,
  input  wire [  63:0] sw_wdata,
  input  wire          sw_cor,
  output wire          sw_ack,
  output wire [  63:0] sw_rdata
);

  reg         ep_q;
  wire        other_w;
  wire        empty_w;
  wire        upd_valid_w;
  wire        upd_ready_w;
  wire [ 6:0] upd_idx_w;
  wire [13:0] upd_add_w;
  wire        copy_busy_w;

  vg_stats_emit #(
    .MW      (MW),
    .DEPTH   (DEPTH),
    .LEN_MASK(LEN_MASK),
    .HAS_BASE(HAS_BASE)
  ) u_emit (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_tag  (dec_epoch),
    .push_len  (push_len),
    .push_mask (push_mask),
    .push_base (push_base),
    .full      (full),
    .epoch     (ep_q),
    .head_other(other_w),
    .empty     (empty_w),
    .upd_valid (upd_valid_w),
    .upd_ready (upd_ready_w),
    .upd_idx   (upd_idx_w),
    .upd_add   (upd_add_w)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_q <= 1'b0;
    end else if (ep_q != dec_epoch && (empty_w || other_w)) begin
      ep_q <= dec_epoch;
    end
  end

  vg_stats_rmw #(
    .SLOTS(SLOTS),
    .FLOPS(FLOPS)
  ) u_rmw (
    .clk      (clk),
    .rst_n    (rst_n),
    .upd_valid(upd_valid_w),
    .upd_ready(upd_ready_w),
    .upd_idx  (upd_idx_w),
    .upd_add  (upd_add_w),
    .sw_req   (sw_req),
    .sw_kind  (sw_kind),
    .sw_idx   (sw_idx),
    .sw_wdata (sw_wdata),
    .sw_cor   (sw_cor),
    .sw_ack   (sw_ack),
    .sw_rdata (sw_rdata),
    .epoch    (ep_q),
    .clr_start(clr_start),
    .copy_busy(copy_busy_w),
    .clr_busy (clr_busy),
    .init_busy(init_busy)
  );

  assign snap_busy = (ep_q != arr_epoch) || copy_busy_w;
  assign quiet     = empty_w && !upd_valid_w;

endmodule
