// vg_stats_emit: mask FIFO and update emitter of one counter pipe.
//
// Function: the decoder pushes one update mask per event (bit n set: add to counter n of this
// pipe) with the event length and its epoch tag into a DEPTH-word FIFO. The emitter takes the
// lowest bit of the head mask not yet issued, presents it as one update (counter n, addend the
// length when LEN_MASK bit n is set, else 1) and marks it done; after the last bit it pops the
// head. The head is served only while its tag equals the pipe epoch, so the updates of a
// snapshot epoch issue before that pipe moves on. With HAS_BASE each mask carries a counter
// base (push_base, a multiple of MW), ORed with the bit number at issue (the per stream filter
// pipe: one 8-slot mask per record, the filter's base).
// Latency: an update is presented in the cycle after its mask is pushed; one update per cycle.
// Handshakes: push must not be high while full; upd_valid/upd_ready (an update issues in a
// cycle with both high; upd_valid does not wait for upd_ready).
module vg_stats_emit #(
  parameter integer          MW       = 32,          // mask slots: 8, 16, 32 or 64
  parameter integer          DEPTH    = 4,
  parameter         [MW-1:0] LEN_MASK = {MW{1'b0}},
  parameter integer          HAS_BASE = 0            // 1: masks carry push_base
) (
  // Clock and datapath reset
  input  wire          clk,
  input  wire          rst_n,
  // Masks from the decoder
  input  wire          push,
  input  wire          push_tag,
  input  wire [  13:0] push_len,
  input  wire [MW-1:0] push_mask,
  input  wire [   6:0] push_base,
  output wire          full,
  // Epoch
  input  wire          epoch,
  output wire          head_other,  // the head mask is of the other (next) epoch
  output wire          empty,
  // Updates to the read-modify-write pipeline
  output wire          upd_valid,
  input  wire          upd_ready,
  output reg  [   6:0] upd_idx,
  output wire [  13:0] upd_add
);

  generate
    if (MW != 8 && MW != 16 && MW != 32 && MW != 64) begin : g_bad_mw
      vg_param_error_mw u_error ();
    end
    if (HAS_BASE != 0 && HAS_BASE != 1) begin : g_bad_has_base
      vg_param_error_has_base u_error ();
    end
  endgenerate

  localparam integer BW = (HAS_BASE != 0) ? 7 : 0;
  localparam integer FW = MW + 15 + BW;

  wire [             FW-1:0] head_w;
  wire                       empty_w;
  wire                       head_tag_w;
  wire [               13:0] head_len_w;
  wire [             MW-1:0] head_mask_w;
  wire [                6:0] head_base_w;
  wire [             FW-1:0] push_word_w;
  reg  [             MW-1:0] done_q;
  wire [             MW-1:0] left_w;
  wire [             MW-1:0] low_w;
  wire [             MW-1:0] rest_w;
  wire                       issue_w;
  wire                       pop_w;
  wire [$clog2(DEPTH+1)-1:0] level_w;

  vg_sync_fifo #(
    .W    (FW),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (push),
    .wr_data(push_word_w),
    .full   (full),
    .rd_en  (pop_w),
    .rd_data(head_w),
    .empty  (empty_w),
    .level  (level_w)
  );

  generate
    if (HAS_BASE != 0) begin : g_base
      assign push_word_w = {push_base, push_tag, push_len, push_mask};
      assign head_base_w = head_w[FW-1-:7];
    end else begin : g_no_base
      wire unused_base_w;

      assign push_word_w   = {push_tag, push_len, push_mask};
      assign head_base_w   = 7'd0;
      assign unused_base_w = &{1'b0, push_base};
    end
  endgenerate

  assign head_tag_w  = head_w[MW+14];
  assign head_len_w  = head_w[MW+13:MW];
  assign head_mask_w = head_w[MW-1:0];
  assign head_other  = !empty_w && (head_tag_w != epoch);
  assign empty       = empty_w;

  // Lowest bit not yet issued: isolate it with the two's complement.
  assign left_w    = head_mask_w & ~done_q;
  assign low_w     = left_w & (~left_w + {{(MW - 1) {1'b0}}, 1'b1});
  assign rest_w    = left_w & ~low_w;
  assign upd_valid = !empty_w && (head_tag_w == epoch) && (left_w != {MW{1'b0}});
  assign issue_w   = upd_valid && upd_ready;
  // A mask with no bit left (never pushed by the decoder, but harmless) is popped too.
  assign pop_w     = !empty_w && (head_tag_w == epoch) &&
                     ((issue_w && rest_w == {MW{1'b0}}) || left_w == {MW{1'b0}});
  assign upd_add   = ((low_w & LEN_MASK) != {MW{1'b0}}) ? head_len_w : 14'd1;

  // One-hot to index: OR of the positions.
  integer n;
  always @* begin
    upd_idx = head_base_w;
    for (n = 0; n < MW; n = n + 1) begin
      if (low_w[n]) begin
        upd_idx = upd_idx | n[6:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= {MW{1'b0}};
    end else if (pop_w) begin
      done_q <= {MW{1'b0}};
    end else if (issue_w) begin
      done_q <= done_q | low_w;
    end
  end

  wire unused_w;
  assign unused_w = &{1'b0, level_w};
endmodule
