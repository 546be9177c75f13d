// vg_rxcls_cls: RX classifier front end: input register, address filter, VLAN class, delay line.
//
// Function: s0 registers every RX MAC word and marks word 0 and word 1 of each context's frame.
// Word 0 (DA): 16 parallel unicast compares and two partial CRC-32 values over DA octets 0..2
// and 3..5 (s0), their combination into the multicast hash bin (s1), the hash bit lookup and
// the accept decision (s2). Word 1: Ethertype 0x8100 / 0x88A8 and PCP, Ethertype 0x8808 (MAC
// control) (s0), PCP map or default class, clamped to NUM_CLASSES - 1 (s1), carried through
// s2. Results land in per-context result registers at the end of s2. VG_RXC_PSFP_STAGES
// registers ahead of s0 give psfp its decision time: in s2 of word 1 the class takes the
// psfp IPV (through the PCP map) and the start discard is latched with it; an eof word takes
// the psfp end result of its context when it enters d3.
// Latency: a word on rxm_* in cycle t is on the dl_* outputs in cycle t + 10 (six registers,
// s0 and three delay registers); its filter result (word 0) or class (word 1) is in the result
// registers from cycle t + 10 on, until the same context's next frame overwrites them.
// Handshakes: none; one word per cycle, no back-pressure.
module vg_rxcls_cls #(
  parameter NUM_CLASSES = 8
) (
  // Clock and datapath reset
  input  wire         clk,
  input  wire         rst_n,
  // RX MAC word stream
  input  wire         rxm_valid,
  input  wire [ 63:0] rxm_data,
  input  wire [  3:0] rxm_nbytes,
  input  wire         rxm_sof,
  input  wire         rxm_eof,
  input  wire         rxm_pmac,
  input  wire [ 15:0] rxm_status,
  input  wire [ 79:0] rxm_ts,
  // Configuration (register window levels)
  input  wire         cfg_promisc,
  input  wire         cfg_bcast_en,
  input  wire         cfg_mcast_all,
  input  wire [  2:0] cfg_def_class,
  input  wire [ 23:0] cfg_pcp_map,
  input  wire [767:0] cfg_uc_da,
  input  wire [ 15:0] cfg_uc_valid,
  input  wire [255:0] cfg_mc_hash,
  // psfp results per context (start: read in s2 of word 1, end: when the eof enters d3)
  input  wire [  1:0] psf_hdr_drop,
  input  wire [  1:0] psf_hdr_ipv_valid,
  input  wire [  5:0] psf_hdr_ipv,
  input  wire [  1:0] psf_eof_drop,
  input  wire [  1:0] psf_eof_yellow,
  // Delayed word stream to the write contexts
  output wire         dl_valid,
  output wire         dl_pmac,
  output wire         dl_sof,
  output wire         dl_eof,
  output wire [ 63:0] dl_data,
  output wire [  3:0] dl_nbytes,
  output wire [ 15:0] dl_status,
  output wire [ 79:0] dl_ts,
  output wire         dl_psf_drop,
  output wire         dl_psf_yellow,
  // Result registers, one per context (index 0 express, 1 preemptable)
  output wire [  1:0] res_accept,
  output wire [  3:0] res_match,
  output wire [  5:0] res_class,
  output wire [  1:0] res_vlan,
  output wire [  1:0] res_ctl,
  output wire [  1:0] res_psf_drop,
  // a word is in the stages (idle flag)
  output wire         busy
);

  `include "vg_sideband.vh"
  `include "vg_mac.vh"
  `include "vg_rxcls_impl.vh"

  localparam integer UC_N = 16;
  localparam integer DW = 64 + 4 + 1 + 1 + 1 + 16 + 80;  // delay line word: data .. ts
  localparam integer NCM1 = NUM_CLASSES - 1;
  localparam [2:0] CLASS_MAX = NCM1[2:0];
  localparam [1:0] IDX_W0 = 2'd0;
  localparam [1:0] IDX_W1 = 2'd1;
  localparam [1:0] IDX_LATER = 2'd2;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_num_classes
      vg_param_error_rxcls_cls_num_classes u_param_error ();
    end
  endgenerate

  // CRC-32 as the FCS over 48 bits, bit 0 first (reflected), no final inversion; the low
  // VG_RXC_HASH_W bits of the register are returned (the rest is not needed for the bin).
  function [VG_RXC_HASH_W-1:0] crc48;
    input [31:0] init;
    input [47:0] d;
    integer        i;
    reg     [31:0] c;
    begin
      c = init;
      for (i = 0; i < 48; i = i + 1) begin
        if (c[0] ^ d[i]) begin
          c = (c >> 1) ^ VG_RXC_CRC_POLY_REFL;
        end else begin
          c = c >> 1;
        end
      end
      crc48 = c[VG_RXC_HASH_W-1:0];
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // psfp stages ahead of s0: the RX MAC word stream delayed by VG_RXC_PSFP_STAGES cycles
  // -----------------------------------------------------------------------------------------
  localparam integer PS = VG_RXC_PSFP_STAGES;
  reg     [PS-1:0] pv_q;
  reg     [DW-1:0] pword_q [0:PS-1];
  wire             x_valid;
  wire    [DW-1:0] x_word;
  wire             x_sof;
  wire             x_pmac;
  integer          p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_q <= {PS{1'b0}};
    end else begin
      pv_q <= {pv_q[PS-2:0], rxm_valid};
    end
  end

  always @(posedge clk) begin
    if (rxm_valid) begin
      pword_q[0] <= {rxm_ts, rxm_status, rxm_pmac, rxm_eof, rxm_sof, rxm_nbytes, rxm_data};
    end
    for (p = 1; p < PS; p = p + 1) begin
      if (pv_q[p-1]) begin
        pword_q[p] <= pword_q[p-1];
      end
    end
  end

  assign x_valid = pv_q[PS-1];
  assign x_word  = pword_q[PS-1];
  assign x_sof   = x_word[68];
  assign x_pmac  = x_word[70];

  // -----------------------------------------------------------------------------------------
  // Per-context word index and s0 input register
  // -----------------------------------------------------------------------------------------
  reg  [   1:0] widx_q    [0:1];
  wire [   1:0] widx_cur;
  wire [   1:0] widx_next;
  wire [   1:0] widx_en;
  reg           valid_s0;
  reg           w0_s0;
  reg           w1_s0;
  wire          w0_in;
  wire          w1_in;
  reg  [DW-1:0] word_s0;

  assign widx_cur   = x_sof ? IDX_W0 : widx_q[x_pmac];
  assign widx_next  = (widx_cur == IDX_LATER) ? IDX_LATER : widx_cur + 2'd1;
  assign widx_en[0] = x_valid && !x_pmac;
  assign widx_en[1] = x_valid && x_pmac;
  assign w0_in      = x_valid && (widx_cur == IDX_W0);
  assign w1_in      = x_valid && (widx_cur == IDX_W1);

  genvar x;
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_widx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          widx_q[x] <= IDX_LATER;
        end else if (widx_en[x]) begin
          widx_q[x] <= widx_next;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      w0_s0    <= 1'b0;
      w1_s0    <= 1'b0;
    end else begin
      valid_s0 <= x_valid;
      w0_s0    <= w0_in;
      w1_s0    <= w1_in;
    end
  end

  always @(posedge clk) begin
    if (x_valid) begin
      word_s0 <= x_word;
    end
  end

  // -----------------------------------------------------------------------------------------
  // s0: compares, partial CRCs, tag parse
  // -----------------------------------------------------------------------------------------
  wire [             47:0] da_s0;
  wire [             15:0] etype_s0;
  wire [             15:0] uc_hit_s0;
  wire [VG_RXC_HASH_W-1:0] crc_a_s0;
  wire [VG_RXC_HASH_W-1:0] crc_b_s0;
  wire                     pmac_s0;
  wire                     bcast_s0;
  wire                     mcast_s0;
  wire                     tagged_s0;
  wire                     ctl_s0;
  wire [              2:0] pcp_s0;
  wire                     ctx_en_s0;
  genvar e;

  assign da_s0    = word_s0[47:0];
  // Octet 12 is the high Ethertype octet, octet 13 the low one; octet 14 holds the PCP.
  assign etype_s0 = {word_s0[39:32], word_s0[47:40]};
  assign pmac_s0  = word_s0[70];
  assign crc_a_s0 = crc48(32'hffff_ffff, {24'd0, da_s0[23:0]});
  assign crc_b_s0 = crc48(32'h0000_0000, {da_s0[47:24], 24'd0});
  assign bcast_s0  = &da_s0;
  assign mcast_s0  = da_s0[0];
  assign tagged_s0 = (etype_s0 == VG_ETH_VLAN) || (etype_s0 == VG_ETH_SVLAN);
  assign ctl_s0    = (etype_s0 == VG_ETH_MAC_CTRL);
  assign pcp_s0    = word_s0[55:53];
  assign ctx_en_s0 = w0_s0 || w1_s0;

  generate
    for (e = 0; e < UC_N; e = e + 1) begin : g_uc
      assign uc_hit_s0[e] = cfg_uc_valid[e] && (cfg_uc_da[e*48+:48] == da_s0);
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // s1 registers
  // -----------------------------------------------------------------------------------------
  reg                     w0_s1;
  reg                     w1_s1;
  reg                     ctx_s1;
  reg [             15:0] uc_hit_s1;
  reg [VG_RXC_HASH_W-1:0] crc_a_s1;
  reg [VG_RXC_HASH_W-1:0] crc_b_s1;
  reg                     bcast_s1;
  reg                     mcast_s1;
  reg                     tagged_s1;
  reg                     ctl_s1;
  reg [              2:0] pcp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_s1 <= 1'b0;
      w1_s1 <= 1'b0;
    end else begin
      w0_s1 <= w0_s0;
      w1_s1 <= w1_s0;
    end
  end

  always @(posedge clk) begin
    if (ctx_en_s0) begin
      ctx_s1 <= pmac_s0;
    end
    if (w0_s0) begin
      uc_hit_s1 <= uc_hit_s0;
      crc_a_s1  <= crc_a_s0;
      crc_b_s1  <= crc_b_s0;
      bcast_s1  <= bcast_s0;
      mcast_s1  <= mcast_s0;
    end
    if (w1_s0) begin
      tagged_s1 <= tagged_s0;
      ctl_s1    <= ctl_s0;
      pcp_s1    <= pcp_s0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // s1: hash bin, class
  // -----------------------------------------------------------------------------------------
  wire [VG_RXC_HASH_W-1:0] bin_s1;
  wire [              2:0] class_raw_s1;
  wire [              2:0] class_s1;
  wire                     uc_any_s1;
  wire                     ctx_en_s1;

  assign bin_s1       = ~(crc_a_s1 ^ crc_b_s1);
  assign uc_any_s1    = |uc_hit_s1;
  assign ctx_en_s1    = w0_s1 || w1_s1;
  assign class_raw_s1 = tagged_s1 ? cfg_pcp_map[pcp_s1*3+:3] : cfg_def_class;
  generate
    if (NUM_CLASSES < 8) begin : g_clamp
      assign class_s1 = (class_raw_s1 > CLASS_MAX) ? CLASS_MAX : class_raw_s1;
    end else begin : g_no_clamp
      assign class_s1 = class_raw_s1;
    end
  endgenerate

  // s2 registers.
  reg                     w0_s2;
  reg                     w1_s2;
  reg                     ctx_s2;
  reg                     uc_any_s2;
  reg [VG_RXC_HASH_W-1:0] bin_s2;
  reg                     bcast_s2;
  reg                     mcast_s2;
  reg                     tagged_s2;
  reg                     ctl_s2;
  reg [              2:0] class_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_s2 <= 1'b0;
      w1_s2 <= 1'b0;
    end else begin
      w0_s2 <= w0_s1;
      w1_s2 <= w1_s1;
    end
  end

  always @(posedge clk) begin
    if (ctx_en_s1) begin
      ctx_s2 <= ctx_s1;
    end
    if (w0_s1) begin
      uc_any_s2 <= uc_any_s1;
      bin_s2    <= bin_s1;
      bcast_s2  <= bcast_s1;
      mcast_s2  <= mcast_s1;
    end
    if (w1_s1) begin
      tagged_s2 <= tagged_s1;
      ctl_s2    <= ctl_s1;
      class_s2  <= class_s1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // s2: hash lookup and accept decision
  // -----------------------------------------------------------------------------------------
  wire       mc_hit_s2;
  wire       acc_bcast_s2;
  wire       acc_ucast_s2;
  wire       acc_mcast_s2;
  wire       accept_s2;
  reg  [1:0] match_s2;

  assign mc_hit_s2    = cfg_mc_hash[bin_s2];
  assign acc_bcast_s2 = bcast_s2 && cfg_bcast_en;
  assign acc_ucast_s2 = !mcast_s2 && uc_any_s2;
  assign acc_mcast_s2 = mcast_s2 && !bcast_s2 && (mc_hit_s2 || cfg_mcast_all);
  assign accept_s2    = acc_bcast_s2 || acc_ucast_s2 || acc_mcast_s2 || cfg_promisc;

  always @* begin
    if (acc_bcast_s2) begin
      match_s2 = VG_MATCH_BCAST;
    end else if (acc_ucast_s2) begin
      match_s2 = VG_MATCH_UCAST;
    end else if (acc_mcast_s2) begin
      match_s2 = VG_MATCH_MCAST;
    end else begin
      match_s2 = VG_MATCH_PROMISC;
    end
  end

  // psfp IPV class override: the IPV through the PCP map, clamped, for the context in s2.
  wire [2:0] ipv_s2;
  wire [2:0] ipv_raw_s2;
  wire [2:0] ipv_cls_s2;
  wire [2:0] class_fin_s2;

  assign ipv_s2       = psf_hdr_ipv[ctx_s2*3+:3];
  assign ipv_raw_s2   = cfg_pcp_map[ipv_s2*3+:3];
  generate
    if (NUM_CLASSES < 8) begin : g_ipv_clamp
      assign ipv_cls_s2 = (ipv_raw_s2 > CLASS_MAX) ? CLASS_MAX : ipv_raw_s2;
    end else begin : g_ipv_no_clamp
      assign ipv_cls_s2 = ipv_raw_s2;
    end
  endgenerate
  assign class_fin_s2 = psf_hdr_ipv_valid[ctx_s2] ? ipv_cls_s2 : class_s2;

  // Result registers per context: word 0 writes the filter result, word 1 the class.
  reg [1:0] res_accept_q;
  reg [3:0] res_match_q;
  reg [5:0] res_class_q;
  reg [1:0] res_vlan_q;
  reg [1:0] res_ctl_q;
  reg [1:0] res_psf_q;

  generate
    for (x = 0; x < 2; x = x + 1) begin : g_res
      wire res_w0_en;
      wire res_w1_en;

      assign res_w0_en = w0_s2 && (ctx_s2 == x);
      assign res_w1_en = w1_s2 && (ctx_s2 == x);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_accept_q[x]     <= 1'b0;
          res_match_q[x*2+:2] <= 2'd0;
        end else if (res_w0_en) begin
          res_accept_q[x]     <= accept_s2;
          res_match_q[x*2+:2] <= match_s2;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_class_q[x*3+:3] <= 3'd0;
          res_vlan_q[x]       <= 1'b0;
          res_ctl_q[x]        <= 1'b0;
          res_psf_q[x]        <= 1'b0;
        end else if (res_w1_en) begin
          res_class_q[x*3+:3] <= class_fin_s2;
          res_vlan_q[x]       <= tagged_s2;
          res_ctl_q[x]        <= ctl_s2;
          res_psf_q[x]        <= psf_hdr_drop[ctx_s2];
        end
      end
    end
  endgenerate

  assign res_accept = res_accept_q;
  assign res_match  = res_match_q;
  assign res_class  = res_class_q;
  assign res_vlan   = res_vlan_q;
  assign res_ctl    = res_ctl_q;
  assign res_psf_drop = res_psf_q;

  // -----------------------------------------------------------------------------------------
  // Delay line: three registers after s0
  // -----------------------------------------------------------------------------------------
  reg     [VG_RXC_DELAY_STAGES-1:0] dvalid_q;
  wire    [VG_RXC_DELAY_STAGES-1:0] dvalid_d;
  reg     [                 DW-1:0] dword_q  [0:VG_RXC_DELAY_STAGES-1];
  integer                           k;

  assign dvalid_d = {dvalid_q[VG_RXC_DELAY_STAGES-2:0], valid_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dvalid_q <= {VG_RXC_DELAY_STAGES{1'b0}};
    end else begin
      dvalid_q <= dvalid_d;
    end
  end

  always @(posedge clk) begin
    if (valid_s0) begin
      dword_q[0] <= word_s0;
    end
    for (k = 1; k < VG_RXC_DELAY_STAGES; k = k + 1) begin
      if (dvalid_q[k-1]) begin
        dword_q[k] <= dword_q[k-1];
      end
    end
  end

  // psfp end result of the eof word's context, taken as the word enters the last register.
  localparam integer DLAST = VG_RXC_DELAY_STAGES - 1;
  reg  dpsf_drop_q;
  reg  dpsf_yel_q;
  wire d2_eof;
  wire d2_pmac;

  assign d2_eof  = dword_q[DLAST-1][69];
  assign d2_pmac = dword_q[DLAST-1][70];

  always @(posedge clk) begin
    if (dvalid_q[DLAST-1]) begin
      dpsf_drop_q <= d2_eof && psf_eof_drop[d2_pmac];
      dpsf_yel_q  <= d2_eof && psf_eof_yellow[d2_pmac];
    end
  end

  assign dl_psf_drop   = dpsf_drop_q;
  assign dl_psf_yellow = dpsf_yel_q;
  assign dl_valid  = dvalid_q[VG_RXC_DELAY_STAGES-1];
  assign dl_data   = dword_q[VG_RXC_DELAY_STAGES-1][63:0];
  assign dl_nbytes = dword_q[VG_RXC_DELAY_STAGES-1][67:64];
  assign dl_sof    = dword_q[VG_RXC_DELAY_STAGES-1][68];
  assign dl_eof    = dword_q[VG_RXC_DELAY_STAGES-1][69];
  assign dl_pmac   = dword_q[VG_RXC_DELAY_STAGES-1][70];
  assign dl_status = dword_q[VG_RXC_DELAY_STAGES-1][86:71];
  assign dl_ts     = dword_q[VG_RXC_DELAY_STAGES-1][166:87];
  assign busy      = (|pv_q) || valid_s0 || (|dvalid_q);

endmodule
