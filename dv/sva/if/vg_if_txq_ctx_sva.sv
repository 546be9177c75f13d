// Bound checker for one read-context word stream, txq to txmm, with the grants of that context
// ("Unit-to-unit interfaces", "Read-context word streams, txq to txmm" and "txq and tsel";
// TX queue manager microarchitecture, "Read contexts"). Bound twice into vg_txq (exp, pre).
// - valid/ready: a word presented while not taken stays presented and unchanged, except in
//   the cycle of txmm_X_drop or txmm_pre_abort (the context then discards the frame's remaining
//   words) and in the cycle of txmm_X_ret (the context stops presenting and returns its frames
//   not started);
// - frame structure by transfers: no sof inside a frame, no word outside a frame (a drop or an
//   abort ends the frame), nbytes 8 except on eof and 1..8 on eof;
// - class, tscmd and tsid constant through a frame, class below NUM_CLASSES; len changes only
//   from all ones to the final length, and the octets of a frame add up to its known len;
// - frames appear in grant order with the granted class; a return (txmm_X_ret) voids the
//   grants whose frames have not appeared and those of its cycle and the next (decided before
//   txq_X_busy rose), and ends the frame on the stream (its frames go back to their queues);
// - a frame whose first word carries a known length runs without a gap to its eof, or to a
//   return or an abort;
// - txmm_X_drop one cycle, only inside a frame;
// - txmm_pre_abort (abort; the exp instance ties it low) one cycle, only inside a frame (its
//   eof word not taken), no transfer in its cycle (txmm_pre_ready low), never with a drop;
// - reset value: valid low.
module vg_if_txq_ctx_sva #(
  parameter int    NUM_CLASSES = 8,
  parameter string CTX         = "exp"
) (
  // clock and datapath reset (clk_core)
  input logic        clk,
  input logic        rst_n,
  // grant from tsel
  input logic        grant,
  input logic [ 2:0] grant_class,
  // word stream
  input logic        valid,
  input logic        ready,
  input logic [63:0] data,
  input logic [ 3:0] nbytes,
  input logic        sof,
  input logic        eof,
  input logic        err,
  input logic [ 2:0] cls,
  input logic [ 1:0] tscmd,
  input logic [ 7:0] tsid,
  input logic [13:0] len,
  input logic        drop,
  input logic        ret,
  // link-failure end of the frame in progress (txmm_pre_abort; tied low for exp)
  input logic        abort
);

  localparam logic [13:0] LEN_UNKNOWN = '1;
  localparam int GQ_DEPTH = 16;

  wire         xfer = valid && ready;

  // Frame state from the transfers: in_frame_q from the transfer of a sof word (not also eof)
  // until the transfer of the eof word, a drop, an abort or a return.
  logic        in_frame_q;
  logic [ 2:0] f_class_q;
  logic [ 1:0] f_tscmd_q;
  logic [ 7:0] f_tsid_q;
  logic [13:0] f_len_q;
  logic        f_known_q;
  logic [15:0] f_octets_q;  // octets of the frame's words transferred before this cycle
  logic        ret_q;       // the cycle after a return (its grants are void too)

  // Granted classes not yet started on the stream (in order).
  logic [ 2:0] gq_class                                                                 [GQ_DEPTH];
  logic [ 3:0] gq_rd_q;
  logic [ 3:0] gq_wr_q;
  logic [ 4:0] gq_cnt_q;
  wire         sof_xfer = xfer && sof;

  logic [15:0] octets_now;
  always_comb octets_now = (sof ? 16'd0 : f_octets_q) + 16'(nbytes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      f_known_q  <= 1'b0;
      f_octets_q <= '0;
      gq_rd_q    <= '0;
      gq_wr_q    <= '0;
      gq_cnt_q   <= '0;
      ret_q      <= 1'b0;
    end else begin
      ret_q <= ret;
      if (xfer) begin
        f_octets_q <= octets_now;
        f_len_q    <= len;
        if (sof) begin
          f_class_q <= cls;
          f_tscmd_q <= tscmd;
          f_tsid_q  <= tsid;
          f_known_q <= (len != LEN_UNKNOWN);
        end
      end
      if (drop || abort || ret) begin
        in_frame_q <= 1'b0;
      end else if (xfer) begin
        in_frame_q <= !eof;
      end
      if (ret) begin
        gq_rd_q  <= gq_wr_q;
        gq_cnt_q <= '0;
      end else begin
        if (grant && !ret_q) begin
          gq_class[gq_wr_q] <= grant_class;
          gq_wr_q           <= gq_wr_q + 4'd1;
        end
        if (sof_xfer && gq_cnt_q != 0) begin
          gq_rd_q <= gq_rd_q + 4'd1;
        end
        gq_cnt_q <= gq_cnt_q + {4'd0, grant && !ret_q} - {4'd0, sof_xfer && gq_cnt_q != 0};
      end
    end
  end

  // A clock edge has passed: flops held in reset from time zero take their reset value
  // at the first edge, so reset values are checked from the second edge on. The flag marks
  // simulation time, not design state, so it has an initial value and no reset.
  /* verilator lint_off PROCASSINIT */
  logic clk_edge_seen = 1'b0;
  always @(posedge clk) clk_edge_seen <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready && !drop &&
    !abort |=> ret ||
    valid && $stable(
      {data, nbytes, sof, eof, err, cls, tscmd, tsid, len}
  ))
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): word withdrawn or changed before transfer", CTX);

  a_sof_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) sof_xfer |-> !in_frame_q)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): sof transferred inside a frame", CTX);

  a_word_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) xfer && !sof |-> in_frame_q)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): word transferred outside a frame", CTX);

  a_nbytes_full :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eof |-> nbytes == 4'd8)
  else
    $error("vg_if_txq_ctx_sva (txq_%s -> txmm): nbytes %0d on a word that is not eof", CTX, nbytes);

  a_nbytes_eof :
  assert property (@(posedge clk) disable iff (!rst_n) valid && eof |-> nbytes >= 4'd1 &&
    nbytes <= 4'd8)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): nbytes %0d on eof", CTX, nbytes);

  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> int'(cls) < NUM_CLASSES)
  else
    $error(
        "vg_if_txq_ctx_sva (txq_%s -> txmm): class %0d not below NUM_CLASSES %0d",
        CTX,
        cls,
        NUM_CLASSES
    );

  a_fields_constant :
  assert property (@(posedge clk) disable iff (!rst_n) xfer && !sof && in_frame_q |->
    cls == f_class_q && tscmd == f_tscmd_q && tsid == f_tsid_q)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): class/tscmd/tsid changed inside a frame", CTX);

  a_len_constant :
  assert property (@(posedge clk) disable iff (!rst_n) xfer && !sof && in_frame_q &&
    f_len_q != LEN_UNKNOWN |-> len == f_len_q)
  else
    $error(
        "vg_if_txq_ctx_sva (txq_%s -> txmm): len %0d changed from %0d inside a frame",
        CTX,
        len,
        f_len_q
    );

  a_len_octets :
  assert property (@(posedge clk) disable iff (!rst_n) xfer && eof && len != LEN_UNKNOWN |->
    octets_now == 16'(len))
  else
    $error(
        "vg_if_txq_ctx_sva (txq_%s -> txmm): frame of %0d octets carries len %0d",
        CTX,
        octets_now,
        len
    );

  a_sof_granted :
  assert property (@(posedge clk) disable iff (!rst_n) sof_xfer |-> gq_cnt_q != 0)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): frame started without a grant", CTX);

  a_sof_grant_class :
  assert property (@(posedge clk) disable iff (!rst_n) sof_xfer && gq_cnt_q != 0 |->
    cls == gq_class[gq_rd_q])
  else
    $error(
        "vg_if_txq_ctx_sva (txq_%s -> txmm): frame of class %0d, oldest grant class %0d",
        CTX,
        cls,
        gq_class[gq_rd_q]
    );

  a_grant_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(gq_cnt_q) < GQ_DEPTH)
  else
    $error("vg_if_txq_ctx_sva (txq_%s -> txmm): %0d grants without a frame start", CTX, gq_cnt_q);

  a_no_gap_known_len :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q && f_known_q |-> valid || ret ||
    abort)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): gap inside a frame of known length", CTX);

  a_drop_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> !drop)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_%s_drop longer than one cycle", CTX, CTX);

  a_drop_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> in_frame_q)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_%s_drop outside a frame", CTX, CTX);

  a_abort_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !abort)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_pre_abort longer than one cycle", CTX);

  a_abort_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> in_frame_q)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_pre_abort outside a frame", CTX);

  a_abort_no_xfer :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !ready)
  else
    $error(
        "vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_%s_ready high with txmm_pre_abort (valid %0b)",
        CTX,
        CTX,
        valid
    );

  a_abort_not_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort && drop))
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): txmm_pre_abort with txmm_%s_drop", CTX, CTX);

  a_reset_values :
  assert property (@(posedge clk) clk_edge_seen && !rst_n && $past(!rst_n) |-> !valid)
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): valid high during reset", CTX);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid, ready, drop, abort, grant}
  ) && (!valid || !$isunknown(
      {sof, eof, nbytes, cls}
  )))
  else $error("vg_if_txq_ctx_sva (txq_%s -> txmm): unknown handshake or control", CTX);

endmodule
