// vg_tsel_gcl_cfg: list-config state machine of the gate control list.
//
// Function: a ConfigChange (cfg_change with GATE_ENABLE, not pending) sets ConfigPending,
// captures the administrative parameters and starts in parallel the end-offset pass over the
// administrative bank (end and start offset of every entry, effective length cut at the cycle
// time) and the resolution of ConfigChangeTime (vg_gcl_resolve). cct_valid when both are done.
// At the switch (sw_cfg from the cycle timer) the operational copies take the captured values,
// the banks swap roles and ConfigPending clears. GATE_ENABLE low cancels a pending change; a
// time step while pending resolves ConfigChangeTime again, also in the cycle of the switch,
// which it then does not take (the cycle timer stops the old list). The pass summarizes per class
// where the list closes the gate (open in every entry, end of the last and start of the first
// closed entry; no Set-And-Hold-MAC entry, start of the last and of the first one) for the guard
// band; the summary is swapped in with the other copies. Resets: the bank roles (oper_bank) on
// the register reset, as the banks and the administrative registers are kept over a soft
// reset; everything else on the datapath reset.
// Latency: pass four cycles per entry plus port waits; resolution up to 117 cycles.
// Events: ev_err (ConfigChangeError: base before the request while running, two cycles after
// the request), ev_done (switch), one cycle each. Handshakes: pass_req held until pass_gnt.
module vg_tsel_gcl_cfg #(
  parameter integer NUM_CLASSES = 8,
  parameter integer GCL_ENTRIES = 256
) (
  // Clock, datapath reset and register reset (bank roles)
  input  wire                           clk,
  input  wire                           rst_n,
  input  wire                           reg_rst_n,
  // Control
  input  wire                           gate_en,
  input  wire                           cfg_change,
  input  wire                           time_step,
  input  wire                           running,
  input  wire                           sw_cfg,
  // Administrative parameters
  input  wire [                    8:0] admin_len,
  input  wire [                   47:0] admin_base_sec,
  input  wire [                   29:0] admin_base_ns,
  input  wire [                   29:0] admin_cycle,
  input  wire [                   29:0] admin_ext,
  // Registered PTP time
  input  wire [                   47:0] time_sec,
  input  wire [                   29:0] time_ns,
  // End-offset pass port (vg_tsel_gcl_mem)
  output reg                            pass_req,
  output reg                            pass_we,
  output wire                           pass_phys,
  output wire [$clog2(GCL_ENTRIES)-1:0] pass_addr,
  output wire [                  127:0] pass_wdata,
  input  wire                           pass_gnt,
  input  wire [                  255:0] rdata0,
  input  wire [                  255:0] rdata1,
  // State
  output reg                            pending,
  output reg                            cct_valid,
  output wire [                   47:0] cct_sec,
  output wire [                   29:0] cct_ns,
  output reg                            oper_bank,
  output reg                            oper_valid,
  output reg  [                    8:0] oper_len,
  output reg  [                    8:0] oper_lenx,
  output reg  [                   47:0] oper_base_sec,
  output reg  [                   29:0] oper_base_ns,
  output reg  [                   29:0] oper_cycle,
  output reg  [                   29:0] oper_ext,
  // Gate close summary of the operational list, per class (guard band)
  output reg  [        NUM_CLASSES-1:0] oper_open_all,
  output reg  [     NUM_CLASSES*30-1:0] oper_last_close,
  output reg  [     NUM_CLASSES*30-1:0] oper_first_close,
  output reg                            oper_no_hold,
  output reg  [                   29:0] oper_last_hold,
  output reg  [                   29:0] oper_first_hold,
  // Captured administrative values for the cycle timer and the prefetch
  output reg  [                    8:0] pend_lenx,
  output reg  [                   29:0] pend_cycle,
  output reg  [                   29:0] pend_ext,
  // Events
  output reg                            ev_err,
  output reg                            ev_done
);
  `include "vg_tsel_impl.vh"

  localparam integer AW = $clog2(GCL_ENTRIES);
  localparam integer NC = NUM_CLASSES;
  // End-offset pass states.
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_RD = 3'd1;  // read request
  localparam [2:0] P_W1 = 3'd2;  // RAM
  localparam [2:0] P_W2 = 3'd3;  // output register: capture the entry
  localparam [2:0] P_WR = 3'd4;  // write back with the end offset
  localparam [2:0] P_DONE = 3'd5;
  localparam [30:0] END_SAT = 31'h3fff_ffff;

  generate
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (1 << AW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_tsel_gcl_cfg_gcl_entries u_param_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_gcl_cfg_num_classes u_param_error ();
    end
  endgenerate

  wire        accept = cfg_change && !pending;
  wire        cancel = !gate_en && pending;
  // A time step in the cycle of the switch boundary wins: the change stays pending and is
  // resolved again, as the cycle timer stops the old list for a step while pending (step_pend
  // there has priority over the boundary); a switch taken here would leave neither side to
  // start the schedule again.
  wire        sw_take = sw_cfg && !time_step;

  reg  [ 8:0] pend_len;
  reg  [47:0] pend_base_sec;
  reg  [29:0] pend_base_ns;

  always @(posedge clk) begin
    if (accept) begin
      pend_len      <= admin_len;
      pend_base_sec <= admin_base_sec;
      pend_base_ns  <= admin_base_ns;
      pend_cycle    <= admin_cycle;
      pend_ext      <= admin_ext;
    end
  end

  // ---------------------------------------------------------------------------------------
  // End-offset pass
  // ---------------------------------------------------------------------------------------
  reg  [  2:0] p_st_q;
  reg  [  8:0] p_idx_q;
  reg  [ 29:0] p_end_q;  // end offset of the last entry written
  reg  [127:0] p_ent_q;
  // The pass reads one entry at a time: the half of its index (bank words are {odd, even}).
  wire [255:0] adm_word = oper_bank ? rdata0 : rdata1;
  wire [127:0] adm_rdata = p_idx_q[0] ? adm_word[128+:128] : adm_word[0+:128];
  wire [ 30:0] p_sum = {1'b0, p_end_q} + {1'b0, adm_rdata[VG_TSEL_ENT_IVL_LSB+:30]};
  wire [ 29:0] p_sum_sat = (p_sum > END_SAT) ? END_SAT[29:0] : p_sum[29:0];
  // The entry is the last one executed in a cycle: the list ends or the cycle time is reached.
  wire         p_last = (p_idx_q == pend_len - 9'd1) || ({1'b0, p_sum_sat} >= {1'b0, pend_cycle});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_st_q <= P_IDLE;
    end else if (accept) begin
      p_st_q <= P_RD;
    end else if (cancel || sw_take) begin
      p_st_q <= P_IDLE;
    end else begin
      case (p_st_q)
        P_RD: p_st_q <= pass_gnt ? P_W1 : P_RD;
        P_W1: p_st_q <= P_W2;
        P_W2: p_st_q <= P_WR;
        P_WR: p_st_q <= !pass_gnt ? P_WR : (pend_lenx == p_idx_q + 9'd1 ? P_DONE : P_RD);
        P_DONE: p_st_q <= P_DONE;
        default: p_st_q <= P_IDLE;
      endcase
    end
  end

  // The effective length is known when the last entry is captured; pend_lenx holds it.
  always @(posedge clk) begin
    if (accept) begin
      p_idx_q   <= 9'd0;
      p_end_q   <= 30'd0;
      pend_lenx <= 9'd0;
    end else if (p_st_q == P_W2) begin
      p_ent_q                                <= adm_rdata;
      p_ent_q[VG_TSEL_ENT_END_LSB+:30]       <= p_sum_sat;
      p_ent_q[VG_TSEL_ENT_START_LSB+:30]     <= p_end_q;
      p_end_q                                <= p_sum_sat;
      pend_lenx                              <= p_last ? (p_idx_q + 9'd1) : 9'd0;
    end else if (p_st_q == P_WR && pass_gnt) begin
      p_idx_q <= p_idx_q + 9'd1;
    end
  end

  // Gate close summary: built from each entry as it is captured (entries in order, up to the
  // effective length), so the first closed entry sets first_close and clears open_all, and
  // every closed entry moves last_close to its end offset.
  reg  [   NC-1:0] pend_open_all;
  reg  [NC*30-1:0] pend_last_close;
  reg  [NC*30-1:0] pend_first_close;
  wire [   NC-1:0] p_closed = ~adm_rdata[VG_TSEL_ENT_GATES_LSB+:NC];

  // Hold summary, the same way: start offsets of the first and the last Set-And-Hold-MAC entry.
  reg              pend_no_hold;
  reg  [     29:0] pend_last_hold;
  reg  [     29:0] pend_first_hold;
  wire             p_is_hold = (adm_rdata[VG_TSEL_ENT_OP_LSB+:2] == VG_TSEL_OP_HOLD);

  always @(posedge clk) begin
    if (accept) begin
      pend_no_hold <= 1'b1;
    end else if (p_st_q == P_W2 && p_is_hold) begin
      pend_no_hold   <= 1'b0;
      pend_last_hold <= p_end_q;
      if (pend_no_hold) begin
        pend_first_hold <= p_end_q;
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_sum
      always @(posedge clk) begin
        if (accept) begin
          pend_open_all[gc] <= 1'b1;
        end else if (p_st_q == P_W2 && p_closed[gc]) begin
          pend_open_all[gc]              <= 1'b0;
          pend_last_close[gc*30+:30]     <= p_sum_sat;
          if (pend_open_all[gc]) begin
            pend_first_close[gc*30+:30] <= p_end_q;
          end
        end
      end
    end
  endgenerate

  always @* begin
    pass_req = (p_st_q == P_RD) || (p_st_q == P_WR);
    pass_we  = (p_st_q == P_WR);
  end

  assign pass_phys  = !oper_bank;
  assign pass_addr  = p_idx_q[AW-1:0];
  assign pass_wdata = p_ent_q;

  // ---------------------------------------------------------------------------------------
  // ConfigChangeTime
  // ---------------------------------------------------------------------------------------
  wire        res_busy;
  wire        res_done;
  wire [47:0] res_sec;
  wire [29:0] res_ns;
  wire        res_past;
  reg         res_ok_q;  // resolution done for the pending change
  wire        res_start = accept || (pending && time_step);

  vg_gcl_resolve #(
    .LEAD_NS({2'b00, VG_TSEL_LEAD_NS})
  ) u_resolve (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (res_start),
    .now_sec (time_sec),
    .now_ns  (time_ns),
    .base_sec(accept ? admin_base_sec : pend_base_sec),
    .base_ns (accept ? admin_base_ns : pend_base_ns),
    .cycle   (accept ? admin_cycle : pend_cycle),
    .busy    (res_busy),
    .done    (res_done),
    .res_sec (res_sec),
    .res_ns  (res_ns),
    .past    (res_past)
  );

  assign cct_sec = res_sec;
  assign cct_ns  = res_ns;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ok_q <= 1'b0;
    end else if (res_start || cancel || sw_take) begin
      res_ok_q <= 1'b0;
    end else if (res_done && pending) begin
      res_ok_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      cct_valid <= 1'b0;
    end else if (accept) begin
      pending   <= 1'b1;
      cct_valid <= 1'b0;
    end else if (cancel || sw_take) begin
      pending   <= 1'b0;
      cct_valid <= 1'b0;
    end else begin
      cct_valid <= res_ok_q && !res_start && (p_st_q == P_DONE);
    end
  end

  // ConfigChangeError is decided by the request: the schedule running in its cycle, and the
  // resolver's past flag (the base before the request's time), loaded at the request and read
  // in the next cycle. A resolution again after a time step is no new request and counts
  // nothing; a step or a first start during the resolution does not change the count.
  reg err_chk_q;  // request taken while the schedule ran

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_chk_q <= 1'b0;
      ev_err    <= 1'b0;
      ev_done   <= 1'b0;
    end else begin
      err_chk_q <= accept && running;
      ev_err    <= err_chk_q && res_past;
      ev_done   <= sw_take && pending;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Operational copies and bank roles
  // ---------------------------------------------------------------------------------------
  // Bank roles on the register reset: the banks and the administrative registers keep their
  // values over a soft reset, so the list that software wrote stays administrative. The toggle
  // needs pending, a flop of the datapath reset, which asserts just after a clk edge or
  // together with this reset (rst_core_n), so the enable never falls inside a cycle.
  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      oper_bank <= 1'b0;
    end else if (sw_take && pending) begin
      oper_bank <= !oper_bank;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_valid    <= 1'b0;
      oper_len      <= 9'd0;
      oper_lenx     <= 9'd0;
      oper_base_sec <= 48'd0;
      oper_base_ns  <= 30'd0;
      oper_cycle    <= 30'd0;
      oper_ext      <= 30'd0;
      oper_open_all <= {NC{1'b0}};
      oper_no_hold  <= 1'b0;
    end else if (sw_take && pending) begin
      oper_valid    <= 1'b1;
      oper_len      <= pend_len;
      oper_lenx     <= pend_lenx;
      oper_base_sec <= pend_base_sec;
      oper_base_ns  <= pend_base_ns;
      oper_cycle    <= pend_cycle;
      oper_ext      <= pend_ext;
      oper_open_all <= pend_open_all;
      oper_no_hold  <= pend_no_hold;
    end
  end

  // Datapath copies of the summary, without reset: the guard band reads them only while the
  // schedule runs, which is after the switch that loads them.
  always @(posedge clk) begin
    if (sw_take && pending) begin
      oper_last_close  <= pend_last_close;
      oper_first_close <= pend_first_close;
      oper_last_hold   <= pend_last_hold;
      oper_first_hold  <= pend_first_hold;
    end
  end

  wire unused_w = &{1'b0, res_busy};

endmodule
