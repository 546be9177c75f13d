// vg_tsu_cap: capture input: synchronizer, edge select, time corrected for the delay.
//
// Function: capture_in passes vg_cdc_sync2; a register keeps the last synchronized level and
// cap_edge (0 off, 1 rising, 2 falling, 3 both) qualifies a change. The time of the cycle in
// which the change is seen is PTP(E1 + T_c), E1 the first synchronizer flop's sampling edge;
// the unit subtracts two increments, giving PTP(E1 - T_c), the middle of the two cycles in
// which the change can have happened (one of sampling, one of late resolution).
// Latency: cap_new two cycles after the cycle in which the change is seen (vg_tsu_tnorm).
// Handshakes: cap_valid (level, from the window) set: a further capture is not stored and
// pulses cap_ovr; a capture in flight counts as valid.
module vg_tsu_cap (
  input  wire        clk,
  input  wire        rst_n,
  // input and configuration
  input  wire        capture_in,  // asynchronous
  input  wire [ 1:0] cap_edge,
  input  wire [31:0] incr,
  input  wire        cap_valid,
  // time
  input  wire [47:0] time_sec,
  input  wire [29:0] time_ns,
  input  wire [15:0] time_fns,
  // captures
  output wire        cap_new,     // one cycle: cap_sec/cap_ns hold a new capture
  output wire [47:0] cap_sec,
  output wire [29:0] cap_ns,
  output wire        cap_ovr      // one cycle: a capture was not stored
);

  `include "vg_tsu_impl.vh"

  generate
    if (VG_TSU_CAP_SHIFT != 1) begin : g_check_shift
      vg_param_error_tsu_cap_shift u_param_error ();
    end
  endgenerate

  wire lvl_s;
  reg  lvl_q;
  reg  ovr_q;
  wire v_mid;
  wire v_out;

  vg_cdc_sync2 #(
    .W(1)
  ) u_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (capture_in),
    .q    (lvl_s)
  );

  wire rise = lvl_s && !lvl_q;
  wire fall = !lvl_s && lvl_q;
  wire ev = (rise && cap_edge[0]) || (fall && cap_edge[1]);
  // A capture in the two tnorm stages counts as held: a second one is an overrun.
  wire busy = cap_valid || v_mid || v_out;
  wire take = ev && !busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_q <= 1'b0;
      ovr_q <= 1'b0;
    end else begin
      lvl_q <= lvl_s;
      ovr_q <= ev && busy;
    end
  end

  // Two increments in ns with 16 fraction bits: incr is 8.24, so incr[31:8] is 8.16.
  wire [39:0] d_w = 40'd0 - ({16'd0, incr[31:8]} << VG_TSU_CAP_SHIFT);
  wire [15:0] fns_unused;
  wire        tag_unused;

  vg_tsu_tnorm #(
    .TW(1)
  ) u_norm (
    .clk      (clk),
    .rst_n    (rst_n),
    .v_in     (take),
    .tag_in   (1'b0),
    .sec_in   (time_sec),
    .ns_in    (time_ns),
    .fns_in   (time_fns),
    .d_in     (d_w),
    .a2_one_in(40'd0),
    .a2_two_in(40'd0),
    .a3_in    (40'd0),
    .a3_ms_in (VG_TSU_MS_NF),
    .a3_ps_in (VG_TSU_S_NF),
    .a2_reg   (1'b0),
    .a2_sel   (1'b0),
    .a3_sel   (1'b0),
    .v_out    (v_out),
    .tag_out  (tag_unused),
    .sec_out  (cap_sec),
    .ns_out   (cap_ns),
    .fns_out  (fns_unused)
  );

  // The first stage's valid, for the busy term.
  reg v_mid_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_mid_q <= 1'b0;
    end else begin
      v_mid_q <= take;
    end
  end
  assign v_mid = v_mid_q;

  wire unused_w = &{1'b0, fns_unused, tag_unused, incr[7:0]};

  assign cap_new = v_out;
  assign cap_ovr = ovr_q;

endmodule
