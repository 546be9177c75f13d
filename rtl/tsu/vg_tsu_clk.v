// vg_tsu_clk: PTP clock (seconds, nanoseconds below 10^9, 32-bit fraction) and PPS output.
//
// Function: every cycle the clock adds the increment (TSU_INCR: 8 bits of ns, 24 bits of
// 2^-24 ns). The ns carry chain is cut by precomputation: the adder constant A (increment ns,
// plus the signed offset in a step cycle) is expanded one cycle ahead into registered
// 33-bit constants A + c - j * 10^9 (carry c in 0..1, j in -1..2, j = 2 only for a step); the
// clock stage adds all eight to ns and the four seconds constants to the seconds alongside
// the fraction add, then the fraction carry picks c and the signs pick j (selects only after
// the adders). A set loads the time with a zero fraction. PPS: pps_out rises with the first
// cycle of a second reached by counting and stays high for pps_width cycles (0 acts as 1).
// Latency: set_go or step_go in cycle n (a registered pulse) changes the time shown in cycle
// n + 2, with time_step high in that cycle; an incr change is used from the next cycle on.
// Handshakes: none (set_go and step_go are one-cycle pulses; set wins).
module vg_tsu_clk (
  input  wire        clk,
  input  wire        rst_n,      // register reset: the time survives a soft reset
  // configuration (levels) and commands (one-cycle pulses) from the register window
  input  wire [31:0] incr,
  input  wire        set_go,
  input  wire        step_go,
  input  wire [47:0] set_sec,
  input  wire [29:0] set_ns,
  input  wire [47:0] ofs_sec,
  input  wire [29:0] ofs_ns,
  input  wire        ofs_neg,
  input  wire        pps_en,
  input  wire [31:0] pps_width,
  // time
  output wire [47:0] time_sec,
  output wire [29:0] time_ns,
  output wire [31:0] time_frac,
  output wire        time_step,
  output wire        pps_out
);

  `include "vg_tsu_impl.vh"

  generate
    if (VG_TSU_SEC_W != 48 || VG_TSU_NS_W != 30 || VG_TSU_FRAC_W != 32) begin : g_check_w
      vg_param_error_tsu_clk_w u_param_error ();
    end
  endgenerate

  // Candidates are 33-bit two's complement: the step raw sum lies in [-(10^9 - 1),
  // 2 * 10^9 + 255] (TSU_SET_NS and TSU_OFS_NS are below 10^9), so raw - 2 * 10^9 reaches
  // -3 * 10^9, below -2^31; bit 32 is the sign of every candidate.
  localparam integer KW = 33;
  localparam [KW-1:0] S1 = {1'b0, VG_TSU_NS_PER_S};
  localparam [KW-1:0] S2 = {1'b0, VG_TSU_NS_PER_S} + {1'b0, VG_TSU_NS_PER_S};

  // ---------------------------------------------------------------------------------------
  // Constant expansion (one cycle ahead of the clock stage).
  // ---------------------------------------------------------------------------------------
  reg [KW-1:0] k_q[0:7];  // index {j + 1 (2 bits), c}: A + c + j * 10^9
  reg [47:0] ks_q[0:3];  // seconds constants for j = -1..2
  reg [23:0] incf_q;  // fraction increment, in step with the constants
  reg set_q;
  reg step_q;
  reg [47:0] set_sec_q;
  reg [29:0] set_ns_q;

  wire [KW-1:0] ofs_ns_w = {3'b000, ofs_ns};
  wire [KW-1:0] inc_ns_w = {25'd0, incr[31:24]};
  wire [KW-1:0] a_w = !step_go ? inc_ns_w : (ofs_neg ? inc_ns_w - ofs_ns_w : inc_ns_w + ofs_ns_w);
  wire [47:0] ofs_sec_w = !step_go ? 48'd0 : (ofs_neg ? 48'd0 - ofs_sec : ofs_sec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q  <= 1'b0;
      step_q <= 1'b0;
    end else begin
      set_q  <= set_go;
      step_q <= step_go && !set_go;
    end
  end

  // The constants load every cycle; they are datapath values of the clock stage.
  // k_q[2j' + c] = A + c + offset j': j' = 0: -10^9, 1: 0, 2: +10^9, 3: -2 * 10^9.
  always @(posedge clk) begin
    k_q[0] <= a_w - S1;
    k_q[1] <= a_w - S1 + 33'd1;
    k_q[2] <= a_w;
    k_q[3] <= a_w + 33'd1;
    k_q[4] <= a_w + S1;
    k_q[5] <= a_w + S1 + 33'd1;
    k_q[6] <= a_w - S2;
    k_q[7] <= a_w - S2 + 33'd1;
    ks_q[0] <= ofs_sec_w - 48'd1;
    ks_q[1] <= ofs_sec_w;
    ks_q[2] <= ofs_sec_w + 48'd1;
    ks_q[3] <= ofs_sec_w + 48'd2;
    incf_q <= incr[23:0];
    if (set_go) begin
      set_sec_q <= set_sec;
      set_ns_q  <= set_ns;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Clock stage: parallel candidates, select by the fraction carry and the signs.
  // ---------------------------------------------------------------------------------------
  reg  [  47:0] sec_q;
  reg  [  29:0] ns_q;
  reg  [  31:0] frac_q;
  reg           step_out_q;

  wire [  32:0] frac_sum = {1'b0, frac_q} + {1'b0, incf_q, 8'd0};
  wire          fc = frac_sum[32];
  wire [KW-1:0] ns_w = {3'b000, ns_q};
  // The raw sum is ns + A + c; each candidate is ns plus one registered constant, formed for
  // both carries, so no carry chain and no select sits in front of the adders; the fraction
  // carry and the signs only select. The raw sum lies in [-(10^9 - 1), 2 * 10^9 + 255]: one
  // of raw + 10^9, raw, raw - 10^9 and raw - 2 * 10^9 is in [0, 10^9).
  wire [KW-1:0] v_w                                              [0:7];
  wire [  47:0] sec_w                                            [0:3];
  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_ns
      assign v_w[gi] = ns_w + k_q[gi];
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_sec
      assign sec_w[gi] = sec_q + ks_q[gi];
    end
  endgenerate
  // The carry selects as AND-OR, so that synthesis does not share the two adders of a pair
  // into one adder behind a multiplexer (which would put the select before the add again).
  wire [KW-1:0] fc_m = {KW{fc}};
  wire [KW-1:0] v_sub1 = (fc_m & v_w[1]) | (~fc_m & v_w[0]);  // raw - 10^9
  wire [KW-1:0] v_raw = (fc_m & v_w[3]) | (~fc_m & v_w[2]);  // raw
  wire [KW-1:0] v_add1 = (fc_m & v_w[5]) | (~fc_m & v_w[4]);  // raw + 10^9
  wire [KW-1:0] v_sub2 = (fc_m & v_w[7]) | (~fc_m & v_w[6]);  // raw - 2 * 10^9 (step only)
  reg [47:0] sec_d;
  reg [29:0] ns_d;
  reg wrap_d;

  // Bits above the 30-bit result only carry the sign.
  wire unused_hi = &{1'b0, v_sub1[31:30], v_raw[31:30], v_add1[32:30], v_sub2[31:30]};

  // One-hot sign selects; the seconds candidates are selected as AND-OR for the same reason
  // as the carry (no shared adder behind a multiplexer).
  wire sel_s2 = !v_sub2[KW-1];
  wire sel_s1 = v_sub2[KW-1] && !v_sub1[KW-1];
  wire sel_s0 = v_sub2[KW-1] && v_sub1[KW-1] && !v_raw[KW-1];
  wire sel_a1 = v_sub2[KW-1] && v_sub1[KW-1] && v_raw[KW-1];
  wire [47:0] sec_sel = ({48{sel_s2}} & sec_w[3]) | ({48{sel_s1}} & sec_w[2]) |
      ({48{sel_s0}} & sec_w[1]) | ({48{sel_a1}} & sec_w[0]);
  wire [29:0] ns_sel = ({30{sel_s2}} & v_sub2[29:0]) | ({30{sel_s1}} & v_sub1[29:0]) |
      ({30{sel_s0}} & v_raw[29:0]) | ({30{sel_a1}} & v_add1[29:0]);

  always @* begin
    sec_d  = sec_sel;
    ns_d   = ns_sel;
    wrap_d = sel_s1 && !step_q;
    if (set_q) begin
      sec_d  = set_sec_q;
      ns_d   = set_ns_q;
      wrap_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_q      <= 48'd0;
      ns_q       <= 30'd0;
      frac_q     <= 32'd0;
      step_out_q <= 1'b0;
    end else begin
      sec_q      <= sec_d;
      ns_q       <= ns_d;
      frac_q     <= set_q ? 32'd0 : frac_sum[31:0];
      step_out_q <= set_q || step_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // PPS: loaded high with the first cycle of a second reached by counting.
  // ---------------------------------------------------------------------------------------
  reg [31:0] pps_cnt_q;
  reg        pps_q;
  reg [31:0] pps_ld_q;  // the width minus one, registered (the width is a register value)

  always @(posedge clk) begin
    pps_ld_q <= (pps_width == 32'd0) ? 32'd0 : pps_width - 32'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_cnt_q <= 32'd0;
      pps_q     <= 1'b0;
    end else if (wrap_d && pps_en) begin
      pps_cnt_q <= pps_ld_q;
      pps_q     <= 1'b1;
    end else if (pps_cnt_q != 32'd0) begin
      pps_cnt_q <= pps_cnt_q - 32'd1;
    end else begin
      pps_q <= 1'b0;
    end
  end

  assign time_sec  = sec_q;
  assign time_ns   = ns_q;
  assign time_frac = frac_q;
  assign time_step = step_out_q;
  assign pps_out   = pps_q;

endmodule
