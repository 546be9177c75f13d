// Bound checker for the merge control signals of the "Unit-to-unit interfaces" page ("Merge to
// framer", merge control table) and the preemption rules of the TX MAC merge (register map,
// txmm window). Bound into vg_tsn_mac, where the read-context streams, grants and the mPacket
// stream meet.
// - rxm_verify_rx and rxm_respond_rx are one-cycle events (an SMD-V or SMD-R mPacket lasts
//   eight words, so two events are never on consecutive cycles), never together;
// - txmm_exp_done / txmm_pre_done: one pulse per frame of that context, for a frame whose eof
//   word the merge took (or that it dropped, or for pre ended by txmm_pre_abort, whose eof word
//   is never taken): never more pulses than frames ended, never more
//   than frames granted, and never more than MAX_PENDING frames ended without their pulse.
//   The interface page says "txmm took the eof word"; the TX MAC merge page gives the pulse
//   the cycle after the eof word moves from the two-entry lane buffer to the output register,
//   which at 10G can be tens of cycles after the context handed it over, so no time bound is
//   checked: only the count (one eof in the lane and one pulse in its register); a return
//   (txmm_X_ret: the merge discarded the context's lane, whose frames go back to their queues
//   without a done pulse) leaves no frame of the context ended and pending;
// - txmm_pre_abort comes with txmm_pre_done in its cycle (TX MAC merge page, "Link failure": the
//   abort pulses "in the cycle after the word is loaded"; "Underrun, done pulses and drop": the
//   done pulse is registered, the cycle after the frame "is ended ... by a link failure (its
//   aborting word loaded)"). Not the converse: with the frame's eof word already in the lane
//   the done pulse comes without an abort;
// - no cut (an eop of a preemptable mPacket that is not final, not verify/respond) while
//   txmm_preempt_active is low;
// - while txmm_hold_active is high no preemptable mPacket is in progress or starts on the
//   mPacket stream ("a hold has taken effect (no preemptable mPacket is on the line)");
// - while tsel_hold_req has been high with preemption active for HOLD_LAG cycles, no new
//   preemptable frame (SMD-S mPacket) starts;
// - pace of the merge per read context X ("Read-context word streams, txq to txmm"): over any
//   run of cycles the merge takes at most PACE_AHEAD (3: two lane-buffer words and the output
//   register) words more from context X (txq_X_valid && txmm_X_ready) than there are cycles
//   with txfr_ready high in the run. A saturating count, max(0, count + taken - txfr_ready),
//   is the largest excess over the runs that end in this cycle; it includes the cycle's own
//   transfer and txfr_ready and is checked in every cycle. "The count starts again after a
//   txmm_X_drop, txmm_X_ret or txmm_pre_abort": the cycle of the pulse still belongs to the
//   old count (its transfer and txfr_ready are counted and checked there), and the new count
//   starts at zero in the cycle after it, so a run that holds the pulse's cycle ends there.
//   Checked on every word taken; txfr_ready is counted for both contexts, whichever mPacket
//   takes the cycle;
// - the levels and pulses are known out of reset.
module vg_if_mmctl_sva #(
  parameter int MAX_PENDING = 2,
  parameter int HOLD_LAG    = 40,
  parameter int PACE_AHEAD  = 3
) (
  // clock and datapath reset (clk_core)
  input logic       clk,
  input logic       rst_n,
  // merge control
  input logic       hold_req,
  input logic       preempt_active,
  input logic       hold_active,
  input logic       verify_rx,
  input logic       respond_rx,
  input logic       exp_done,
  input logic       pre_done,
  input logic       exp_ret,
  input logic       pre_ret,
  // grants and read-context ends
  input logic       exp_grant,
  input logic       pre_grant,
  input logic       exp_valid,
  input logic       exp_ready,
  input logic       exp_eof,
  input logic       exp_drop,
  input logic       pre_valid,
  input logic       pre_ready,
  input logic       pre_eof,
  input logic       pre_drop,
  input logic       pre_abort,
  // mPacket stream txmm to txfr
  input logic       mp_valid,
  input logic       mp_ready,
  input logic       mp_sop,
  input logic       mp_eop,
  input logic [7:0] mp_smd,
  input logic       mp_cont,
  input logic       mp_pmac,
  input logic       mp_final
);

  `include "vg_mac.vh"

  wire mp_xfer = mp_valid && mp_ready;
  wire smd_vr = (mp_smd == VG_SMD_V) || (mp_smd == VG_SMD_R);
  wire exp_end = (exp_valid && exp_ready && exp_eof) || exp_drop;
  wire pre_end = (pre_valid && pre_ready && pre_eof) || pre_drop || pre_abort;

  // Frames granted, ended and done per context (differences only; 16 bits wrap together).
  logic [15:0] exp_grants_q, exp_ends_q, exp_dones_q;
  logic [15:0] pre_grants_q, pre_ends_q, pre_dones_q;
  // mPacket stream state.
  logic        mp_open_q;
  logic        mp_open_pmac_q;
  logic        mp_open_vr_q;
  logic [ 7:0] hold_cnt_q;  // consecutive cycles of hold_req with preemption active

  wire  [15:0] exp_ends_now = exp_ends_q + 16'(exp_end);
  wire  [15:0] pre_ends_now = pre_ends_q + 16'(pre_end);
  wire  [15:0] exp_dones_now = exp_dones_q + 16'(exp_done);
  wire  [15:0] pre_dones_now = pre_dones_q + 16'(pre_done);
  wire         cur_pmac = mp_sop ? mp_pmac : mp_open_pmac_q;
  wire         cur_vr = mp_sop ? smd_vr : mp_open_vr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_grants_q <= '0;
      exp_ends_q   <= '0;
      exp_dones_q  <= '0;
      pre_grants_q <= '0;
      pre_ends_q   <= '0;
      pre_dones_q  <= '0;
      mp_open_q    <= 1'b0;
      mp_open_pmac_q <= 1'b0;
      mp_open_vr_q <= 1'b0;
      hold_cnt_q   <= '0;
    end else begin
      exp_grants_q <= exp_grants_q + 16'(exp_grant);
      pre_grants_q <= pre_grants_q + 16'(pre_grant);
      exp_ends_q   <= exp_ret ? exp_dones_now : exp_ends_now;
      pre_ends_q   <= pre_ret ? pre_dones_now : pre_ends_now;
      exp_dones_q  <= exp_dones_now;
      pre_dones_q  <= pre_dones_now;
      if (mp_xfer) begin
        mp_open_q <= !mp_eop;
        if (mp_sop) begin
          mp_open_pmac_q <= mp_pmac;
          mp_open_vr_q   <= smd_vr;
        end
      end
      hold_cnt_q <= (hold_req && preempt_active) ? ((hold_cnt_q != 8'hff) ? hold_cnt_q + 8'd1 :
                                                     hold_cnt_q) : 8'd0;
    end
  end

  // Pace counts per context: the largest excess of words taken over txfr_ready cycles, over
  // the runs that end in the cycle before and start after the context's last drop or return
  // (or, for pre, link-failure abort);
  // the _now values include this cycle: max(0, count + taken - txfr_ready).
  logic [ 7:0] exp_pace_q;
  logic [ 7:0] pre_pace_q;
  wire  [ 8:0] exp_pace_sum = 9'(exp_pace_q) + 9'(exp_valid && exp_ready);
  wire  [ 8:0] pre_pace_sum = 9'(pre_pace_q) + 9'(pre_valid && pre_ready);
  wire  [ 8:0] exp_pace_now = exp_pace_sum - 9'(mp_ready && (exp_pace_sum != 9'd0));
  wire  [ 8:0] pre_pace_now = pre_pace_sum - 9'(mp_ready && (pre_pace_sum != 9'd0));

  // For the failure message only: the run of the largest excess (it starts after the last
  // cycle whose count was zero), its first cycle's time and its words and txfr_ready cycles.
  time         exp_run_t0_q;
  time         pre_run_t0_q;
  logic [15:0] exp_run_words_q;
  logic [15:0] exp_run_ready_q;
  logic [15:0] pre_run_words_q;
  logic [15:0] pre_run_ready_q;
  wire  [15:0] exp_run_words = exp_run_words_q + 16'(exp_valid && exp_ready);
  wire  [15:0] exp_run_ready = exp_run_ready_q + 16'(mp_ready);
  wire  [15:0] pre_run_words = pre_run_words_q + 16'(pre_valid && pre_ready);
  wire  [15:0] pre_run_ready = pre_run_ready_q + 16'(mp_ready);

  // Next counts: zero after a drop, return or abort of the context, else the count of this cycle,
  // held at 255 so that an excess does not wrap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_pace_q <= '0;
      pre_pace_q <= '0;
    end else begin
      if (exp_drop || exp_ret) exp_pace_q <= '0;
      else exp_pace_q <= exp_pace_now[8] ? 8'hff : exp_pace_now[7:0];
      if (pre_drop || pre_ret || pre_abort) pre_pace_q <= '0;
      else pre_pace_q <= pre_pace_now[8] ? 8'hff : pre_pace_now[7:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || exp_drop || exp_ret || (exp_pace_now == 9'd0)) begin
      exp_run_words_q <= '0;
      exp_run_ready_q <= '0;
      exp_run_t0_q    <= $time;
    end else begin
      exp_run_words_q <= exp_run_words;
      exp_run_ready_q <= exp_run_ready;
    end
    if (!rst_n || pre_drop || pre_ret || pre_abort || (pre_pace_now == 9'd0)) begin
      pre_run_words_q <= '0;
      pre_run_ready_q <= '0;
      pre_run_t0_q    <= $time;
    end else begin
      pre_run_words_q <= pre_run_words;
      pre_run_ready_q <= pre_run_ready;
    end
  end

  a_verify_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) verify_rx |=> !verify_rx)
  else $error("vg_if_mmctl_sva (rxmac -> txmm): rxm_verify_rx high on consecutive cycles");

  a_respond_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) respond_rx |=> !respond_rx)
  else $error("vg_if_mmctl_sva (rxmac -> txmm): rxm_respond_rx high on consecutive cycles");

  a_verify_respond_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(verify_rx && respond_rx))
  else $error("vg_if_mmctl_sva (rxmac -> txmm): rxm_verify_rx and rxm_respond_rx together");

  a_exp_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) exp_done |->
    16'(exp_ends_now - exp_dones_now) < 16'h8000)
  else $error("vg_if_mmctl_sva (txmm): txmm_exp_done without an express frame ended");

  a_pre_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) pre_done |->
    16'(pre_ends_now - pre_dones_now) < 16'h8000)
  else $error("vg_if_mmctl_sva (txmm): txmm_pre_done without a preemptable frame ended");

  a_pre_abort_done :
  assert property (@(posedge clk) disable iff (!rst_n) pre_abort |-> pre_done)
  else $error("vg_if_mmctl_sva (txmm): txmm_pre_abort without txmm_pre_done in its cycle");

  a_exp_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) exp_done |->
    16'(exp_grants_q - exp_dones_now) < 16'h8000)
  else $error("vg_if_mmctl_sva (txmm): more txmm_exp_done pulses than express grants");

  a_pre_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pre_done |->
    16'(pre_grants_q - pre_dones_now) < 16'h8000)
  else $error("vg_if_mmctl_sva (txmm): more txmm_pre_done pulses than preemptable grants");

  a_exp_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    16'(exp_ends_now - exp_dones_now) <= 16'(MAX_PENDING) ||
    16'(exp_ends_now - exp_dones_now) >= 16'h8000)
  else
    $error(
        "vg_if_mmctl_sva (txmm): %0d express frames ended without txmm_exp_done",
        16'(exp_ends_now - exp_dones_now)
    );

  a_pre_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    16'(pre_ends_now - pre_dones_now) <= 16'(MAX_PENDING) ||
    16'(pre_ends_now - pre_dones_now) >= 16'h8000)
  else
    $error(
        "vg_if_mmctl_sva (txmm): %0d preemptable frames ended without txmm_pre_done",
        16'(pre_ends_now - pre_dones_now)
    );

  a_no_cut_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) mp_xfer && mp_eop && cur_pmac && !cur_vr &&
    !mp_final |-> preempt_active)
  else
    $error(
        "vg_if_mmctl_sva (txmm -> txfr): preemptable frame cut while txmm_preempt_active is low"
    );

  a_hold_no_pmac :
  assert property (@(posedge clk) disable iff (!rst_n) hold_active |->
    !(mp_open_q && mp_open_pmac_q && !mp_open_vr_q) && !(mp_xfer && mp_sop && mp_pmac && !smd_vr))
  else
    $error(
        "vg_if_mmctl_sva (txmm -> txfr): preemptable mPacket on the stream while txmm_hold_active"
    );

  a_hold_req_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) mp_xfer && mp_sop && mp_pmac && !mp_cont &&
    !smd_vr |-> hold_cnt_q < 8'(HOLD_LAG))
  else
    $error(
        "vg_if_mmctl_sva (tsel -> txmm): preemptable frame started %0d cycles into tsel_hold_req",
        hold_cnt_q
    );

  a_exp_pace :
  assert property (@(posedge clk) disable iff (!rst_n) exp_pace_now <= 9'(PACE_AHEAD))
  else
    $error(
        "vg_if_mmctl_sva (txmm): exp words %0d ahead of txfr_ready (%0d taken, %0d ready from %0t)",
        exp_pace_now,
        exp_run_words,
        exp_run_ready,
        exp_run_t0_q
    );

  a_pre_pace :
  assert property (@(posedge clk) disable iff (!rst_n) pre_pace_now <= 9'(PACE_AHEAD))
  else
    $error(
        "vg_if_mmctl_sva (txmm): pre words %0d ahead of txfr_ready (%0d taken, %0d ready from %0t)",
        pre_pace_now,
        pre_run_words,
        pre_run_ready,
        pre_run_t0_q
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hold_req, preempt_active, hold_active, verify_rx, respond_rx, exp_done, pre_done, pre_abort}
  ))
  else $error("vg_if_mmctl_sva: unknown merge control level or pulse");

endmodule
