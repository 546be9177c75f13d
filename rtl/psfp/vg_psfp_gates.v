// vg_psfp_gates: stream gates of per-stream filtering and policing (doc/uarch/psfp.rst,
// "Stream gates"): the list engine (vg_psfp_gates_eng), the register sub-window
// (vg_psfp_gates_regs), the gate query and octet charge, the closed states and the power terms.
//
// Function: a query answers the gate's state at the query (list or administrative), its IPV and
// interval tag, closed while a closed state is set; a closed answer sets closed-due-to-invalid-RX
// when enabled. A charge of the current interval adds the frame's octets when they fit the
// interval's octet limit, else answers not ok and sets closed-due-to-octets-exceeded when
// enabled. gt_irq_closed pulses when either state of a gate is set. The time-step flag toggles
// on clk_aon, so that a step is seen after the gated clock was closed.
// Latency: ga_* and gc_ok* GATE_LAT (1 or 2) cycles after gq_valid and gc_valid (one register
// per cycle); the closed states and used octets change at the edge after the first stage.
// gt_idle registered; gt_wake combinational from the time bus and held registers.
// Handshakes: none (fixed latency); the register bus is one access at a time.
module vg_psfp_gates #(
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16,
  parameter integer GATE_LAT    = 2
) (
  // Clocks and resets: gated core clock of RXCLS_CORE, free-running core clock; register reset
  // (the sub-window's configuration, the bank roles) and datapath reset (lists and states)
  input  wire        clk,
  input  wire        clk_aon,
  input  wire        rst_n,
  input  wire        dp_rst_n,
  // PTP time bus from tsu
  input  wire [47:0] tsu_time_sec,
  input  wire [29:0] tsu_time_ns,
  input  wire        tsu_time_step,
  // Gate query (start decision) and answer
  input  wire        gq_valid,
  input  wire [ 2:0] gq_gate,
  output wire        ga_valid,
  output wire        ga_open,
  output wire        ga_ipv_valid,
  output wire [ 2:0] ga_ipv,
  output wire [ 7:0] ga_intv,
  // Octet charge (end decision) and answer
  input  wire        gc_valid,
  input  wire [ 2:0] gc_gate,
  input  wire [ 7:0] gc_intv,
  input  wire [13:0] gc_len,
  output wire        gc_ok_valid,
  output wire        gc_ok,
  // Core register bus, sub-window 0x800..0xFFF (rb_addr[11] set)
  input  wire        rb_req,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        gt_rb_ack,
  output wire [31:0] gt_rb_rdata,
  output wire        gt_rb_err,
  // Interrupt event (psf_irq_ev[1]), idle flag and wake term (RXCLS_CORE)
  output reg         gt_irq_closed,
  output reg         gt_idle,
  output wire        gt_wake
);
  `include "vg_gcl_time.vh"

  localparam integer G = GATES;
  localparam integer GW = $clog2(GATES);

  generate
    if (GATES < 2 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_gates u_param_error ();
    end
    if (GCL_ENTRIES < 2 || GCL_ENTRIES > 16) begin : g_check_entries
      vg_param_error_psfp_gates_gcl_entries u_param_error ();
    end
    if (GATE_LAT < 1 || GATE_LAT > 2) begin : g_check_lat
      vg_param_error_psfp_gates_gate_lat u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Time register and the time-step toggle (the toggle flop is on the free-running clock)
  // ---------------------------------------------------------------------------------------
  reg  [47:0] time_sec_q;
  reg  [29:0] time_ns_q;
  reg         step_tgl_q;  // clk_aon
  reg         step_seen_q;
  wire        step_ev_w;

  always @(posedge clk_aon or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      step_tgl_q <= 1'b0;
    end else if (tsu_time_step) begin
      step_tgl_q <= !step_tgl_q;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      time_sec_q  <= 48'd0;
      time_ns_q   <= 30'd0;
      step_seen_q <= 1'b0;
    end else begin
      time_sec_q  <= tsu_time_sec;
      time_ns_q   <= tsu_time_ns;
      step_seen_q <= step_tgl_q;
    end
  end

  assign step_ev_w = step_tgl_q != step_seen_q;

  // ---------------------------------------------------------------------------------------
  // Register window and list engine
  // ---------------------------------------------------------------------------------------
  wire [   G-1:0] cfg_en;
  wire [   G-1:0] cfg_chg;
  wire [   G-1:0] cfg_state;
  wire [   G-1:0] cfg_ipv_v;
  wire [ 3*G-1:0] cfg_ipv;
  wire [   G-1:0] cfg_inv_en;
  wire [   G-1:0] cfg_oct_en;
  wire [ 5*G-1:0] cfg_len;
  wire [48*G-1:0] cfg_base_sec;
  wire [30*G-1:0] cfg_base_ns;
  wire [30*G-1:0] cfg_cycle;
  wire [30*G-1:0] cfg_ext;
  wire [   G-1:0] clr_inv;
  wire [   G-1:0] clr_oct;
  wire [   G-1:0] clr_err;
  wire            sw_req;
  wire            sw_we;
  wire [     2:0] sw_gate;
  wire            sw_oper;
  wire [     3:0] sw_entry;
  wire [    63:0] sw_wdata;
  wire            sw_done;
  wire [    63:0] sw_rdata;
  wire [   G-1:0] g_state;
  wire [   G-1:0] g_ipv_v;
  wire [ 3*G-1:0] g_ipv;
  wire [   G-1:0] g_oct_v;
  wire [28*G-1:0] g_octmax;
  wire [ 8*G-1:0] g_tag;
  wire [   G-1:0] g_take;
  wire [   G-1:0] st_pending;
  wire [   G-1:0] st_cct_valid;
  wire [   G-1:0] st_running;
  wire [   G-1:0] st_oper_valid;
  wire [   G-1:0] st_cfg_err;
  wire [ 4*G-1:0] st_index;
  wire [ 5*G-1:0] op_len;
  wire [48*G-1:0] op_base_sec;
  wire [30*G-1:0] op_base_ns;
  wire [30*G-1:0] op_cycle;
  wire [30*G-1:0] op_ext;
  wire [48*G-1:0] cct_sec;
  wire [30*G-1:0] cct_ns;
  wire            eng_busy;
  wire            regs_busy;
  wire [   G-1:0] nxt_rdy;
  wire [78*G-1:0] nxt_start;
  reg  [   G-1:0] closed_inv_q;
  reg  [   G-1:0] closed_oct_q;

  vg_psfp_gates_regs #(
    .GATES      (GATES),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .rb_req       (rb_req),
    .rb_wr        (rb_wr),
    .rb_addr      (rb_addr),
    .rb_wdata     (rb_wdata),
    .rb_lock      (rb_lock),
    .rb_ack       (gt_rb_ack),
    .rb_rdata     (gt_rb_rdata),
    .rb_err       (gt_rb_err),
    .cfg_en       (cfg_en),
    .cfg_chg      (cfg_chg),
    .cfg_state    (cfg_state),
    .cfg_ipv_v    (cfg_ipv_v),
    .cfg_ipv      (cfg_ipv),
    .cfg_inv_en   (cfg_inv_en),
    .cfg_oct_en   (cfg_oct_en),
    .cfg_len      (cfg_len),
    .cfg_base_sec (cfg_base_sec),
    .cfg_base_ns  (cfg_base_ns),
    .cfg_cycle    (cfg_cycle),
    .cfg_ext      (cfg_ext),
    .clr_inv      (clr_inv),
    .clr_oct      (clr_oct),
    .clr_err      (clr_err),
    .sw_req       (sw_req),
    .sw_we        (sw_we),
    .sw_gate      (sw_gate),
    .sw_oper      (sw_oper),
    .sw_entry     (sw_entry),
    .sw_wdata     (sw_wdata),
    .sw_done      (sw_done),
    .sw_rdata     (sw_rdata),
    .g_state      (g_state),
    .g_ipv_v      (g_ipv_v),
    .g_ipv        (g_ipv),
    .closed_inv   (closed_inv_q),
    .closed_oct   (closed_oct_q),
    .st_pending   (st_pending),
    .st_cct_valid (st_cct_valid),
    .st_running   (st_running),
    .st_oper_valid(st_oper_valid),
    .st_cfg_err   (st_cfg_err),
    .st_index     (st_index),
    .op_len       (op_len),
    .op_base_sec  (op_base_sec),
    .op_base_ns   (op_base_ns),
    .op_cycle     (op_cycle),
    .op_ext       (op_ext),
    .cct_sec      (cct_sec),
    .cct_ns       (cct_ns),
    .busy         (regs_busy)
  );

  vg_psfp_gates_eng #(
    .GATES      (GATES),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_eng (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_rst_n     (dp_rst_n),
    .time_sec     (time_sec_q),
    .time_ns      (time_ns_q),
    .time_step    (step_ev_w),
    .cfg_en       (cfg_en),
    .cfg_chg      (cfg_chg),
    .cfg_state    (cfg_state),
    .cfg_ipv_v    (cfg_ipv_v),
    .cfg_ipv      (cfg_ipv),
    .cfg_len      (cfg_len),
    .cfg_base_sec (cfg_base_sec),
    .cfg_base_ns  (cfg_base_ns),
    .cfg_cycle    (cfg_cycle),
    .cfg_ext      (cfg_ext),
    .clr_err      (clr_err),
    .sw_req       (sw_req),
    .sw_we        (sw_we),
    .sw_gate      (sw_gate),
    .sw_oper      (sw_oper),
    .sw_entry     (sw_entry),
    .sw_wdata     (sw_wdata),
    .sw_done      (sw_done),
    .sw_rdata     (sw_rdata),
    .g_state      (g_state),
    .g_ipv_v      (g_ipv_v),
    .g_ipv        (g_ipv),
    .g_oct_v      (g_oct_v),
    .g_octmax     (g_octmax),
    .g_tag        (g_tag),
    .g_take       (g_take),
    .st_pending   (st_pending),
    .st_cct_valid (st_cct_valid),
    .st_running   (st_running),
    .st_oper_valid(st_oper_valid),
    .st_cfg_err   (st_cfg_err),
    .st_index     (st_index),
    .op_len       (op_len),
    .op_base_sec  (op_base_sec),
    .op_base_ns   (op_base_ns),
    .op_cycle     (op_cycle),
    .op_ext       (op_ext),
    .cct_sec      (cct_sec),
    .cct_ns       (cct_ns),
    .busy         (eng_busy),
    .nxt_rdy      (nxt_rdy),
    .nxt_start    (nxt_start)
  );

  // ---------------------------------------------------------------------------------------
  // Query and charge, first stage (registered answers and the state updates)
  // ---------------------------------------------------------------------------------------
  reg     [   G-1:0] q_hit_w;
  reg     [   G-1:0] c_hit_w;
  reg     [28*G-1:0] used_q;
  reg                a1_valid_q;
  reg                a1_open_q;
  reg                a1_ipv_v_q;
  reg     [     2:0] a1_ipv_q;
  reg     [     7:0] a1_intv_q;
  reg                c1_valid_q;
  reg                c1_ok_q;
  wire               q_state_w;
  wire               q_open_w;
  wire               c_cur_w;
  wire    [    28:0] c_sum_w;
  wire               c_fit_w;
  wire               c_ok_w;
  wire    [   G-1:0] set_inv_w;
  wire    [   G-1:0] set_oct_w;
  integer            k;
  wire    [  GW-1:0] qg_w = gq_gate[GW-1:0];
  wire    [  GW-1:0] cg_w = gc_gate[GW-1:0];

  always @* begin
    for (k = 0; k < G; k = k + 1) begin
      q_hit_w[k] = gq_valid && (gq_gate == k[2:0]);
      c_hit_w[k] = gc_valid && (gc_gate == k[2:0]);
    end
  end

  assign q_state_w = g_state[qg_w];
  assign q_open_w  = q_state_w && !closed_inv_q[qg_w] && !closed_oct_q[qg_w];
  // The charge counts against the interval it started in, while that interval lasts.
  assign c_cur_w   = (gc_intv == g_tag[gc_gate*8+:8]) && !g_take[cg_w];
  assign c_sum_w   = {1'b0, used_q[gc_gate*28+:28]} + {15'd0, gc_len};
  assign c_fit_w   = c_sum_w <= {1'b0, g_octmax[gc_gate*28+:28]};
  assign c_ok_w    = !(c_cur_w && g_oct_v[cg_w]) || c_fit_w;
  assign set_inv_w = (gq_valid && !q_state_w) ? (q_hit_w & cfg_inv_en) : {G{1'b0}};
  assign set_oct_w = (gc_valid && !c_ok_w) ? (c_hit_w & cfg_oct_en) : {G{1'b0}};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      a1_valid_q    <= 1'b0;
      c1_valid_q    <= 1'b0;
      closed_inv_q  <= {G{1'b0}};
      closed_oct_q  <= {G{1'b0}};
      gt_irq_closed <= 1'b0;
    end else begin
      a1_valid_q    <= gq_valid;
      c1_valid_q    <= gc_valid;
      closed_inv_q  <= (closed_inv_q & ~clr_inv) | set_inv_w;
      closed_oct_q  <= (closed_oct_q & ~clr_oct) | set_oct_w;
      gt_irq_closed <= ((set_inv_w & ~closed_inv_q) | (set_oct_w & ~closed_oct_q)) != {G{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (gq_valid) begin
      a1_open_q  <= q_open_w;
      a1_ipv_v_q <= g_ipv_v[qg_w];
      a1_ipv_q   <= g_ipv[gq_gate*3+:3];
      a1_intv_q  <= g_tag[gq_gate*8+:8];
    end
    if (gc_valid) begin
      c1_ok_q <= c_ok_w;
    end
  end

  // Octets of the current interval: zero at every entry change, the frame's octets added
  // when it fits (saturation is not needed: a charge that would pass the limit is refused).
  genvar g;
  generate
    for (g = 0; g < G; g = g + 1) begin : g_used
      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          used_q[g*28+:28] <= 28'd0;
        end else if (g_take[g]) begin
          used_q[g*28+:28] <= 28'd0;
        end else if (c_hit_w[g] && c_cur_w && g_oct_v[g] && c_fit_w) begin
          used_q[g*28+:28] <= c_sum_w[27:0];
        end
      end
    end
  endgenerate

  // Second stage when GATE_LAT = 2.
  generate
    if (GATE_LAT == 2) begin : g_lat2
      reg       a2_valid_q;
      reg       a2_open_q;
      reg       a2_ipv_v_q;
      reg [2:0] a2_ipv_q;
      reg [7:0] a2_intv_q;
      reg       c2_valid_q;
      reg       c2_ok_q;

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          a2_valid_q <= 1'b0;
          c2_valid_q <= 1'b0;
        end else begin
          a2_valid_q <= a1_valid_q;
          c2_valid_q <= c1_valid_q;
        end
      end

      always @(posedge clk) begin
        if (a1_valid_q) begin
          a2_open_q  <= a1_open_q;
          a2_ipv_v_q <= a1_ipv_v_q;
          a2_ipv_q   <= a1_ipv_q;
          a2_intv_q  <= a1_intv_q;
        end
        if (c1_valid_q) begin
          c2_ok_q <= c1_ok_q;
        end
      end

      assign ga_valid     = a2_valid_q;
      assign ga_open      = a2_open_q;
      assign ga_ipv_valid = a2_ipv_v_q;
      assign ga_ipv       = a2_ipv_q;
      assign ga_intv      = a2_intv_q;
      assign gc_ok_valid  = c2_valid_q;
      assign gc_ok        = c2_ok_q;
    end else begin : g_lat1
      assign ga_valid     = a1_valid_q;
      assign ga_open      = a1_open_q;
      assign ga_ipv_valid = a1_ipv_v_q;
      assign ga_ipv       = a1_ipv_q;
      assign ga_intv      = a1_intv_q;
      assign gc_ok_valid  = c1_valid_q;
      assign gc_ok        = c1_ok_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Power: idle flag and wake term
  // ---------------------------------------------------------------------------------------
  reg     [G-1:0] due_w;  // an armed next entry whose start the time bus has reached
  integer         n;

  always @* begin
    for (n = 0; n < G; n = n + 1) begin
      due_w[n] = nxt_rdy[n] &&
          tge(tsu_time_sec, tsu_time_ns, nxt_start[n*78+30+:48], nxt_start[n*78+:30]);
    end
  end

  assign gt_wake = (due_w != {G{1'b0}}) || (step_ev_w && (cfg_en != {G{1'b0}}));

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      gt_idle <= 1'b0;
    end else begin
      gt_idle <= !eng_busy && !regs_busy && !gq_valid && !gc_valid && !a1_valid_q &&
          !c1_valid_q && !ga_valid && !gc_ok_valid && !gt_wake;
    end
  end

endmodule
