// Cover properties of the corner cases of the requirements (test plan, "Corner-case cover
// points"), bound into vg_tsn_mac by dv/coverage/cov_bind.sv in every build of tb_vg_top.
// Each property is named c_<case>; make coverage reads its count from the coverage data files
// (Verilator writes one user point per property; get_coverage() is not used) and names the
// tests that hit it. The ports are design signals named by the unit pages (merge, selector,
// rate adapter, RX MAC merge stage, quiesce sequencer); the module only observes.
// - express frame ready while the rest of the preemptable mPacket on the line is under the
//   minimum fragment (64 octets), for each ADD_FRAG_SIZE 0..3;
// - the gate of the class of that mPacket closing, and the list switch at ConfigChangeTime,
//   while a preemptable mPacket is on the line;
// - the merge discarding the rest of a suspended preemptable frame ended by a link failure
//   while an express mPacket is on the line: from the link-abort event of the merge's
//   statistics record until txmm_pre_done, a word of that frame (its eof not yet taken) taken
//   from the preemptable read context in a cycle whose output word is express (top-level
//   wires only);
// - sequence ordered sets reaching the deletion stage of the rate adapter while its FIFO is at
//   the high mark (RX PMA clock faster), one of them deleted, and an idle word inserted next to
//   an ordered set (RX PMA clock slower);
// - a continuation fragment of an open reassembly ended by the link, with block lock lost or
//   with hi_ber;
// - the quiesce drain racing a received PAUSE/PFC, a frame in flight on TX and on RX, an RX
//   start-of-frame wake and a PWR_WAKE write.
module vg_cov_corner #(
  parameter int NC = 8
) (
  input logic          clk_core,
  input logic          clk_rx_pma,
  input logic          rst_core_n,
  input logic          rst_rx_pma_n,
  // merge (vg_txmm): preemptable mPacket on the line, its size state, express ready
  input logic          mm_in_pre,
  input logic          mm_in_mpkt,
  input logic          mm_cuttable,
  input logic          mm_preempt_active,
  input logic          mm_exp_rdy,
  input logic [  13:0] mm_rem,
  input logic [   1:0] mm_afs,
  input logic [   2:0] mm_pre_class,
  // merge (top-level wires): statistics record, preemptable read context, mPacket output
  input logic          mm_st_valid,
  input logic [  15:0] mm_st_flags,
  input logic          pre_valid,
  input logic          pre_ready,
  input logic          pre_sof,
  input logic          pre_eof,
  input logic          pre_drop,
  input logic          pre_ret,
  input logic          pre_done,
  input logic          mp_valid,
  input logic          mp_pmac,
  // selector: gate states and the list-switch event
  input logic [NC-1:0] gates_now,
  input logic          gcl_switched,
  // rate adapter, write side (clk_rx_pma): word in the deletion stage, deletion decisions
  input logic          ra_w1_valid,
  input logic [   1:0] ra_w1_seq,
  input logic          ra_w2_high,
  input logic          ra_del_seq,
  // rate adapter, read side (clk_core): inserted idle word and the FIFO head
  input logic          ra_insert,
  input logic [   7:0] ra_head_c,
  input logic [  63:0] ra_head_d,
  // RX MAC merge stage: open reassembly, end of a continuation mPacket with error
  input logic          asm_open,
  input logic          asm_c_end,
  input logic          asm_err_end,
  input logic          prx_block_lock,
  input logic          prx_hi_ber,
  // pause vector, RX MAC output frame marks
  input logic [NC-1:0] rxm_pause,
  input logic          rxm_valid,
  input logic          rxm_sof,
  input logic          rxm_eof,
  // quiesce sequencer state and wake sources
  input logic [   1:0] q_state,
  input logic          q_sof_wake,
  input logic          q_wake_wr
);
  timeunit 1ps; timeprecision 1fs;
  `include "vg_sideband.vh"
  // The specification's minimum fragment; the sequencer's DRAIN code (register map).
  localparam logic [13:0] MIN_FRAG_OCT = 14'd64;
  localparam logic [1:0] Q_RUN = 2'd0;
  localparam logic [1:0] Q_DRAIN = 2'd1;
  localparam logic [7:0] XG_SEQ = 8'h9c;

  // Previous gates and pause vector, RX frame in flight at the RX MAC output.
  logic [NC-1:0] gates_prev_q;
  logic [NC-1:0] pause_prev_q;
  logic [   1:0] q_state_prev_q;
  logic          rx_in_frame_q;
  // Preemptable context frame open (sof taken, eof not yet); link-failure discard in progress.
  logic          pre_in_frame_q;
  logic          link_disc_q;
  logic          pre_xfer;
  logic          link_abort;
  assign pre_xfer   = pre_valid && pre_ready;
  assign link_abort = mm_st_valid && mm_st_flags[VG_STM_LINK_ABORT];

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      gates_prev_q   <= '1;
      pause_prev_q   <= '0;
      q_state_prev_q <= Q_RUN;
      rx_in_frame_q  <= 1'b0;
      pre_in_frame_q <= 1'b0;
      link_disc_q    <= 1'b0;
    end else begin
      gates_prev_q   <= gates_now;
      pause_prev_q   <= rxm_pause;
      q_state_prev_q <= q_state;
      if (rxm_valid && rxm_eof) rx_in_frame_q <= 1'b0;
      else if (rxm_valid && rxm_sof) rx_in_frame_q <= 1'b1;
      if (pre_drop || pre_ret || (pre_xfer && pre_eof)) pre_in_frame_q <= 1'b0;
      else if (pre_xfer && pre_sof) pre_in_frame_q <= 1'b1;
      // The done pulse of the frame ends the discard (also in the event's cycle: the word sent
      // was its eof, nothing is left to discard).
      if (pre_done) link_disc_q <= 1'b0;
      else if (link_abort) link_disc_q <= 1'b1;
    end
  end

  // Express frame ready against a preemptable mPacket whose rest is under the minimum fragment.
  logic exp_rest_short;
  assign exp_rest_short = mm_in_pre && mm_cuttable && mm_preempt_active && mm_exp_rdy &&
      (mm_rem < MIN_FRAG_OCT);

  c_exp_rest_short_afs0 :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) exp_rest_short && mm_afs == 2'd0);
  c_exp_rest_short_afs1 :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) exp_rest_short && mm_afs == 2'd1);
  c_exp_rest_short_afs2 :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) exp_rest_short && mm_afs == 2'd2);
  c_exp_rest_short_afs3 :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) exp_rest_short && mm_afs == 2'd3);

  // Gate of the class on the line closing, list switch, while a preemptable mPacket is out.
  logic own_gate_close;
  assign own_gate_close = (int'(mm_pre_class) < NC) && gates_prev_q[mm_pre_class] &&
      !gates_now[mm_pre_class];

  c_gate_close_in_frag :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) mm_in_pre && own_gate_close);
  c_gcl_switch_in_frag :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) mm_in_pre && gcl_switched);

  // Rest of a preemptable frame ended by a link failure taken for the discard while an express
  // mPacket's word is on the merge output.
  c_link_disc_exp_on_line :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      link_disc_q && pre_in_frame_q && pre_xfer && mp_valid && !mp_pmac);

  // Ordered sets at the deletion stage while deletion is on; one deleted; insertion next to one.
  c_os_in_deletion :
  cover property (@(posedge clk_rx_pma) disable iff (!rst_rx_pma_n)
      ra_w1_valid && ra_w2_high && (|ra_w1_seq));
  c_os_deleted :
  cover property (@(posedge clk_rx_pma) disable iff (!rst_rx_pma_n) ra_del_seq);
  logic head_os;
  assign head_os = (ra_head_c[0] && ra_head_d[7:0] == XG_SEQ) ||
      (ra_head_c[4] && ra_head_d[39:32] == XG_SEQ);
  c_os_at_insertion :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) ra_insert && head_os);

  // A continuation fragment of an open reassembly ended by the link.
  c_lock_loss_in_frag :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      asm_open && asm_c_end && asm_err_end && !prx_block_lock);
  c_hi_ber_in_frag :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      asm_open && asm_c_end && asm_err_end && prx_block_lock && prx_hi_ber);

  // Quiesce races: in DRAIN, or at the request (RUN to DRAIN).
  logic q_drain;
  logic q_enter;
  assign q_drain = q_state == Q_DRAIN;
  assign q_enter = q_drain && q_state_prev_q == Q_RUN;

  c_q_drain_pause :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      q_drain && (|(rxm_pause & ~pause_prev_q)));
  c_q_req_tx_mid_frame :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) q_enter && mm_in_mpkt);
  c_q_req_rx_mid_frame :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) q_enter && rx_in_frame_q);
  c_q_drain_sof_wake :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) q_drain && q_sof_wake);
  c_q_drain_wake_wr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) q_drain && q_wake_wr);
endmodule
