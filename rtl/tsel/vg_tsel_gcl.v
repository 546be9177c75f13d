// vg_tsel_gcl: the ungated part of the transmission selector: gate control list banks, list
// config, cycle timer, list execute, the list event counters and the wake term.
//
// Function: runs on the free-running core clock, so the schedule advances while the gated
// part (selection, shapers, guard band, context FIFOs, register window) is stopped. Levels from
// the gated part (configuration registers, the list access request) are used as they are;
// its one-cycle strobes (ConfigChange, counter clears) and the list access request are ANDed
// with run (pwr_run_tsel: the gated clock has an edge at the end of this cycle), so a strobe
// left high by a stopped clock counts once. The list event counters (GCL_CFG_CHANGE_ERR,
// GCL_LATE) count here, since their events come while the gated part may be stopped; the
// register window reads them as levels. run_gap_q: the previous cycle had no gated edge (the
// guard band restarts its settle time on it). tsel_tx_wake (combinational from registers): a
// class could start a frame (queue non-empty, gate open, not paused, transmit enabled), or the
// gate state of a class with a queued frame or a non-zero shaper credit changed; both off
// while pwr_q_stop_tx.
// Latency: as the list modules (doc/uarch/tsel.rst); counters one edge after their event.
// Handshakes: sw_req held until sw_done (one cycle); every other signal is a level or a strobe.
module vg_tsel_gcl #(
  parameter integer NUM_CLASSES = 8,
  parameter integer GCL_ENTRIES = 256
) (
  // Free-running core clock, datapath reset and register reset (the bank roles of the list)
  input  wire                           clk,
  input  wire                           rst_n,
  input  wire                           reg_rst_n,
  // Power control (pwr): run level of the gated part, transmit stop of the quiesce
  input  wire                           run,
  input  wire                           pwr_q_stop_tx,
  // Wake inputs: queue state, pause, transmit enable
  input  wire [        NUM_CLASSES-1:0] txq_q_nonempty,
  input  wire [        NUM_CLASSES-1:0] rxm_pause,
  input  wire                           pwr_tx_en,
  // PTP time bus from tsu
  input  wire [                   47:0] tsu_time_sec,
  input  wire [                   29:0] tsu_time_ns,
  input  wire                           tsu_time_step,
  // Configuration from the register window (levels; cfg_change and the clears are strobes)
  input  wire                           gate_en,
  input  wire                           cfg_change,
  input  wire [        NUM_CLASSES-1:0] admin_gates,
  input  wire [                    8:0] admin_len,
  input  wire [                   47:0] admin_base_sec,
  input  wire [                   29:0] admin_base_ns,
  input  wire [                   29:0] admin_cycle,
  input  wire [                   29:0] admin_ext,
  input  wire [                   15:0] hold_adv,
  input  wire [                   15:0] rel_adv,
  input  wire                           clr_err,
  input  wire                           clr_late,
  // List access port of the register window
  input  wire                           sw_req,
  input  wire                           sw_we,
  input  wire                           sw_phys,
  input  wire [$clog2(GCL_ENTRIES)-1:0] sw_addr,
  input  wire [                  127:0] sw_wdata,
  output wire                           sw_done,
  output wire [                  127:0] sw_rdata,
  // Schedule state and operational values (status registers)
  output wire                           pending,
  output wire                           cct_valid,
  output wire                           running,
  output wire                           oper_valid,
  output wire                           oper_bank,
  output wire [                    7:0] cur_index,
  output wire [                    8:0] oper_len,
  output wire [                    8:0] oper_lenx,
  output wire [                   47:0] oper_base_sec,
  output wire [                   29:0] oper_base_ns,
  output wire [                   29:0] oper_cycle,
  output wire [                   29:0] oper_ext,
  output wire [                   47:0] cct_sec,
  output wire [                   29:0] cct_ns,
  output reg  [                   31:0] cnt_err_q,
  output reg  [                   31:0] cnt_late_q,
  // Gate states, hold request, interrupt events ([0] switched, [1] ConfigChangeError)
  output wire [        NUM_CLASSES-1:0] gates_now,
  output wire                           hold_req,
  output wire [                    1:0] irq_ev,
  // Cycle state and look-ahead for the guard band
  output wire [                   30:0] e_use,
  output wire [                   30:0] tb_use,
  output wire                           tb_ok,
  output wire                           cur_v,
  output wire [        NUM_CLASSES-1:0] cur_gates,
  output wire [                   29:0] cur_end,
  output wire                           cur_last,
  output wire                           cur_tag,
  output wire [                    3:0] la_v,
  output wire [      4*NUM_CLASSES-1:0] la_gates,
  output wire [               4*30-1:0] la_end,
  output wire [                    3:0] la_last,
  output wire [                    3:0] la_tag,
  output wire [                    7:0] la_op,
  // Gate close summary of the operational list, per class (vg_tsel_gcl_cfg)
  output wire [        NUM_CLASSES-1:0] open_all,
  output wire [     NUM_CLASSES*30-1:0] last_close,
  output wire [     NUM_CLASSES*30-1:0] first_close,
  output wire                           no_hold,
  output wire [                   29:0] last_hold,
  output wire [                   29:0] first_hold,
  // Power: classes with a non-zero shaper credit (gated part, a level), the wake term (to pwr)
  // and the gap flag (to the guard band)
  input  wire [        NUM_CLASSES-1:0] cbs_credit_nz,
  output wire                           tsel_tx_wake,
  output reg                            run_gap_q
);

  localparam integer NC = NUM_CLASSES;
  localparam integer AW = $clog2(GCL_ENTRIES);

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_gcl_num_classes u_param_error ();
    end
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (1 << AW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_tsel_gcl_gcl_entries u_param_error ();
    end
  endgenerate

  // Strobes and the list request from the gated part count only on a cycle with a gated edge.
  wire          cfg_change_r = cfg_change && run;
  wire          clr_err_r = clr_err && run;
  wire          clr_late_r = clr_late && run;
  wire          sw_req_r = sw_req && run;

  wire          gen_req;
  wire          gen_phys;
  wire [AW-2:0] gen_waddr;
  wire          gen_gnt;
  wire          pass_req;
  wire          pass_we;
  wire          pass_phys;
  wire [AW-1:0] pass_addr;
  wire [ 127:0] pass_wdata;
  wire          pass_gnt;
  wire [ 255:0] rdata0;
  wire [ 255:0] rdata1;
  wire [  47:0] time_sec_q;
  wire [  29:0] time_ns_q;
  wire          time_step_q;
  wire          at_b;
  wire [  30:0] e_new;
  wire          sw_cfg;
  wire          nxt_cfg;
  wire          flush_next;
  wire          flush_all;
  wire [  30:0] nlen;
  wire          nlen_ok;
  wire [   8:0] pend_lenx;
  wire [  29:0] pend_cycle;
  wire [  29:0] pend_ext;
  wire          ev_cfg_err;
  wire          ev_cfg_done;
  wire          ev_late;

  vg_tsel_gcl_mem #(
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_mem (
    .clk       (clk),
    .rst_n     (rst_n),
    .gen_req   (gen_req),
    .gen_phys  (gen_phys),
    .gen_waddr (gen_waddr),
    .gen_gnt   (gen_gnt),
    .sw_req    (sw_req_r),
    .sw_we     (sw_we),
    .sw_phys   (sw_phys),
    .sw_addr   (sw_addr),
    .sw_wdata  (sw_wdata),
    .sw_done   (sw_done),
    .sw_rdata  (sw_rdata),
    .pass_req  (pass_req),
    .pass_we   (pass_we),
    .pass_phys (pass_phys),
    .pass_addr (pass_addr),
    .pass_wdata(pass_wdata),
    .pass_gnt  (pass_gnt),
    .rdata0    (rdata0),
    .rdata1    (rdata1)
  );

  vg_tsel_gcl_cfg #(
    .NUM_CLASSES(NUM_CLASSES),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_cfg (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_rst_n       (reg_rst_n),
    .gate_en         (gate_en),
    .cfg_change      (cfg_change_r),
    .time_step       (time_step_q),
    .running         (running),
    .sw_cfg          (sw_cfg),
    .admin_len       (admin_len),
    .admin_base_sec  (admin_base_sec),
    .admin_base_ns   (admin_base_ns),
    .admin_cycle     (admin_cycle),
    .admin_ext       (admin_ext),
    .time_sec        (time_sec_q),
    .time_ns         (time_ns_q),
    .pass_req        (pass_req),
    .pass_we         (pass_we),
    .pass_phys       (pass_phys),
    .pass_addr       (pass_addr),
    .pass_wdata      (pass_wdata),
    .pass_gnt        (pass_gnt),
    .rdata0          (rdata0),
    .rdata1          (rdata1),
    .pending         (pending),
    .cct_valid       (cct_valid),
    .cct_sec         (cct_sec),
    .cct_ns          (cct_ns),
    .oper_bank       (oper_bank),
    .oper_valid      (oper_valid),
    .oper_len        (oper_len),
    .oper_lenx       (oper_lenx),
    .oper_base_sec   (oper_base_sec),
    .oper_base_ns    (oper_base_ns),
    .oper_cycle      (oper_cycle),
    .oper_ext        (oper_ext),
    .oper_open_all   (open_all),
    .oper_last_close (last_close),
    .oper_first_close(first_close),
    .oper_no_hold    (no_hold),
    .oper_last_hold  (last_hold),
    .oper_first_hold (first_hold),
    .pend_lenx       (pend_lenx),
    .pend_cycle      (pend_cycle),
    .pend_ext        (pend_ext),
    .ev_err          (ev_cfg_err),
    .ev_done         (ev_cfg_done)
  );

  vg_tsel_gcl_cyc u_cyc (
    .clk          (clk),
    .rst_n        (rst_n),
    .tsu_time_sec (tsu_time_sec),
    .tsu_time_ns  (tsu_time_ns),
    .tsu_time_step(tsu_time_step),
    .gate_en      (gate_en),
    .oper_valid   (oper_valid),
    .pending      (pending),
    .cct_valid    (cct_valid),
    .cct_sec      (cct_sec),
    .cct_ns       (cct_ns),
    .oper_base_sec(oper_base_sec),
    .oper_base_ns (oper_base_ns),
    .oper_cycle   (oper_cycle),
    .oper_ext     (oper_ext),
    .pend_cycle   (pend_cycle),
    .pend_ext     (pend_ext),
    .time_sec_q   (time_sec_q),
    .time_ns_q    (time_ns_q),
    .time_step_q  (time_step_q),
    .at_b         (at_b),
    .sw_cfg       (sw_cfg),
    .e_use        (e_use),
    .e_new        (e_new),
    .tb_use       (tb_use),
    .tb_ok        (tb_ok),
    .running      (running),
    .nxt_cfg      (nxt_cfg),
    .flush_next   (flush_next),
    .flush_all    (flush_all),
    .nlen_q       (nlen),
    .nlen_ok_q    (nlen_ok)
  );

  vg_tsel_gcl_exec #(
    .NUM_CLASSES(NC),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_exec (
    .clk        (clk),
    .rst_n      (rst_n),
    .gate_en    (gate_en),
    .running    (running),
    .at_b       (at_b),
    .e_use      (e_use),
    .e_new      (e_new),
    .tb_use     (tb_use),
    .tb_ok      (tb_ok),
    .nxt_cfg    (nxt_cfg),
    .flush_next (flush_next),
    .flush_all  (flush_all),
    .nlen       (nlen),
    .nlen_ok    (nlen_ok),
    .oper_bank  (oper_bank),
    .oper_lenx  (oper_lenx),
    .pend_lenx  (pend_lenx),
    .admin_gates(admin_gates),
    .hold_adv   (hold_adv),
    .rel_adv    (rel_adv),
    .gen_req    (gen_req),
    .gen_phys   (gen_phys),
    .gen_waddr  (gen_waddr),
    .gen_gnt    (gen_gnt),
    .rdata0     (rdata0),
    .rdata1     (rdata1),
    .gates_now  (gates_now),
    .hold_req   (hold_req),
    .cur_index  (cur_index),
    .ev_late    (ev_late),
    .cur_v      (cur_v),
    .cur_gates  (cur_gates),
    .cur_end    (cur_end),
    .cur_last   (cur_last),
    .cur_tag    (cur_tag),
    .la_v       (la_v),
    .la_gates   (la_gates),
    .la_end     (la_end),
    .la_last    (la_last),
    .la_tag     (la_tag),
    .la_op      (la_op)
  );

  assign irq_ev = {ev_cfg_err, ev_cfg_done};

  // ---------------------------------------------------------------------------------------
  // List event counters: saturating, cleared by a write of the register, reset with the
  // datapath.
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_err_q <= 32'd0;
    end else if (clr_err_r) begin
      cnt_err_q <= 32'd0;
    end else if (ev_cfg_err && (cnt_err_q != 32'hffff_ffff)) begin
      cnt_err_q <= cnt_err_q + 32'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_late_q <= 32'd0;
    end else if (clr_late_r) begin
      cnt_late_q <= 32'd0;
    end else if (ev_late && (cnt_late_q != 32'hffff_ffff)) begin
      cnt_late_q <= cnt_late_q + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Power: wake term and gap flag
  // ---------------------------------------------------------------------------------------
  // The wake term is combinational from registers (gate states, txq's queue flags, the pause
  // vector, pwr's levels), so it is high in every cycle in which the gated part could decide a
  // grant: pwr then keeps the gated clock running in the next cycle, and the grant register
  // sees the edge that ends its one-cycle pulse.
  reg  [NC-1:0] gates_prev_q;
  wire          could_start = |(txq_q_nonempty & ~rxm_pause & gates_now) && pwr_tx_en;
  // A gate change matters to a class with a queued frame (a shaped class starts accruing) and
  // to a class whose shaper's credit is not zero: that credit moves when the gate opens (a
  // negative one recovers, a positive one with nothing queued goes to zero), so the gated part
  // runs and the credit does not stay frozen at the value of the stop.
  wire          gate_chg = |((gates_now ^ gates_prev_q) & (txq_q_nonempty | cbs_credit_nz));

  assign tsel_tx_wake = !pwr_q_stop_tx && (could_start || gate_chg);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_prev_q <= {NC{1'b1}};
      run_gap_q    <= 1'b1;
    end else begin
      gates_prev_q <= gates_now;
      run_gap_q    <= !run;
    end
  end

endmodule
