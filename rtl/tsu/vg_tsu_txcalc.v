// vg_tsu_txcalc: TX departure time (doc/uarch/tsu.rst, "TX egress estimate" and "TX
// completions"): T + UI x (64 (n + s32 + 2) + 2k + cut + edge [k = n]) - H x T_c / 2
// + TSU_EGRESS_LAT, UI of the active speed, plus c x T_b for column enables counted late.
//
// Function: estimate (REC = 0): s32 = [k < n]; cut and edge are 32 and 32 UI at 25G (a level
// sampled at a free time) and 64 and 64 UI at 10G (a level referenced to the last pop seen);
// H comes with the sample. Record (REC = 1): n = 0, no s32, cut or edge term: the time of a
// marked block's pop, T - H x T_c / 2, plus its two PMA edges and 2k UI. C1 forms the
// unit-interval count X, C2 multiplies X by the 25G unit interval and H by half a core cycle
// (shift-add constant multiplies), C3 scales by 2.5 at 10G and adds the latency, rounding and
// c1 block times; vg_tsu_tnorm adds the delay to the time (with c2 and c3 block times) and
// normalizes. With BASE-R FEC on (fec) a block of slot k starts at bit k of its word: k UI
// instead of 2k (doc/uarch/fec.rst, "Timestamps"), a late block is 65 UI instead of T_b, and
// the late block that moves the slot past 31 adds the parity word's 32 UI more.
// Latency: five cycles from v_in to v_out; c1 is taken two cycles after v_in, c2r and c2
// three and c3 four (each in the cycle its column enables are known; c2 and c3 only select).
// Handshakes: v_in qualifies the inputs; the tag travels with the value.
module vg_tsu_txcalc #(
  parameter integer REC = 0,  // 1: the sample is the return of a marked block's pop
  parameter integer RND = 0,  // 1: add half a nanosecond (the result is read in whole ns)
  parameter integer TW  = 4   // tag width
) (
  input  wire          clk,
  input  wire          rst_n,
  input  wire          speed_25g,
  input  wire          fec,         // PTX_CTRL.FEC_EN (quasi-static)
  input  wire [  23:0] egress_lat,  // 2^-8 ns
  // sample
  input  wire          v_in,
  input  wire [TW-1:0] tag_in,
  input  wire [  47:0] sec_in,
  input  wire [  29:0] ns_in,
  input  wire [  15:0] fns_in,
  input  wire [   6:0] n_in,        // pops before the block's pop, counted from the reference
  input  wire [   4:0] k_in,        // block slot (gearbox phase / 2)
  input  wire [   7:0] h_in,        // half core cycles from the sample's time to the reference
  input  wire [   1:0] c1,          // late block counts (registered enables)
  input  wire          c2r,         // registered enable, with c2
  input  wire          c2,          // live enables
  input  wire          c3,
  // result
  output wire          v_out,
  output wire [TW-1:0] tag_out,
  output wire [  47:0] sec_out,
  output wire [  29:0] ns_out,
  output wire [  15:0] fns_out
);

  `include "vg_tsu_impl.vh"

  generate
    if (REC < 0 || REC > 1 || RND < 0 || RND > 1 || VG_TSU_TX_PMA_EDGES != 2) begin : g_check
      vg_param_error_tsu_txcalc_mode u_param_error ();
    end
  endgenerate

  localparam integer XW = 14;
  localparam [39:0] RND_Q16 = 40'd32768 * RND;

  // ---------------------------------------------------------------------------------------
  // C1: unit-interval count.
  // ---------------------------------------------------------------------------------------
  reg v1_q;
  reg [TW-1:0] tag1_q;
  reg [47:0] sec1_q;
  reg [45:0] nf1_q;
  reg [XW-1:0] x1_q;
  reg [7:0] h1_q;
  reg [2:0] md1_q;

  // k = n: the edge before the first uncounted pop is the empty slot 32 (doc/uarch/tsu.rst).
  wire s32 = (REC == 0) && ({2'b00, k_in} < n_in);
  wire s32_edge = (REC == 0) && ({2'b00, k_in} == n_in);
  wire [XW-1:0] cut_ui = (REC != 0) ? {XW{1'b0}} :
      (speed_25g ? VG_TSU_CUT_UI_FREE : VG_TSU_CUT_UI_POP);
  wire [XW-1:0] edge_ui = speed_25g ? VG_TSU_EDGE_UI_FREE : VG_TSU_EDGE_UI_POP;
  wire [7:0] words = {1'b0, n_in} + {7'd0, s32} + VG_TSU_TX_PMA_EDGES[7:0];
  // 64 x words + 2k (k with FEC) + the cut term.
  wire [XW-1:0] k_ui = fec ? {9'd0, k_in} : {8'd0, k_in, 1'b0};
  wire [XW-1:0] x_next = {words[XW-7:0], 6'd0} + k_ui + cut_ui + (s32_edge ? edge_ui : {XW{1'b0}});
  // FEC: the late blocks move the slot from k past 31 at the (32 - k)-th of them; at most six
  // are late, so only k >= 26 can cross (7: no crossing).
  wire [4:0] md_full = 5'd0 - k_in;  // 32 - k, modulo 32
  wire [2:0] md_next = ((REC == 0) && fec && (k_in >= 5'd26)) ? md_full[2:0] : 3'd7;
  wire unused_md = &{1'b0, md_full[4:3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= v_in;
    end
  end

  always @(posedge clk) begin
    if (v_in) begin
      tag1_q <= tag_in;
      sec1_q <= sec_in;
      nf1_q  <= {ns_in, fns_in};
      x1_q   <= x_next;
      h1_q   <= h_in;
      md1_q  <= md_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // C2: X x UI (25G) and H x T_c / 2, 2^-24 ns, kept as ns with 16 fraction bits; the
  // latency and rounding are added to the negated H term.
  // ---------------------------------------------------------------------------------------
  reg            v2_q;
  reg  [ TW-1:0] tag2_q;
  reg  [   47:0] sec2_q;
  reg  [   45:0] nf2_q;
  reg  [   25:0] y2_q;
  reg  [   39:0] hl2_q;
  reg  [    2:0] md2_q;
  wire [XW+19:0] y_full;
  wire [   32:0] h_prod;

  vg_tsu_cmul #(
    .XW(XW),
    .CW(20),
    .C (VG_TSU_UI25_Q24)
  ) u_mul (
    .x(x1_q),
    .y(y_full)
  );

  vg_tsu_cmul #(
    .XW(8),
    .CW(25),
    .C (VG_TSU_HTC_Q24)
  ) u_mul_h (
    .x(h1_q),
    .y(h_prod)
  );

  wire        unused_y = &{1'b0, y_full[7:0], h_prod[7:0]};
  wire [39:0] lat_w = {8'd0, egress_lat, 8'd0};
  wire [39:0] hl_next = lat_w + RND_Q16 - {15'd0, h_prod[32:8]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always @(posedge clk) begin
    if (v1_q) begin
      tag2_q <= tag1_q;
      sec2_q <= sec1_q;
      nf2_q  <= nf1_q;
      y2_q   <= y_full[XW+19:8];
      hl2_q  <= hl_next;
      md2_q  <= md1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // C3: speed scaling, early block count.
  // ---------------------------------------------------------------------------------------
  reg           v3_q;
  reg  [TW-1:0] tag3_q;
  reg  [  47:0] sec3_q;
  reg  [  45:0] nf3_q;
  reg  [  39:0] d3_q;
  reg           cm1_q;  // the first, second or third late block after c1 crosses slot 31
  reg           cm2_q;
  reg           cm3_q;

  wire [  39:0] y_w = {14'd0, y2_q};
  // 10G: 2.5 x Y as one shift left plus one shift right.
  wire [  39:0] y_sp = speed_25g ? y_w : (y_w << 1) + (y_w >> 1);
  // Late block time tb and the parity word's extra fb, and the step delays built from them,
  // as constants per speed and FEC setting (quasi-static selects, no add on these paths).
  localparam [39:0] TB25F = VG_TSU_TB25F_Q16;
  localparam [39:0] TB10F = VG_TSU_TB10F_Q16;
  localparam [39:0] TB25F_B = VG_TSU_TB25F_Q16 + VG_TSU_FB25_Q16;
  localparam [39:0] TB10F_B = VG_TSU_TB10F_Q16 + VG_TSU_FB10_Q16;
  localparam [39:0] TB25F_2B = 2 * VG_TSU_TB25F_Q16 + VG_TSU_FB25_Q16;
  localparam [39:0] TB10F_2B = 2 * VG_TSU_TB10F_Q16 + VG_TSU_FB10_Q16;
  wire [39:0] tb_w = fec ? (speed_25g ? TB25F : TB10F) :
      (speed_25g ? VG_TSU_TB25_Q16 : VG_TSU_TB10_Q16);
  wire [39:0] fb_w = !fec ? 40'd0 : (speed_25g ? VG_TSU_FB25_Q16 : VG_TSU_FB10_Q16);
  wire [39:0] tbb_w = !fec ? tb_w : (speed_25g ? TB25F_B : TB10F_B);  // tb + fb
  wire [39:0] tb2_w = tb_w << 1;
  wire [39:0] tb2b_w = !fec ? tb2_w : (speed_25g ? TB25F_2B : TB10F_2B);  // 2 tb + fb
  // tb and tb + fb minus and plus one second, as selected constants.
  localparam [47:0] TB25_MS = {8'd0, VG_TSU_TB25_Q16} + VG_TSU_MS_NF;
  localparam [47:0] TB25_PS = {8'd0, VG_TSU_TB25_Q16} + VG_TSU_S_NF;
  localparam [47:0] TB10_MS = {8'd0, VG_TSU_TB10_Q16} + VG_TSU_MS_NF;
  localparam [47:0] TB10_PS = {8'd0, VG_TSU_TB10_Q16} + VG_TSU_S_NF;
  localparam [47:0] TB25F_MS = {8'd0, TB25F} + VG_TSU_MS_NF;
  localparam [47:0] TB25F_PS = {8'd0, TB25F} + VG_TSU_S_NF;
  localparam [47:0] TB10F_MS = {8'd0, TB10F} + VG_TSU_MS_NF;
  localparam [47:0] TB10F_PS = {8'd0, TB10F} + VG_TSU_S_NF;
  localparam [47:0] TB25F_B_MS = {8'd0, TB25F_B} + VG_TSU_MS_NF;
  localparam [47:0] TB25F_B_PS = {8'd0, TB25F_B} + VG_TSU_S_NF;
  localparam [47:0] TB10F_B_MS = {8'd0, TB10F_B} + VG_TSU_MS_NF;
  localparam [47:0] TB10F_B_PS = {8'd0, TB10F_B} + VG_TSU_S_NF;
  wire [47:0] tb_ms_w = fec ? (speed_25g ? TB25F_MS : TB10F_MS) : (speed_25g ? TB25_MS : TB10_MS);
  wire [47:0] tb_ps_w = fec ? (speed_25g ? TB25F_PS : TB10F_PS) : (speed_25g ? TB25_PS : TB10_PS);
  wire [47:0] tbb_ms_w = !fec ? tb_ms_w : (speed_25g ? TB25F_B_MS : TB10F_B_MS);
  wire [47:0] tbb_ps_w = !fec ? tb_ps_w : (speed_25g ? TB25F_B_PS : TB10F_B_PS);
  // The c1 early blocks, with the parity word when one of them crosses slot 31.
  wire [ 2:0] c1_w = {1'b0, c1};
  wire        c1_cross = c1_w >= md2_q;
  wire [39:0] c1_tb = (c1[0] ? tb_w : 40'd0) + (c1[1] ? tb2_w : 40'd0) + (c1_cross ? fb_w : 40'd0);
  wire [39:0] d_next = y_sp + hl2_q + c1_tb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always @(posedge clk) begin
    if (v2_q) begin
      tag3_q <= tag2_q;
      sec3_q <= sec2_q;
      nf3_q  <= nf2_q;
      d3_q   <= d_next;
      cm1_q  <= (c1_w + 3'd1) == md2_q;
      cm2_q  <= (c1_w + 3'd2) == md2_q;
      cm3_q  <= (c1_w + 3'd3) == md2_q;
    end
  end

  // Step delays of the late blocks (registered selects only): in stage A the block of c2r or,
  // alone, of c2 crosses at cm1, the second of both at cm2; in stage B the block of c3
  // crosses when c1 + c2r + c2 + 1 reaches the crossing, decided in stage A and registered.
  reg         cross3_q;
  wire        cross3_next = c2 ? (c2r ? cm3_q : cm2_q) : (c2r ? cm2_q : cm1_q);
  wire [39:0] a2_one = cm1_q ? tbb_w : tb_w;
  wire [39:0] a2_two = (cm1_q || cm2_q) ? tb2b_w : tb2_w;

  always @(posedge clk) begin
    if (v3_q) begin
      cross3_q <= cross3_next;
    end
  end

  wire [39:0] a3_w = cross3_q ? tbb_w : tb_w;
  wire [47:0] a3_ms_w = cross3_q ? tbb_ms_w : tb_ms_w;
  wire [47:0] a3_ps_w = cross3_q ? tbb_ps_w : tb_ps_w;

  // ---------------------------------------------------------------------------------------
  // Time plus delay, normalized; the last block counts enter here as selects.
  // ---------------------------------------------------------------------------------------
  vg_tsu_tnorm #(
    .TW(TW)
  ) u_norm (
    .clk      (clk),
    .rst_n    (rst_n),
    .v_in     (v3_q),
    .tag_in   (tag3_q),
    .sec_in   (sec3_q),
    .ns_in    (nf3_q[45:16]),
    .fns_in   (nf3_q[15:0]),
    .d_in     (d3_q),
    .a2_one_in(a2_one),
    .a2_two_in(a2_two),
    .a3_in    (a3_w),
    .a3_ms_in (a3_ms_w),
    .a3_ps_in (a3_ps_w),
    .a2_reg   (c2r),
    .a2_sel   (c2),
    .a3_sel   (c3),
    .v_out    (v_out),
    .tag_out  (tag_out),
    .sec_out  (sec_out),
    .ns_out   (ns_out),
    .fns_out  (fns_out)
  );

endmodule
