// vg_tsu_rxts: RX timestamps (doc/uarch/tsu.rst, "RX timestamps").
//
// Function: on a cycle with ra_col_en and /S/ in lane 0 or 4 the word was popped from the
// rate-adapter FIFO at the edge that starts the cycle. Arrival of the block's first bit at
// the PMA interface = PTP(that edge) - H x T_c / 2 - (12 + h_e) T_p + p UI, with
// H = 2 depth + 5 (depth: the start's FIFO delay in core cycles, measured by the rate
// adapter), h_e = 1 for phase 61 and 62, p the phase (-1 for 63); minus TSU_INGRESS_LAT. With
// BASE-R FEC on (fec_en) the unit-interval count is 64 x 72 + 33 - the decoder's arrival code
// carried as the phase (doc/uarch/fec.rst, "Timestamps").
// rxm_ts_take loads the result into the register of its MAC.
// Latency: R1 samples in the /S/ cycle c, R2 adds the delays as shift-add constant
// multiplies, vg_tsu_tnorm subtracts and normalizes: the result is in its register from the
// edge that starts cycle c + 4; a take in cycle c + 4 or later loads it at the edge ending
// the take cycle.
// Handshakes: rxm_ts_take is a one-cycle pulse.
module vg_tsu_rxts (
  input  wire        clk,
  input  wire        rst_n,          // datapath reset
  input  wire        speed_25g,
  input  wire        fec_en,         // PRX_FEC_CTRL.FEC_EN (quasi-static)
  input  wire [23:0] ingress_lat,    // 2^-8 ns
  // time
  input  wire [47:0] time_sec,
  input  wire [29:0] time_ns,
  input  wire [15:0] time_fns,
  // RX line section
  input  wire        ra_col_en,
  input  wire [63:0] ra_xgd,
  input  wire [ 7:0] ra_xgc,
  input  wire [ 7:0] ra_sof_depth,
  input  wire [ 6:0] ra_sof_phase,
  // RX MAC
  input  wire        rxm_ts_take,
  input  wire        rxm_ts_pmac,
  output wire [79:0] tsu_rx_ts_exp,
  output wire [79:0] tsu_rx_ts_pre
);

  `include "vg_tsu_impl.vh"

  generate
    if (VG_TSU_RX_PMA_EDGES != 12 || VG_TSU_RX_SYNC_HALF != 5 || VG_TSU_DW != 40 ||
        VG_TSU_RX_PMA_EDGES_FEC * 64 + VG_TSU_RX_FEC_OFS > 8191) begin : g_check
      vg_param_error_tsu_rxts_consts u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Start detection.
  // ---------------------------------------------------------------------------------------
  wire sof0 = ra_xgc[0] && (ra_xgd[7:0] == VG_TSU_XG_START);
  wire sof4 = ra_xgc[4] && (ra_xgd[39:32] == VG_TSU_XG_START);
  wire start = ra_col_en && (sof0 || sof4);

  // ---------------------------------------------------------------------------------------
  // R1: sample; H in half core cycles, the unit-interval count in half 25G unit intervals.
  // ---------------------------------------------------------------------------------------
  localparam integer X_BASE_I = 64 * VG_TSU_RX_PMA_EDGES;
  localparam integer X_BASE_E_I = 64 * (VG_TSU_RX_PMA_EDGES + 1);
  localparam [9:0] X_BASE = X_BASE_I[9:0];
  localparam [9:0] X_BASE_E = X_BASE_E_I[9:0];
  localparam integer X_FEC_I = 64 * VG_TSU_RX_PMA_EDGES_FEC + VG_TSU_RX_FEC_OFS;
  localparam [12:0] X_FEC = X_FEC_I[12:0];
  localparam integer H_SYNC_I = VG_TSU_RX_SYNC_HALF;
  localparam [10:0] H_SYNC = H_SYNC_I[10:0];

  wire [10:0] dep_w = {3'd0, ra_sof_depth};
  wire [10:0] h_next = (dep_w << 1) + H_SYNC;
  wire h_e = (ra_sof_phase == VG_TSU_RX_EMPTY_PH0) || (ra_sof_phase == VG_TSU_RX_EMPTY_PH1);
  // 64 (12 + h_e) - p, p = -1 for phase 63.
  wire [9:0] x_base = h_e ? X_BASE_E : X_BASE;
  wire [ 9:0] x_ui = (ra_sof_phase == VG_TSU_RX_PH_PREV) ? x_base + 10'd1 :
      x_base - {3'd0, ra_sof_phase};
  // With FEC: 64 x 72 + 33 - code (the code holds the word and the hold edge of the block).
  wire [12:0] x_fec = X_FEC - {6'd0, ra_sof_phase};
  wire [14:0] x_w = fec_en ? {2'd0, x_fec} : {5'd0, x_ui};
  wire [14:0] xs_next = speed_25g ? (x_w << 1) : (x_w << 2) + x_w;

  reg v1_q;
  reg [47:0] sec1_q;
  reg [29:0] ns1_q;
  reg [15:0] fns1_q;
  reg [10:0] h1_q;
  reg [14:0] xs1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      sec1_q <= time_sec;
      ns1_q  <= time_ns;
      fns1_q <= time_fns;
      h1_q   <= h_next;
      xs1_q  <= xs_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // R2: delay = H x 1.28 ns + Xs x UI25 / 2 + TSU_INGRESS_LAT (ns, 16 fraction bits).
  // ---------------------------------------------------------------------------------------
  wire [35:0] h_prod;
  wire [34:0] x_prod;

  vg_tsu_cmul #(
    .XW(11),
    .CW(25),
    .C (VG_TSU_HTC_Q24)
  ) u_mul_h (
    .x(h1_q),
    .y(h_prod)
  );

  vg_tsu_cmul #(
    .XW(15),
    .CW(20),
    .C (VG_TSU_UI25_Q24)
  ) u_mul_x (
    .x(xs1_q),
    .y(x_prod)
  );

  wire [39:0] d_next = {12'd0, h_prod[35:8]} + {14'd0, x_prod[34:9]} + {8'd0, ingress_lat, 8'd0};

  reg         v2_q;
  reg  [47:0] sec2_q;
  reg  [29:0] ns2_q;
  reg  [15:0] fns2_q;
  reg  [39:0] d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always @(posedge clk) begin
    if (v1_q) begin
      sec2_q <= sec1_q;
      ns2_q  <= ns1_q;
      fns2_q <= fns1_q;
      // Half a nanosecond is added back, so that the whole nanoseconds read are rounded.
      d2_q   <= 40'd32768 - d_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Time minus delay, normalized; the result register holds the last start.
  // ---------------------------------------------------------------------------------------
  wire        v_res;
  wire        tag_unused;
  wire [47:0] res_sec;
  wire [29:0] res_ns;
  wire [15:0] res_fns;

  vg_tsu_tnorm #(
    .TW(1)
  ) u_norm (
    .clk      (clk),
    .rst_n    (rst_n),
    .v_in     (v2_q),
    .tag_in   (1'b0),
    .sec_in   (sec2_q),
    .ns_in    (ns2_q),
    .fns_in   (fns2_q),
    .d_in     (d2_q),
    .a2_one_in(40'd0),
    .a2_two_in(40'd0),
    .a3_in    (40'd0),
    .a3_ms_in (VG_TSU_MS_NF),
    .a3_ps_in (VG_TSU_S_NF),
    .a2_reg   (1'b0),
    .a2_sel   (1'b0),
    .a3_sel   (1'b0),
    .v_out    (v_res),
    .tag_out  (tag_unused),
    .sec_out  (res_sec),
    .ns_out   (res_ns),
    .fns_out  (res_fns)
  );

  reg [79:0] exp_q;
  reg [79:0] pre_q;

  always @(posedge clk) begin
    if (rxm_ts_take && !rxm_ts_pmac) begin
      exp_q <= {res_sec, 2'b00, res_ns};
    end
    if (rxm_ts_take && rxm_ts_pmac) begin
      pre_q <= {res_sec, 2'b00, res_ns};
    end
  end

  wire unused_w = &{
    1'b0, v_res, tag_unused, res_fns, ra_xgd[63:40], ra_xgd[31:8], ra_xgc[7:5], ra_xgc[3:1],
    h_prod[7:0], x_prod[8:0]
  };

  assign tsu_rx_ts_exp = exp_q;
  assign tsu_rx_ts_pre = pre_q;

endmodule
