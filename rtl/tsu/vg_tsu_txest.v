// vg_tsu_txest: egress estimate for the word in the framer's PTP stage, every cycle, and the
// push count and gearbox phase prediction it needs (doc/uarch/tsu.rst, "TX egress estimate").
//
// Function: E1 samples the time, ptx_fifo_level and the predicted slot for the word that
// will be in the PTP stage six cycles later, counted as if no column enable came in between
// (n0 = level + L + 2, k0 = k_base + push count + L + 2); vg_tsu_txcalc adds the column
// enables of those six cycles as block times in the cycle each is known. The push count
// counts FIFO writes (ptx_col_en cycles once the two encoder stages hold a word after the
// datapath reset); k_base = slot - push index of the last marked block whose phase record
// has returned, 0 after the datapath reset (pcs_tx reads the first block in slot 0). At 10G
// the level is referenced to the last pop it shows: a pop appears as a level that is lower
// than the last one plus the last push, and its age in cycles sets the time offset (H = 2 age
// + 7 half cycles); at 25G the level is taken as a free sample (H = 6).
// Latency: the output register loaded at the edge that starts cycle t describes the word in
// the PTP stage in cycle t, from the inputs of cycle t - 6.
// Handshakes: rec_upd is a one-cycle pulse with rec_k and rec_pidx.
module vg_tsu_txest #(
  parameter integer LEAD = 3  // column enables from the PTP stage to txfr_xgd
) (
  input  wire        clk,
  input  wire        rst_n,           // datapath reset
  input  wire        speed_25g,
  input  wire        fec_en,          // PTX_CTRL.FEC_EN (quasi-static)
  input  wire [23:0] egress_lat,
  // time
  input  wire [47:0] time_sec,
  input  wire [29:0] time_ns,
  input  wire [15:0] time_fns,
  // TX line section
  input  wire        ptx_col_en,
  input  wire [ 5:0] ptx_fifo_level,
  // FIFO writes
  output wire        push,            // a block is written at the edge ending this cycle
  output wire [ 4:0] push_idx,        // its index (mod 32)
  // phase records of marked blocks
  input  wire        rec_upd,
  input  wire [ 4:0] rec_k,
  input  wire [ 4:0] rec_pidx,
  // estimate
  output wire [47:0] est_sec,
  output wire [29:0] est_ns,
  output wire [15:0] est_fns
);

  `include "vg_tsu_impl.vh"

  generate
    if (LEAD < 1 || LEAD > 8 || VG_TSU_TX_PUSH_ENS != 3 || VG_TSU_EST_STAGES != 6)
    begin : g_check_lead
      vg_param_error_tsu_txest_lead u_param_error ();
    end
  endgenerate

  // Blocks still to be written ahead of the word in the PTP stage: L + 2.
  localparam integer AHEAD_I = LEAD + VG_TSU_TX_PUSH_ENS - 1;
  localparam [6:0] AHEAD = AHEAD_I[6:0];

  // ---------------------------------------------------------------------------------------
  // FIFO writes: the encoder's S0 and S1 valid bits, mirrored.
  // ---------------------------------------------------------------------------------------
  reg       s0_v_q;
  reg       s1_v_q;
  reg [4:0] pcnt_q;
  reg [4:0] kbase_q;

  assign push     = ptx_col_en && s1_v_q;
  assign push_idx = pcnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_v_q  <= 1'b0;
      s1_v_q  <= 1'b0;
      pcnt_q  <= 5'd0;
      kbase_q <= 5'd0;
    end else begin
      if (ptx_col_en) begin
        s0_v_q <= 1'b1;
        s1_v_q <= s0_v_q;
      end
      if (push) begin
        pcnt_q <= pcnt_q + 5'd1;
      end
      if (rec_upd) begin
        kbase_q <= rec_k - rec_pidx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // E1: sample.
  // ---------------------------------------------------------------------------------------
  reg  [47:0] sec1_q;
  reg  [29:0] ns1_q;
  reg  [15:0] fns1_q;
  reg  [ 6:0] n1_q;
  reg  [ 4:0] k1_q;
  reg  [ 7:0] h1_q;
  reg         v1_q;

  // Pops shown by the level: level(u-1) + push(u-1) - level(u), zero or one at 10G (where
  // the reference is used). The age saturates: more than a few cycles without a pop at 10G
  // means the PMA side inserts idles, which no estimate sees.
  reg  [ 5:0] lvl_prev_q;
  reg         push_prev_q;
  reg  [ 2:0] age_q;
  wire [ 5:0] lvl_exp = lvl_prev_q + {5'd0, push_prev_q};
  wire        pop_seen = (lvl_exp != ptx_fifo_level);
  wire [ 2:0] age_now = pop_seen ? 3'd0 : age_q;
  wire [ 7:0] h_pop = {4'd0, age_now, 1'b0} + VG_TSU_TX_H_POP[7:0];
  wire [ 7:0] h_next = speed_25g ? VG_TSU_TX_H_FREE[7:0] : h_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_prev_q  <= 6'd0;
      push_prev_q <= 1'b0;
      age_q       <= 3'd0;
    end else begin
      lvl_prev_q  <= ptx_fifo_level;
      push_prev_q <= push;
      if (pop_seen) begin
        age_q <= 3'd1;
      end else if (age_q != 3'd7) begin
        age_q <= age_q + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    sec1_q <= time_sec;
    ns1_q  <= time_ns;
    fns1_q <= time_fns;
    n1_q   <= {1'b0, ptx_fifo_level} + AHEAD;
    k1_q   <= kbase_q + pcnt_q + AHEAD[4:0];
    h1_q   <= h_next;
  end

  // ---------------------------------------------------------------------------------------
  // Column enables of the six cycles t-6 .. t-1: c1 counts t-6 .. t-4 (three delayed copies,
  // in cycle t-3), the enable of t-3 is registered for t-2 (c2r), the enables of t-2 and t-1
  // are the live ones (c2, c3), which only select between precomputed sums.
  // ---------------------------------------------------------------------------------------
  reg [2:0] ce_d_q;  // [0]: one cycle ago
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_d_q <= 3'd0;
    end else begin
      ce_d_q <= {ce_d_q[1:0], ptx_col_en};
    end
  end
  wire [1:0] c1_w = {1'b0, ce_d_q[0]} + {1'b0, ce_d_q[1]} + {1'b0, ce_d_q[2]};

  wire       v_unused;
  wire       tag_unused;

  vg_tsu_txcalc #(
    .REC(0),
    .RND(0),
    .TW (1)
  ) u_calc (
    .clk       (clk),
    .rst_n     (rst_n),
    .speed_25g (speed_25g),
    .fec       (fec_en),
    .egress_lat(egress_lat),
    .v_in      (v1_q),
    .tag_in    (1'b0),
    .sec_in    (sec1_q),
    .ns_in     (ns1_q),
    .fns_in    (fns1_q),
    .n_in      (n1_q),
    .k_in      (k1_q),
    .h_in      (h1_q),
    .c1        (c1_w),
    .c2r       (ce_d_q[0]),
    .c2        (ptx_col_en),
    .c3        (ptx_col_en),
    .v_out     (v_unused),
    .tag_out   (tag_unused),
    .sec_out   (est_sec),
    .ns_out    (est_ns),
    .fns_out   (est_fns)
  );

  wire unused_w = &{1'b0, v_unused, tag_unused};

endmodule
