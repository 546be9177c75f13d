// vg_tsu_tnorm: PTP time plus signed delays, normalized to nanoseconds below 10^9.
//
// Function: stage A adds the delay d and, per step bit, a step delay (ns with 16 fraction
// bits, signed, each of magnitude below 2^23 ns) to {ns, fns} and forms seconds - 1, seconds
// and seconds + 1 in parallel: a2_one for either step bit alone, a2_two for both; stage B
// adds a3 when its step bit is set and forms the sum, the sum minus 10^9 and the sum plus
// 10^9 in parallel and selects by their signs (one carry into or borrow from the seconds).
// The step bits that are known only in the cycle of a stage (a2_sel,
// a3_sel: the TX column enable) drive only the last 2:1 select before the stage register:
// both sums are formed and the bit picks one. a2_reg, with v_in, is a step bit known one
// cycle earlier.
// Latency: two cycles from v_in to v_out; a2_reg, a2_sel and the a2 delays are taken with
// v_in, a3_sel and the a3 delays one cycle later (registers or constants of the caller).
// Handshakes: v_in qualifies the inputs; datapath registers load only with their stage valid.
module vg_tsu_tnorm #(
  parameter integer TW = 4  // width of the tag carried with the time
) (
  input  wire          clk,
  input  wire          rst_n,
  // input time and delays
  input  wire          v_in,
  input  wire [TW-1:0] tag_in,
  input  wire [  47:0] sec_in,
  input  wire [  29:0] ns_in,
  input  wire [  15:0] fns_in,
  input  wire [  39:0] d_in,       // signed delay, with v_in
  input  wire [  39:0] a2_one_in,  // signed step delays of stage A, with v_in: one step bit,
  input  wire [  39:0] a2_two_in,  // both
  input  wire [  39:0] a3_in,      // signed step delay of stage B, one cycle after v_in
  input  wire [  47:0] a3_ms_in,   // a3_in - 10^9 ns and a3_in + 10^9 ns (sign-extended), formed
  input  wire [  47:0] a3_ps_in,   // by the caller as constants (no add on this path)
  input  wire          a2_reg,     // add a in stage A (registered bit, with v_in)
  input  wire          a2_sel,     // add a in stage A (late bit, with v_in)
  input  wire          a3_sel,     // add a in stage B (late bit, one cycle after v_in)
  // normalized result
  output wire          v_out,
  output wire [TW-1:0] tag_out,
  output wire [  47:0] sec_out,
  output wire [  29:0] ns_out,
  output wire [  15:0] fns_out
);

  `include "vg_tsu_impl.vh"

  generate
    if (TW < 1 || VG_TSU_DW != 40 || VG_TSU_NF_W != 46) begin : g_check_w
      vg_param_error_tsu_tnorm_w u_param_error ();
    end
  endgenerate

  wire [  47:0] a2_one_w = {{8{a2_one_in[39]}}, a2_one_in};
  wire [  47:0] a2_two_w = {{8{a2_two_in[39]}}, a2_two_in};
  wire [  47:0] a3_w = {{8{a3_in[39]}}, a3_in};

  // ---------------------------------------------------------------------------------------
  // Stage A: {ns, fns} + d + a2_reg a2_one, and with the late bit; seconds and its neighbours.
  // ---------------------------------------------------------------------------------------
  reg           va_q;
  reg  [TW-1:0] taga_q;
  reg  [  47:0] ra_q;
  reg  [  47:0] seca_q;
  reg  [  47:0] seca_m1_q;
  reg  [  47:0] seca_p1_q;

  wire [  47:0] nf_w = {2'b00, ns_in, fns_in};
  wire [  47:0] ra_base = nf_w + {{8{d_in[39]}}, d_in} + (a2_reg ? a2_one_w : 48'd0);
  wire [  47:0] ra_step = nf_w + {{8{d_in[39]}}, d_in} + (a2_reg ? a2_two_w : a2_one_w);
  // The late selects are AND-OR, so that synthesis does not share the two adders into one
  // behind a multiplexer on an operand (which would put the late bit before the add).
  wire [  47:0] a2_m = {48{a2_sel}};
  wire [  47:0] ra_next = (a2_m & ra_step) | (~a2_m & ra_base);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      va_q <= 1'b0;
    end else begin
      va_q <= v_in;
    end
  end

  always @(posedge clk) begin
    if (v_in) begin
      taga_q    <= tag_in;
      ra_q      <= ra_next;
      seca_q    <= sec_in;
      seca_m1_q <= sec_in - 48'd1;
      seca_p1_q <= sec_in + 48'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage B: three parallel sums without and with a3, the select by sign in each set, then
  // the late step bit.
  // ---------------------------------------------------------------------------------------
  reg vb_q;
  reg [TW-1:0] tagb_q;
  reg [47:0] secb_q;
  reg [45:0] nfb_q;

  wire [47:0] r0_w = ra_q;
  wire [47:0] r_minus_w = ra_q + VG_TSU_MS_NF;
  wire [47:0] r_plus_w = ra_q + VG_TSU_S_NF;
  wire [47:0] s0_w = ra_q + a3_w;
  wire [47:0] s_minus_w = ra_q + a3_ms_in;
  wire [47:0] s_plus_w = ra_q + a3_ps_in;
  wire          unused_hi = &{
    1'b0, r0_w[46], r_minus_w[46], r_plus_w[47:46], s0_w[46], s_minus_w[46], s_plus_w[47:46]
  };
  reg [47:0] secb_r;
  reg [45:0] nfb_r;
  reg [47:0] secb_s;
  reg [45:0] nfb_s;

  // The delays are far below one second, so one carry or one borrow covers every case.
  always @* begin
    if (!r_minus_w[47]) begin
      secb_r = seca_p1_q;
      nfb_r  = r_minus_w[45:0];
    end else if (!r0_w[47]) begin
      secb_r = seca_q;
      nfb_r  = r0_w[45:0];
    end else begin
      secb_r = seca_m1_q;
      nfb_r  = r_plus_w[45:0];
    end
  end

  always @* begin
    if (!s_minus_w[47]) begin
      secb_s = seca_p1_q;
      nfb_s  = s_minus_w[45:0];
    end else if (!s0_w[47]) begin
      secb_s = seca_q;
      nfb_s  = s0_w[45:0];
    end else begin
      secb_s = seca_m1_q;
      nfb_s  = s_plus_w[45:0];
    end
  end

  wire [47:0] a3_m = {48{a3_sel}};
  wire [47:0] secb_next = (a3_m & secb_s) | (~a3_m & secb_r);
  wire [45:0] nfb_next = (a3_m[45:0] & nfb_s) | (~a3_m[45:0] & nfb_r);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vb_q <= 1'b0;
    end else begin
      vb_q <= va_q;
    end
  end

  always @(posedge clk) begin
    if (va_q) begin
      tagb_q <= taga_q;
      secb_q <= secb_next;
      nfb_q  <= nfb_next;
    end
  end

  assign v_out   = vb_q;
  assign tag_out = tagb_q;
  assign sec_out = secb_q;
  assign ns_out  = nfb_q[45:16];
  assign fns_out = nfb_q[15:0];

endmodule
