// vg_tsel_gcl_cyc: cycle timer of the gate control list.
//
// Function: registers the PTP time bus; holds the current cycle start, the next cycle start
// (and whether it switches to the new list) and the start after it; computes every cycle the
// saturated differences of the registered time to them (compare stage) and raises at_b when
// the time reaches the next start. Next starts follow the standard's rule (next = CCT when a
// change is pending and CCT <= S + OCT + OCTE, else S + OCT), computed in three steps (CTA,
// vg_gcl_next); the start after ConfigChangeTime is precomputed, so a cycle that the change
// cuts to any length (down to 1 ns) has both following starts in place.
// Starts the schedule at ConfigChangeTime, restarts it from the operational base time on gate
// enable or a time step (vg_gcl_resolve), and stops it when the gate is disabled.
// Latency: time bus to time_q one edge; time_q to the compare registers one edge; at_b,
// e_use, e_new and tb_use are combinational from those registers; nlen_q one edge more.
// Outputs to list execute: at_b (one cycle), e_use (elapsed ns in the current cycle), e_new
// (with at_b, the elapsed time in the new cycle), tb_use (ns to the next start), running,
// nxt_cfg, flush_next / flush_all (one cycle), nlen_q with nlen_ok_q (the next cycle's length
// when the start after it is the switch).
module vg_tsel_gcl_cyc (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // PTP time bus
  input  wire [47:0] tsu_time_sec,
  input  wire [29:0] tsu_time_ns,
  input  wire        tsu_time_step,
  // Control and list state (vg_tsel_gcl_cfg)
  input  wire        gate_en,
  input  wire        oper_valid,
  input  wire        pending,
  input  wire        cct_valid,
  input  wire [47:0] cct_sec,
  input  wire [29:0] cct_ns,
  input  wire [47:0] oper_base_sec,
  input  wire [29:0] oper_base_ns,
  input  wire [29:0] oper_cycle,
  input  wire [29:0] oper_ext,
  input  wire [29:0] pend_cycle,
  input  wire [29:0] pend_ext,
  // Registered time and step, to the list-config state machine
  output reg  [47:0] time_sec_q,
  output reg  [29:0] time_ns_q,
  output reg         time_step_q,
  // Cycle state to list execute
  output wire        at_b,
  output wire        sw_cfg,
  output wire [30:0] e_use,
  output wire [30:0] e_new,
  output wire [30:0] tb_use,
  output wire        tb_ok,
  output reg         running,
  output reg         nxt_cfg,
  output reg         flush_next,
  output reg         flush_all,
  // Length of the next cycle when the start after it is the switch (truncated or extended)
  output reg  [30:0] nlen_q,
  output reg         nlen_ok_q
);
  `include "vg_tsel_impl.vh"
  `include "vg_gcl_time.vh"

  localparam [30:0] DT_MAX = {VG_TSEL_DT_W{1'b1}};
  // CTA job steps.
  localparam [1:0] J_IDLE = 2'd0;
  localparam [1:0] J_ADD = 2'd1;  // sA = B + OCT
  localparam [1:0] J_EXT = 2'd2;  // lim = sA + OCTE
  localparam [1:0] J_SEL = 2'd3;  // next = CCT or sA



  // ---------------------------------------------------------------------------------------
  // Time register and compare stage
  // ---------------------------------------------------------------------------------------
  reg [47:0] s_cur_sec_q;
  reg [29:0] s_cur_ns_q;
  reg [47:0] s_nxt_sec_q;
  reg [29:0] s_nxt_ns_q;
  reg [47:0] s_nxt2_sec_q;
  reg [29:0] s_nxt2_ns_q;
  reg        nxt_valid_q;
  reg        nxt2_valid_q;
  reg        nxt2_cfg_q;
  reg [30:0] e_cur_q;
  reg [30:0] e_nxt_q;
  reg [30:0] to_nxt_q;
  reg [30:0] to_nxt2_q;
  reg [30:0] e_nxt2_q;
  reg        sw_q;  // a boundary was taken in the previous cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_sec_q  <= 48'd0;
      time_ns_q   <= 30'd0;
      time_step_q <= 1'b0;
    end else begin
      time_sec_q  <= tsu_time_sec;
      time_ns_q   <= tsu_time_ns;
      time_step_q <= tsu_time_step;
    end
  end

  wire [30:0] e_cur_w = tdiff(time_sec_q, time_ns_q, s_cur_sec_q, s_cur_ns_q);
  wire [30:0] e_nxt_w = tdiff(time_sec_q, time_ns_q, s_nxt_sec_q, s_nxt_ns_q);
  wire [30:0] to_nxt_w = tdiff(s_nxt_sec_q, s_nxt_ns_q, time_sec_q, time_ns_q);
  wire [30:0] to_nxt2_w = tdiff(s_nxt2_sec_q, s_nxt2_ns_q, time_sec_q, time_ns_q);
  wire [30:0] e_nxt2_w = tdiff(time_sec_q, time_ns_q, s_nxt2_sec_q, s_nxt2_ns_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_cur_q   <= 31'd0;
      e_nxt_q   <= 31'd0;
      to_nxt_q  <= DT_MAX;
      to_nxt2_q <= DT_MAX;
      e_nxt2_q  <= 31'd0;
    end else begin
      e_cur_q   <= e_cur_w;
      e_nxt_q   <= e_nxt_w;
      to_nxt_q  <= to_nxt_w;
      to_nxt2_q <= to_nxt2_w;
      e_nxt2_q  <= e_nxt2_w;
    end
  end

  // In the cycle after a boundary the registers against the old starts are one edge behind:
  // the elapsed time is then against the old next start (the new current one) and the time to
  // the next start is against the old start after it; so is the elapsed time since the next
  // start, for a second boundary in that cycle (a cycle cut to less than a core cycle).
  assign e_use  = sw_q ? e_nxt_q : e_cur_q;
  assign e_new  = sw_q ? e_nxt2_q : e_nxt_q;
  assign tb_use = sw_q ? to_nxt2_q : to_nxt_q;
  assign tb_ok  = nxt_valid_q;
  assign at_b   = gate_en && nxt_valid_q && (tb_use == 31'd0);
  assign sw_cfg = at_b && nxt_cfg;

  // ---------------------------------------------------------------------------------------
  // Start, restart and stop
  // ---------------------------------------------------------------------------------------
  reg gate_en_q;
  reg cct_valid_q;
  reg rs_wait_q;  // restart resolution running
  wire rs_busy;
  wire rs_done;
  wire [47:0] rs_sec;
  wire [29:0] rs_ns;
  wire rs_past;
  wire cct_rise = cct_valid && !cct_valid_q;
  wire stop = !gate_en && (running || nxt_valid_q || rs_wait_q);
  wire start_cct = gate_en && cct_rise && !running;
  wire        restart = gate_en && !pending && oper_valid &&
      (!gate_en_q || (time_step_q && (running || rs_wait_q || nxt_valid_q)));
  wire step_pend = gate_en && pending && time_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q   <= 1'b0;
      cct_valid_q <= 1'b0;
    end else begin
      gate_en_q   <= gate_en;
      cct_valid_q <= cct_valid;
    end
  end

  vg_gcl_resolve #(
    .LEAD_NS({2'b00, VG_TSEL_LEAD_NS})
  ) u_restart (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (restart),
    .now_sec (time_sec_q),
    .now_ns  (time_ns_q),
    .base_sec(oper_base_sec),
    .base_ns (oper_base_ns),
    .cycle   (oper_cycle),
    .busy    (rs_busy),
    .done    (rs_done),
    .res_sec (rs_sec),
    .res_ns  (rs_ns),
    .past    (rs_past)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_wait_q <= 1'b0;
    end else if (restart) begin
      rs_wait_q <= 1'b1;
    end else if (rs_done || stop || start_cct) begin
      rs_wait_q <= 1'b0;
    end
  end

  wire rs_take = rs_wait_q && rs_done && gate_en && !start_cct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (stop || restart || step_pend || start_cct) begin
      running <= 1'b0;
    end else if (at_b) begin
      running <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_q <= 1'b0;
    end else begin
      sw_q <= at_b;
    end
  end

  // ---------------------------------------------------------------------------------------
  // CTA jobs: next start from the current one (J_NXT) and the start after the next (J_NXT2)
  // ---------------------------------------------------------------------------------------
  reg  [ 1:0] j_st_q;
  reg         j_nxt_q;  // the job in progress computes s_nxt (else s_nxt2)
  reg         req_nxt_q;
  reg         req_nxt2_q;

  // Job inputs: base start and the list that governs the cycle starting there.
  wire        pick_nxt = req_nxt_q;
  wire [47:0] jb_sec = pick_nxt ? s_cur_sec_q : s_nxt_sec_q;
  wire [29:0] jb_ns = pick_nxt ? s_cur_ns_q : s_nxt_ns_q;
  wire        jb_new = !pick_nxt && nxt_cfg;  // the cycle at the base is the new list's
  wire [29:0] jb_oct = jb_new ? pend_cycle : oper_cycle;
  wire [29:0] jb_octe = jb_new ? pend_ext : oper_ext;
  // No job starts in a boundary cycle: its base would be the register that the boundary moves.
  wire        j_go = (j_st_q == J_IDLE) && !at_b && (req_nxt_q || (req_nxt2_q && nxt_valid_q));
  wire        j_use_cct;
  wire [47:0] j_res_sec;
  wire [29:0] j_res_ns;

  // sA = B + OCT at j_go, lim = sA + OCTE in J_ADD, the choice of CCT from J_EXT on.
  vg_gcl_next u_next (
    .clk      (clk),
    .ld       (j_go),
    .step     (j_st_q == J_ADD),
    .base_sec (jb_sec),
    .base_ns  (jb_ns),
    .oct      (jb_oct),
    .octe     (jb_octe),
    .pend_ok  (!jb_new),
    .cct_valid(cct_valid),
    .cct_sec  (cct_sec),
    .cct_ns   (cct_ns),
    .use_cct  (j_use_cct),
    .res_sec  (j_res_sec),
    .res_ns   (j_res_ns)
  );
  // A boundary during a job moves its base: the job is dropped and asked for again.
  wire j_abort = at_b && (j_st_q != J_IDLE);
  wire j_end = (j_st_q == J_SEL) && !at_b;
  wire        j_changes = !nxt_valid_q || (j_res_sec != s_nxt_sec_q) || (j_res_ns != s_nxt_ns_q) ||
      (j_use_cct != nxt_cfg);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_st_q <= J_IDLE;
    end else if (j_abort || stop || restart || step_pend || start_cct) begin
      j_st_q <= J_IDLE;
    end else begin
      case (j_st_q)
        J_IDLE:  j_st_q <= j_go ? J_ADD : J_IDLE;
        J_ADD:   j_st_q <= J_EXT;
        J_EXT:   j_st_q <= J_SEL;
        default: j_st_q <= J_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (j_go) begin
      j_nxt_q <= pick_nxt;
    end
  end

  wire set_nxt = start_cct || rs_take || (j_end && j_nxt_q && j_changes);
  wire set_nxt2 = j_end && !j_nxt_q;

  // The start after next is stale from a change becoming known while running until a J_NXT2
  // ends (its select sees the change); a boundary then cannot move it up (nxt2_use).
  reg  n2_stale_q;
  wire nxt2_use = nxt2_valid_q && !n2_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n2_stale_q <= 1'b0;
    end else if (stop || restart || step_pend || start_cct) begin
      n2_stale_q <= 1'b0;
    end else if (set_nxt2) begin
      n2_stale_q <= 1'b0;
    end else if (cct_rise && running) begin
      n2_stale_q <= 1'b1;
    end
  end

  // The start after ConfigChangeTime, CCT + the new list's cycle time: the new list's first
  // cycle is never cut (no other change is pending in it). At the boundary that moves the
  // switch into s_nxt (pre_cn), s_nxt2 takes it at once, so a cycle cut short by the change
  // (down to 1 ns, shorter than a job) has its next start and the one after it in place. The
  // add runs while the change is pending, from registers that hold meanwhile.
  reg  [47:0] s_cn_sec_q;
  reg  [29:0] s_cn_ns_q;
  wire [77:0] s_cn_w = nadd(cct_sec, cct_ns, pend_cycle);
  wire        pre_cn = at_b && nxt2_use && nxt2_cfg_q;

  always @(posedge clk) begin
    if (cct_valid) begin
      s_cn_sec_q <= s_cn_w[77:30];
      s_cn_ns_q  <= s_cn_w[29:0];
    end
  end

  // Requests: J_NXT when a change becomes known while running, again after an abort, and at a
  // boundary that finds no usable start after next (the new next start is then computed from
  // the new current one); J_NXT2 after every boundary but pre_cn and after J_NXT.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_nxt_q  <= 1'b0;
      req_nxt2_q <= 1'b0;
    end else if (stop || restart || step_pend) begin
      req_nxt_q  <= 1'b0;
      req_nxt2_q <= 1'b0;
    end else begin
      if (cct_rise && running || j_abort && j_nxt_q || at_b && !nxt2_use) begin
        req_nxt_q <= 1'b1;
      end else if (j_go && pick_nxt) begin
        req_nxt_q <= 1'b0;
      end
      if ((at_b && !pre_cn) || start_cct || rs_take || j_end && j_nxt_q) begin
        req_nxt2_q <= 1'b1;
      end else if (j_go && !pick_nxt) begin
        req_nxt2_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Start registers
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (at_b) begin
      s_cur_sec_q <= s_nxt_sec_q;
      s_cur_ns_q  <= s_nxt_ns_q;
    end
  end

  always @(posedge clk) begin
    if (start_cct) begin
      s_nxt_sec_q <= cct_sec;
      s_nxt_ns_q  <= cct_ns;
    end else if (rs_take) begin
      s_nxt_sec_q <= rs_sec;
      s_nxt_ns_q  <= rs_ns;
    end else if (j_end && j_nxt_q) begin
      s_nxt_sec_q <= j_res_sec;
      s_nxt_ns_q  <= j_res_ns;
    end else if (at_b) begin
      s_nxt_sec_q <= s_nxt2_sec_q;
      s_nxt_ns_q  <= s_nxt2_ns_q;
    end
  end

  always @(posedge clk) begin
    if (pre_cn) begin
      s_nxt2_sec_q <= s_cn_sec_q;
      s_nxt2_ns_q  <= s_cn_ns_q;
      nxt2_cfg_q   <= 1'b0;
    end else if (set_nxt2) begin
      s_nxt2_sec_q <= j_res_sec;
      s_nxt2_ns_q  <= j_res_ns;
      nxt2_cfg_q   <= j_use_cct;
    end
  end

  // A start written outside a boundary is compared from the second cycle on (its compare
  // register is one edge behind); at a boundary the start after the next moves up, and the one
  // written by pre_cn is used from the next cycle on (sw_q selects to_nxt2_q, formed from it).
  reg nxt_arm_q;
  reg nxt2_arm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid_q <= 1'b0;
      nxt_arm_q   <= 1'b0;
      nxt_cfg     <= 1'b0;
    end else if (stop || restart || step_pend) begin
      nxt_valid_q <= 1'b0;
      nxt_arm_q   <= 1'b0;
      nxt_cfg     <= 1'b0;
    end else if (set_nxt) begin
      nxt_valid_q <= 1'b0;
      nxt_arm_q   <= 1'b1;
      nxt_cfg     <= start_cct || (!rs_take && j_use_cct);
    end else if (at_b) begin
      nxt_valid_q <= nxt2_use;
      nxt_arm_q   <= 1'b0;
      nxt_cfg     <= nxt2_cfg_q;
    end else if (nxt_arm_q) begin
      nxt_valid_q <= 1'b1;
      nxt_arm_q   <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt2_valid_q <= 1'b0;
      nxt2_arm_q   <= 1'b0;
    end else if (stop || restart || step_pend) begin
      nxt2_valid_q <= 1'b0;
      nxt2_arm_q   <= 1'b0;
    end else if (pre_cn) begin
      nxt2_valid_q <= 1'b1;
      nxt2_arm_q   <= 1'b0;
    end else if (set_nxt || at_b) begin
      nxt2_valid_q <= 1'b0;
      nxt2_arm_q   <= 1'b0;
    end else if (set_nxt2) begin
      nxt2_arm_q <= 1'b1;
    end else if (nxt2_arm_q) begin
      nxt2_valid_q <= 1'b1;
      nxt2_arm_q   <= 1'b0;
    end
  end

  // Flushes: the next cycle's prefetched entries go when its start or list changes; all go on
  // a start, restart or stop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_next <= 1'b0;
      flush_all  <= 1'b0;
    end else begin
      flush_next <= j_end && j_nxt_q && j_changes && (j_use_cct != nxt_cfg);
      flush_all  <= stop || restart || step_pend || start_cct;
    end
  end

  // Next cycle's length, s_nxt2 - s_nxt, when s_nxt2 is the switch: the difference of the two
  // registered times to them (the same time sample, neither saturated: to_nxt_q is 0 only at a
  // boundary, to_nxt2_q is checked), registered. nlen_ok_q: valid in its cycle, since no start
  // register changed in the two cycles before it (the compare stage is one edge behind).
  wire [31:0] nlen_w = {1'b0, to_nxt2_q} - {1'b0, to_nxt_q};
  wire        chg = at_b || set_nxt || set_nxt2 || stop || restart || step_pend || start_cct;
  reg         chg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_q     <= 1'b0;
      nlen_q    <= DT_MAX;
      nlen_ok_q <= 1'b0;
    end else begin
      chg_q     <= chg;
      nlen_q    <= nlen_w[30:0];
      nlen_ok_q <= !chg && !chg_q && gate_en && nxt_valid_q && nxt2_use && nxt2_cfg_q &&
          (to_nxt2_q != DT_MAX);
    end
  end

  wire unused_w = &{1'b0, rs_busy, rs_past, nlen_w[31]};

endmodule
