// vg_fec_dec_lock: FEC block lock state machine of the BASE-R FEC decoder (IEEE Std 802.3
// Clause 74, "FEC block synchronization"), clk_rx_pma.
//
// Function: one evaluation per candidate FEC block whose tag equals the expected tag (which
// toggles with each slip sent). Hunting (not locked): a zero syndrome counts one good block and
// lock_n consecutive good blocks set fec_lock; a non-zero syndrome clears the count and sends a
// slip. Locked: each block result (search done) that is uncorrectable counts one bad block,
// any other clears the count; lock_m consecutive bad blocks clear fec_lock, pulse ev_loss and
// send a slip. en low holds LOCK_INIT (not locked, counts zero). While locked the block
// results also give the corrected / uncorrectable events. fec_lock, the lock that the PCS
// follows, covers only blocks of the locked candidate: it rises once the lock is set and the
// word in K1 (forming the next output block) carries the locked candidate's tag, so the blocks
// of the previous candidate still in the 63-edge pipeline leave unlocked; it falls with the lock.
// Latency: slip and the events are registered one edge after syn_done / res_valid; fec_lock
// rises at that edge or with the first K1 word of the candidate, and falls at that edge.
// Handshakes: slip is a one-cycle command to the aligner.
module vg_fec_dec_lock (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // Configuration (synchronized levels)
  input  wire        en,
  input  wire [ 7:0] lock_n,
  input  wire [ 7:0] lock_m,
  // Syndrome of a candidate (S3)
  input  wire        syn_done,
  input  wire [31:0] syn,
  input  wire        syn_tag,
  // Block result of the search (X4)
  input  wire        res_valid,
  input  wire        res_corr,
  input  wire        res_uncorr,
  input  wire        res_tag,
  // Word in the output stage K1 and its alignment tag
  input  wire        k1_valid,
  input  wire        k1_tag,
  // Lock state, slip command, events (one-cycle pulses)
  output wire        fec_lock,
  output wire        slip,
  output wire        ev_corr,
  output wire        ev_uncorr,
  output wire        ev_loss
);

  reg        lock_q;
  reg        pcs_lock_q;  // lock_q, and the output has reached the locked candidate
  reg        tag_exp_q;
  reg  [7:0] good_q;
  reg  [7:0] bad_q;
  reg        slip_q;
  reg        ev_corr_q;
  reg        ev_uncorr_q;
  reg        ev_loss_q;

  wire       syn_ev = en && !lock_q && syn_done && (syn_tag == tag_exp_q);
  wire       res_ev = en && lock_q && res_valid && (res_tag == tag_exp_q);
  wire       syn_zero = (syn == 32'h0);
  wire [7:0] good_inc = good_q + 8'd1;
  wire [7:0] bad_inc = bad_q + 8'd1;

  // Next state: LOCK_INIT / hunting (good count) / locked (bad count).
  reg        lock_next;
  reg  [7:0] good_next;
  reg  [7:0] bad_next;
  reg        slip_next;

  always @* begin
    lock_next = lock_q;
    good_next = good_q;
    bad_next  = bad_q;
    slip_next = 1'b0;
    if (!en) begin
      lock_next = 1'b0;
      good_next = 8'd0;
      bad_next  = 8'd0;
    end else if (syn_ev) begin
      if (!syn_zero) begin
        good_next = 8'd0;
        slip_next = 1'b1;
      end else if (good_inc >= lock_n) begin
        lock_next = 1'b1;
        good_next = 8'd0;
        bad_next  = 8'd0;
      end else begin
        good_next = good_inc;
      end
    end else if (res_ev) begin
      if (!res_uncorr) begin
        bad_next = 8'd0;
      end else if (bad_inc >= lock_m) begin
        lock_next = 1'b0;
        bad_next  = 8'd0;
        slip_next = 1'b1;
      end else begin
        bad_next = bad_inc;
      end
    end
  end

  // The candidate's tag (tag_exp_q) does not change while lock_next is high. At the lock edge
  // the output stage holds words of the previous candidate (the pipeline is 63 edges long, a
  // candidate lasts at least 33 + VG_FEC_SLIP_WORD words), never those of the one before it,
  // whose tag equals the locked one.
  wire pcs_lock_next = lock_next && (pcs_lock_q || (k1_valid && (k1_tag == tag_exp_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q      <= 1'b0;
      pcs_lock_q  <= 1'b0;
      good_q      <= 8'd0;
      bad_q       <= 8'd0;
      slip_q      <= 1'b0;
      ev_corr_q   <= 1'b0;
      ev_uncorr_q <= 1'b0;
      ev_loss_q   <= 1'b0;
    end else begin
      lock_q      <= lock_next;
      pcs_lock_q  <= pcs_lock_next;
      good_q      <= good_next;
      bad_q       <= bad_next;
      slip_q      <= slip_next;
      ev_corr_q   <= res_ev && res_corr;
      ev_uncorr_q <= res_ev && res_uncorr;
      ev_loss_q   <= pcs_lock_q && !pcs_lock_next;
    end
  end

  // Expected tag: toggles with each slip sent (results of the old alignment are ignored).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_exp_q <= 1'b0;
    end else if (!en) begin
      tag_exp_q <= 1'b0;
    end else if (slip_next) begin
      tag_exp_q <= !tag_exp_q;
    end
  end

  assign fec_lock  = pcs_lock_q;
  assign slip      = slip_q;
  assign ev_corr   = ev_corr_q;
  assign ev_uncorr = ev_uncorr_q;
  assign ev_loss   = ev_loss_q;

endmodule
