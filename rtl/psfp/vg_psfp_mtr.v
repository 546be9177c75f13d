// vg_psfp_mtr: flow meters (MEF 10.3 two-rate three-colour, IEEE 802.1Q flow meters).
//
// Function: one operation per cycle, in order. mr: the meter's configuration is read and
// carried with the operation. m0: the charge answer decides whether the meter is used; elapsed
// time T - T_k (limit 2^30 - 1 ns), T_k written. m1: elapsed time normalized to 16 bits. m2:
// two 16 x 16 products. m3: products shifted to tokens (1/256 octet, saturated). m4: committed
// bucket refill, overflow, green test and charge. m5: excess bucket refill (coupled overflow),
// yellow test and charge, red, MarkAllFramesRed. Each state field is read and written in one
// stage (m0 T_k, m4 B_c, m5 B_e and MarkAllFramesRed), so the next operation in that stage
// sees it; m4 takes a MarkAllFramesRed set by the m5 operation of the same cycle (forwarding).
// A meter write (mtr_wr, then the initialization one cycle later from the written entry) kills
// every operation of that meter in the pipeline in those two cycles: it writes nothing and
// passes. Latency: in_* in cycle c (mr), in_ok in c + 1 (m0), out_* in c + 6 (m5,
// combinational from the m5 registers). Handshakes: none; no back-pressure.
module vg_psfp_mtr #(
  parameter integer METERS = 16,
  parameter integer TAG_W  = 16
) (
  // Clock and datapath reset
  input  wire                  clk,
  input  wire                  rst_n,
  // Configuration: table, write command, MarkAllFramesRed clear
  input  wire [METERS*160-1:0] mtr_tab,
  input  wire                  mtr_wr,
  input  wire [           3:0] mtr_wr_idx,
  input  wire [    METERS-1:0] red_clr,
  // Meter time (ns, free-running)
  input  wire [          63:0] meter_time,
  // Operation (mr stage) and its charge answer (m0 stage)
  input  wire                  in_valid,
  input  wire                  in_use,
  input  wire [           3:0] in_meter,
  input  wire [          13:0] in_len,
  input  wire                  in_dei,
  input  wire [     TAG_W-1:0] in_tag,
  input  wire                  in_ok,
  // Result (m5 stage)
  output wire                  out_valid,
  output wire [     TAG_W-1:0] out_tag,
  output wire                  out_ok,
  output wire                  out_discard,
  output wire                  out_mark,
  // State for the register window
  output wire [    METERS-1:0] red_state,
  output wire [ METERS*32-1:0] bkt_c,
  output wire [ METERS*32-1:0] bkt_e,
  // an operation or an initialization is in the pipeline (idle flag)
  output wire                  busy
);

  `include "vg_regmap.vh"
  `include "vg_psfp_impl.vh"

  localparam integer EW = 92;  // carried entry: CIR, EIR (21 each), CBS, EBS (23 each), flags
  localparam integer AW = 36;  // bucket arithmetic width (signed)
  localparam [63:0] CAP = (64'd1 << VG_PSFP_ELAPSED_W) - 64'd1;
  localparam integer MIW = (METERS > 1) ? $clog2(METERS) : 1;  // meter index width used

  generate
    if (METERS < 1 || METERS > 16) begin : g_check_meters
      vg_param_error_psfp_mtr_meters u_param_error ();
    end
  endgenerate

  // Carry-save sums: a + b + c, a + b + c + 1 (with c inverted: a + b - c), four operands.
  function [AW-1:0] add3;
    input [AW-1:0] a;
    input [AW-1:0] b;
    input [AW-1:0] c;
    input cin;
    reg [AW-1:0] s;
    reg [AW-2:0] cy;
    begin
      s    = a ^ b ^ c;
      cy   = (a[AW-2:0] & b[AW-2:0]) | (a[AW-2:0] & c[AW-2:0]) | (b[AW-2:0] & c[AW-2:0]);
      add3 = s + {cy, cin};
    end
  endfunction

  function [AW-1:0] add4;
    input [AW-1:0] a;
    input [AW-1:0] b;
    input [AW-1:0] c;
    input [AW-1:0] d;
    input cin;
    reg [AW-1:0] s1;
    reg [AW-2:0] c1;
    reg [AW-1:0] c1s;
    begin
      s1   = a ^ b ^ c;
      c1   = (a[AW-2:0] & b[AW-2:0]) | (a[AW-2:0] & c[AW-2:0]) | (b[AW-2:0] & c[AW-2:0]);
      c1s  = {c1, 1'b0};
      add4 = add3(s1, c1s, d, cin);
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Meter write: initialization one cycle after the command, from the written entry
  // -----------------------------------------------------------------------------------------
  reg          init_q;
  reg  [  3:0] init_idx_q;
  wire [159:0] init_ent;
  wire [ 31:0] init_bc;
  wire [ 31:0] init_be;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b0;
      init_idx_q <= 4'd0;
    end else begin
      init_q     <= mtr_wr;
      init_idx_q <= mtr_wr_idx;
    end
  end

  assign init_ent = mtr_tab[init_idx_q[MIW-1:0]*160+:160];
  assign init_bc  = {1'b0, init_ent[86:64], 8'd0};
  assign init_be  = {1'b0, init_ent[118:96], 8'd0};

  // Kill: an operation of a meter being written or initialized in this cycle.
  function kill;
    input [3:0] m;
    begin
      kill = (mtr_wr && (m == mtr_wr_idx)) || (init_q && (m == init_idx_q));
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // mr -> m0
  // -----------------------------------------------------------------------------------------
  reg              v0_q;
  reg  [TAG_W-1:0] tag0_q;
  reg              use0_q;
  reg              kill0_q;
  reg  [      3:0] mtr0_q;
  reg  [     13:0] len0_q;
  reg              dei0_q;
  reg  [   EW-1:0] ent0_q;
  wire [    159:0] ent_mr;
  wire [   EW-1:0] pent_mr;
  wire             unused_ent;

  // Entry fields (staging layout) packed for carrying: CIR, EIR, CBS, EBS, flags.
  assign ent_mr  = mtr_tab[in_meter[MIW-1:0]*160+:160];
  assign pent_mr = {ent_mr[131:128], ent_mr[118:96], ent_mr[86:64], ent_mr[52:32], ent_mr[20:0]};
  assign unused_ent = ^{ent_mr[159:132], ent_mr[127:119], ent_mr[95:87], ent_mr[63:53],
                        ent_mr[31:21], init_ent[159:119], init_ent[95:87], init_ent[63:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v0_q <= 1'b0;
    end else begin
      v0_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      tag0_q  <= in_tag;
      use0_q  <= in_use;
      kill0_q <= kill(in_meter);
      mtr0_q  <= in_meter;
      len0_q  <= in_len;
      dei0_q  <= in_dei;
      ent0_q  <= pent_mr;
    end
  end

  // -----------------------------------------------------------------------------------------
  // m0: use decision, elapsed time, last time written
  // -----------------------------------------------------------------------------------------
  reg  [63:0] tlast_q[0:METERS-1];
  wire        wr0;
  wire [63:0] dt0;
  wire [29:0] dcap0;

  assign wr0   = v0_q && use0_q && in_ok && !kill0_q && !kill(mtr0_q);
  assign dt0   = meter_time - tlast_q[mtr0_q[MIW-1:0]];
  // At or above 2^30 ns the elapsed time is limited (a bit test, no compare chain).
  assign dcap0 = (|dt0[63:VG_PSFP_ELAPSED_W]) ? CAP[29:0] : dt0[29:0];

  reg             v1_q;
  reg             wr1_q;
  reg [TAG_W-1:0] tag1_q;
  reg             ok1_q;
  reg [      3:0] mtr1_q;
  reg [     13:0] len1_q;
  reg             dei1_q;
  reg [   EW-1:0] ent1_q;
  reg [     29:0] dt1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q  <= 1'b0;
      wr1_q <= 1'b0;
    end else begin
      v1_q  <= v0_q;
      wr1_q <= wr0;
    end
  end

  always @(posedge clk) begin
    if (v0_q) begin
      tag1_q <= tag0_q;
      ok1_q  <= in_ok;
      mtr1_q <= mtr0_q;
      len1_q <= len0_q;
      dei1_q <= dei0_q;
      ent1_q <= ent0_q;
      dt1_q  <= dcap0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // m1: normalize the elapsed time to 16 significant bits
  // -----------------------------------------------------------------------------------------
  reg     [ 3:0] sh1;
  wire    [29:0] dsh1;
  wire    [15:0] d1;
  integer        i;

  // Leading one at bit p >= 16: shift by p - 15 (the highest set bit wins).
  always @* begin
    sh1 = 4'd0;
    for (i = VG_PSFP_NORM_W; i < VG_PSFP_ELAPSED_W; i = i + 1) begin
      if (dt1_q[i]) begin
        sh1 = i[3:0] + 4'd1;
      end
    end
  end

  assign dsh1 = dt1_q >> sh1;
  assign d1   = dsh1[15:0];
  wire unused_dsh1;
  assign unused_dsh1 = ^dsh1[29:16];

  reg             v2_q;
  reg             wr2_q;
  reg [TAG_W-1:0] tag2_q;
  reg             ok2_q;
  reg [      3:0] mtr2_q;
  reg [     13:0] len2_q;
  reg             dei2_q;
  reg [   EW-1:0] ent2_q;
  reg [     15:0] d2_q;
  reg [      3:0] sh2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q  <= 1'b0;
      wr2_q <= 1'b0;
    end else begin
      v2_q  <= v1_q;
      wr2_q <= wr1_q && !kill(mtr1_q);
    end
  end

  always @(posedge clk) begin
    if (v1_q) begin
      tag2_q <= tag1_q;
      ok2_q  <= ok1_q;
      mtr2_q <= mtr1_q;
      len2_q <= len1_q;
      dei2_q <= dei1_q;
      ent2_q <= ent1_q;
      d2_q   <= d1;
      sh2_q  <= sh1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // m2: products and net shifts (s + 8 - R_s)
  // -----------------------------------------------------------------------------------------
  wire [31:0] pc2;
  wire [31:0] pe2;
  wire [ 5:0] kc2;
  wire [ 5:0] ke2;

  assign pc2 = d2_q * ent2_q[15:0];
  assign pe2 = d2_q * ent2_q[36:21];
  // Range -23 .. 22: six bits, two's complement.
  assign kc2 = {2'd0, sh2_q} + 6'd8 - {1'd0, ent2_q[20:16]};
  assign ke2 = {2'd0, sh2_q} + 6'd8 - {1'd0, ent2_q[41:37]};

  reg             v3_q;
  reg             wr3_q;
  reg [TAG_W-1:0] tag3_q;
  reg             ok3_q;
  reg [      3:0] mtr3_q;
  reg [     13:0] len3_q;
  reg             dei3_q;
  reg [     49:0] ent3_q;
  reg [     31:0] pc3_q;
  reg [     31:0] pe3_q;
  reg [      5:0] kc3_q;
  reg [      5:0] ke3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_q  <= 1'b0;
      wr3_q <= 1'b0;
    end else begin
      v3_q  <= v2_q;
      wr3_q <= wr2_q && !kill(mtr2_q);
    end
  end

  always @(posedge clk) begin
    if (v2_q) begin
      tag3_q <= tag2_q;
      ok3_q  <= ok2_q;
      mtr3_q <= mtr2_q;
      len3_q <= len2_q;
      dei3_q <= dei2_q;
      ent3_q <= ent2_q[91:42];
      pc3_q  <= pc2;
      pe3_q  <= pe2;
      kc3_q  <= kc2;
      ke3_q  <= ke2;
    end
  end

  // -----------------------------------------------------------------------------------------
  // m3: tokens; bursts minus the frame length
  // -----------------------------------------------------------------------------------------
  function [31:0] tokens;
    input [31:0] p;
    input [5:0] k;
    reg [53:0] wide;
    reg [ 4:0] nk;
    begin
      nk   = 5'd0 - k[4:0];
      wide = {22'd0, p} << k[4:0];
      if (!k[5]) begin
        tokens = (|wide[53:32]) ? 32'hffff_ffff : wide[31:0];
      end else begin
        tokens = p >> nk;
      end
    end
  endfunction

  wire [  31:0] tc3;
  wire [  31:0] te3;
  wire [AW-1:0] cbs3;
  wire [AW-1:0] ebs3;
  wire [AW-1:0] lu3;
  wire [AW-1:0] vcl3;
  wire [AW-1:0] vel3;

  assign tc3  = tokens(pc3_q, kc3_q);
  assign te3  = tokens(pe3_q, ke3_q);
  assign cbs3 = {5'd0, ent3_q[22:0], 8'd0};
  assign ebs3 = {5'd0, ent3_q[45:23], 8'd0};
  assign lu3  = {14'd0, len3_q, 8'd0};
  assign vcl3 = cbs3 - lu3;
  assign vel3 = ebs3 - lu3;

  reg             v4_q;
  reg             wr4_q;
  reg [TAG_W-1:0] tag4_q;
  reg             ok4_q;
  reg [      3:0] mtr4_q;
  reg [     13:0] len4_q;
  reg             dei4_q;
  reg [     49:0] ent4_q;
  reg [     31:0] tc4_q;
  reg [     31:0] te4_q;
  reg [   AW-1:0] vcl4_q;
  reg [   AW-1:0] vel4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4_q  <= 1'b0;
      wr4_q <= 1'b0;
    end else begin
      v4_q  <= v3_q;
      wr4_q <= wr3_q && !kill(mtr3_q);
    end
  end

  always @(posedge clk) begin
    if (v3_q) begin
      tag4_q <= tag3_q;
      ok4_q  <= ok3_q;
      mtr4_q <= mtr3_q;
      len4_q <= len3_q;
      dei4_q <= dei3_q;
      ent4_q <= ent3_q;
      tc4_q  <= tc3;
      te4_q  <= te3;
      vcl4_q <= vcl3;
      vel4_q <= vel3;
    end
  end

  // m5 stage registers (the m4 forwarding compares with the m5 operation).
  reg               v5_q;
  reg               wr5_q;
  reg  [ TAG_W-1:0] tag5_q;
  reg               ok5_q;
  reg  [       3:0] mtr5_q;
  reg  [      13:0] len5_q;
  reg  [      25:0] ent5_q;
  reg  [      31:0] te5_q;
  reg  [    AW-1:0] vel5_q;
  reg               green5_q;
  reg  [      31:0] ovf5_q;

  // -----------------------------------------------------------------------------------------
  // m4: committed bucket (read, refill, overflow, green test, charge, write in this stage)
  // -----------------------------------------------------------------------------------------
  reg  [      31:0] bc_q     [0:METERS-1];
  reg  [      31:0] be_q     [0:METERS-1];
  reg  [METERS-1:0] red_q;
  wire [    AW-1:0] bc4;
  wire [    AW-1:0] tcw4;
  wire [    AW-1:0] cbs4;
  wire [    AW-1:0] lu4;
  wire [      31:0] x4;
  wire [    AW-1:0] y4;
  wire [    AW-1:0] u4;
  wire              full4;
  wire              gok4;
  wire              cok4;
  wire              red_now4;
  wire              wr4;
  wire              green4;
  wire [      31:0] bcr4;
  wire [      31:0] bcn4;
  wire [      31:0] ovf4;
  wire              set_red5;

  assign bc4      = {4'd0, bc_q[mtr4_q[MIW-1:0]]};
  assign tcw4     = {4'd0, tc4_q};
  assign cbs4     = {5'd0, ent4_q[22:0], 8'd0};
  assign lu4      = {14'd0, len4_q, 8'd0};
  // Used only below CBS (not full), where the sum fits 32 bits.
  assign x4       = bc_q[mtr4_q[MIW-1:0]] + tc4_q;
  assign y4       = add3(bc4, tcw4, ~cbs4, 1'b1);
  assign u4       = add3(bc4, tcw4, ~lu4, 1'b1);
  assign full4    = !y4[AW-1];
  assign gok4     = full4 ? !vcl4_q[AW-1] : !u4[AW-1];
  // Colour-aware: a frame with DEI set arrives yellow and is not tested for green.
  assign cok4     = !ent4_q[47] || !dei4_q;
  // MarkAllFramesRed of this meter, including a set by the m5 operation of this cycle.
  assign red_now4 = red_q[mtr4_q[MIW-1:0]] || (set_red5 && (mtr5_q == mtr4_q));
  assign wr4      = wr4_q && !kill(mtr4_q);
  assign green4   = wr4 && cok4 && !red_now4 && gok4;
  assign bcr4     = full4 ? cbs4[31:0] : x4;
  assign bcn4     = green4 ? (full4 ? vcl4_q[31:0] : u4[31:0]) : bcr4;
  assign ovf4     = !full4 ? 32'd0 : (|y4[AW-1:32]) ? 32'hffff_ffff : y4[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5_q  <= 1'b0;
      wr5_q <= 1'b0;
    end else begin
      v5_q  <= v4_q;
      wr5_q <= wr4;
    end
  end

  always @(posedge clk) begin
    if (v4_q) begin
      tag5_q   <= tag4_q;
      ok5_q    <= ok4_q;
      mtr5_q   <= mtr4_q;
      len5_q   <= len4_q;
      ent5_q   <= {ent4_q[49:48], ent4_q[46:23]};
      te5_q    <= te4_q;
      vel5_q   <= vel4_q;
      green5_q <= green4;
      ovf5_q   <= ovf4;
    end
  end

  // -----------------------------------------------------------------------------------------
  // m5: excess bucket (read, refill with the coupled overflow, yellow test, charge), colour
  // -----------------------------------------------------------------------------------------
  wire [AW-1:0] be5;
  wire [AW-1:0] tew5;
  wire [AW-1:0] ovw5;
  wire [AW-1:0] ebs5;
  wire [AW-1:0] lu5;
  wire [AW-1:0] z5;
  wire [AW-1:0] wz5;
  wire [AW-1:0] zl5;
  wire          full5;
  wire          yok5;
  wire          wr5;
  wire          yellow5;
  wire          red5;
  wire [  31:0] bern5;
  wire [  31:0] ben5;

  assign be5     = {4'd0, be_q[mtr5_q[MIW-1:0]]};
  assign tew5    = {4'd0, te5_q};
  assign ovw5    = ent5_q[23] ? {4'd0, ovf5_q} : {AW{1'b0}};
  assign ebs5    = {5'd0, ent5_q[22:0], 8'd0};
  assign lu5     = {14'd0, len5_q, 8'd0};
  assign z5      = add3(be5, tew5, ovw5, 1'b0);
  assign wz5     = add4(be5, tew5, ovw5, ~ebs5, 1'b1);
  assign zl5     = add4(be5, tew5, ovw5, ~lu5, 1'b1);
  assign full5   = !wz5[AW-1];
  assign yok5    = full5 ? !vel5_q[AW-1] : !zl5[AW-1];
  assign wr5     = wr5_q && !kill(mtr5_q);
  assign yellow5 = wr5 && !green5_q && !red_q[mtr5_q[MIW-1:0]] && yok5;
  assign red5    = wr5 && !green5_q && !yellow5;
  assign bern5   = full5 ? ebs5[31:0] : z5[31:0];
  assign ben5    = yellow5 ? (full5 ? vel5_q[31:0] : zl5[31:0]) : bern5;
  assign set_red5 = red5 && ent5_q[25];
  // Used only below EBS (not full), where the sum fits 32 bits.
  wire unused_z5;
  assign unused_z5 = ^z5[AW-1:32];

  // -----------------------------------------------------------------------------------------
  // State writes: initialization, then the operations' stages (a killed operation writes
  // nothing, so the two never meet on one meter)
  // -----------------------------------------------------------------------------------------
  genvar m;
  generate
    for (m = 0; m < METERS; m = m + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tlast_q[m] <= 64'd0;
        end else if (init_q && (init_idx_q == m)) begin
          tlast_q[m] <= meter_time;
        end else if (wr0 && (mtr0_q == m)) begin
          tlast_q[m] <= meter_time;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bc_q[m] <= 32'd0;
        end else if (init_q && (init_idx_q == m)) begin
          bc_q[m] <= init_bc;
        end else if (wr4 && (mtr4_q == m)) begin
          bc_q[m] <= bcn4;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          be_q[m] <= 32'd0;
        end else if (init_q && (init_idx_q == m)) begin
          be_q[m] <= init_be;
        end else if (wr5 && (mtr5_q == m)) begin
          be_q[m] <= ben5;
        end
      end

      // A set by a red frame wins over a clear of the same cycle.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          red_q[m] <= 1'b0;
        end else if (set_red5 && (mtr5_q == m)) begin
          red_q[m] <= 1'b1;
        end else if (red_clr[m] || (init_q && (init_idx_q == m))) begin
          red_q[m] <= 1'b0;
        end
      end

      assign bkt_c[m*32+:32] = bc_q[m];
      assign bkt_e[m*32+:32] = be_q[m];
    end
  endgenerate

  assign red_state   = red_q;
  assign out_valid   = v5_q;
  assign out_tag     = tag5_q;
  assign out_ok      = ok5_q;
  assign out_discard = red5 || (yellow5 && ent5_q[24]);
  assign out_mark    = yellow5 && !ent5_q[24];
  assign busy        = v0_q || v1_q || v2_q || v3_q || v4_q || v5_q || init_q;

endmodule
