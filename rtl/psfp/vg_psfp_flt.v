// vg_psfp_flt: stream filter table compare (IEEE 802.1Q stream filters), every filter in
// parallel.
//
// Function: filter f matches a frame that has a stream handle when VALID, (ANY_HANDLE or HANDLE
// equal to the frame's handle) and (ANY_PRIO or PRIO equal to the frame's priority). The lowest
// matching index gives the filter, its maximum SDU size, blocking enable, gate, meter and its
// blocked state; no match gives hit 0 and zero fields.
// Latency: combinational (the h1 stage of vg_psfp registers the inputs and the result).
// Handshakes: none.
module vg_psfp_flt #(
  parameter integer FILTERS = 32
) (
  // Table (staging layout, three words per filter) and blocked states
  input  wire [FILTERS*96-1:0] flt_tab,
  input  wire [   FILTERS-1:0] blk_state,
  // Frame fields
  input  wire                  handle_hit,
  input  wire [          15:0] handle,
  input  wire [           2:0] prio,
  // Result
  output wire                  hit,
  output wire [           4:0] index,
  output wire [          13:0] max_sdu,
  output wire                  blk_en,
  output wire                  blocked,
  output wire [           2:0] gate,
  output wire                  gate_en,
  output wire [           3:0] meter,
  output wire                  meter_en
);

  `include "vg_regmap.vh"

  generate
    if (FILTERS < 1 || FILTERS > 32) begin : g_check_filters
      vg_param_error_psfp_flt_filters u_param_error ();
    end
  endgenerate

  wire [FILTERS-1:0] match;
  wire [FILTERS-1:0] first;
  wire [FILTERS-1:0] lower;

  genvar f;
  generate
    for (f = 0; f < FILTERS; f = f + 1) begin : g_flt
      wire [31:0] w0;
      wire        h_ok;
      wire        p_ok;

      assign w0       = flt_tab[f*96+:32];
      assign h_ok     = w0[VG_PSFP_FLT_ANY_HANDLE] || (w0[15:0] == handle);
      assign p_ok     = w0[VG_PSFP_FLT_ANY_PRIO] || (w0[VG_PSFP_FLT_PRIO_LSB+:3] == prio);
      assign match[f] = handle_hit && w0[VG_PSFP_FLT_VALID] && h_ok && p_ok;
    end
  endgenerate

  // Lowest index wins: prefix OR in log2(FILTERS) levels, one-hot first match.
  reg     [FILTERS-1:0] pre;
  integer               s;
  always @* begin
    pre = match;
    for (s = 1; s < FILTERS; s = s * 2) begin
      pre = pre | (pre << s);
    end
  end

  assign lower = pre << 1;
  assign first = match & ~lower;
  assign hit   = |match;

  // AND-OR multiplexers of the first match's index, fields and blocked state.
  reg     [ 4:0] idx_sel;
  reg     [31:0] w1_sel;
  reg     [31:0] w2_sel;
  reg            blk_sel;
  integer        k;
  always @* begin
    idx_sel = 5'd0;
    w1_sel  = 32'd0;
    w2_sel  = 32'd0;
    blk_sel = 1'b0;
    for (k = 0; k < FILTERS; k = k + 1) begin
      idx_sel = idx_sel | ({5{first[k]}} & k[4:0]);
      w1_sel  = w1_sel | ({32{first[k]}} & flt_tab[k*96+32+:32]);
      w2_sel  = w2_sel | ({32{first[k]}} & flt_tab[k*96+64+:32]);
      blk_sel = blk_sel | (first[k] && blk_state[k]);
    end
  end

  assign index    = idx_sel;
  assign max_sdu  = w1_sel[13:0];
  assign blk_en   = w1_sel[VG_PSFP_FLT_BLOCK_EN];
  assign blocked  = blk_sel;
  assign gate     = w2_sel[2:0];
  assign gate_en  = w2_sel[VG_PSFP_FLT_GATE_EN];
  assign meter    = w2_sel[VG_PSFP_FLT_METER_LSB+:4];
  assign meter_en = w2_sel[VG_PSFP_FLT_METER_EN];

endmodule
