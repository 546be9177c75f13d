// vg_psfp_regs: psfp register window, offsets 0x000..0x7FF (unit page, "Register map").
//
// Function: PSFP_CTRL, the staging registers, the identification, filter and meter tables
// (flops, one entry per write command, copied whole in one cycle), the read commands and their
// read-back registers, the blocked state per filter (set by the end decisions, cleared by
// PSFP_FLT_BLOCK or a filter write) and the MarkAllFramesRed clear. Tables and staging are on
// the register reset rst_n, the blocked state on the datapath reset dp_rst_n. PSFP_CTRL and
// the write commands answer a write with error while rb_lock; an index at or above the table
// size and an undefined offset answer with error; an access with error changes no state.
// Latency: rb_req in cycle t is registered; write, commands and read multiplexer work in cycle
// t + 1 (the bus holds address and data) and psf_rb_ack is high in cycle t + 2. A table entry
// written by a command is seen by the decision stages from cycle t + 2 on.
// Handshakes: one access at a time (core register bus).
module vg_psfp_regs #(
  parameter integer SID_ENTRIES = 32,
  parameter integer FILTERS     = 32,
  parameter integer METERS      = 16,
  parameter integer GATES       = 8
) (
  // Clock, register reset and datapath reset
  input  wire                      clk,
  input  wire                      rst_n,
  input  wire                      dp_rst_n,
  // Core register bus (requests of offsets 0x000..0x7FF only)
  input  wire                      rb_req,
  input  wire                      rb_wr,
  input  wire [              11:0] rb_addr,
  input  wire [              31:0] rb_wdata,
  input  wire                      rb_lock,
  output wire                      rg_rb_ack,
  output wire [              31:0] rg_rb_rdata,
  output wire                      rg_rb_err,
  // Control
  output wire                      cfg_en,
  output wire [               2:0] cfg_def_prio,
  // Tables: three words per identification entry and filter, five per meter (staging layout)
  output wire [SID_ENTRIES*96-1:0] sid_tab,
  output wire [    FILTERS*96-1:0] flt_tab,
  output wire [    METERS*160-1:0] mtr_tab,
  // Filter blocked state: set by the end decisions (one-hot), level out
  input  wire [       FILTERS-1:0] blk_set,
  output wire [       FILTERS-1:0] blk_state,
  // Meter write (one cycle, with index), MarkAllFramesRed clear, state for read-back
  output wire                      mtr_wr,
  output wire [               3:0] mtr_wr_idx,
  output wire [        METERS-1:0] red_clr,
  input  wire [        METERS-1:0] red_state,
  input  wire [     METERS*32-1:0] bkt_c,
  input  wire [     METERS*32-1:0] bkt_e,
  // A register access is being served (idle flag)
  output wire                      busy
);

  `include "vg_regmap.vh"

  // Writable bits of each register (reserved bits read 0).
  localparam [31:0] M_CTRL = 32'h0000_000f;
  localparam [31:0] M_SID0 = 32'hffff_ffff;
  localparam [31:0] M_SID1 = 32'h8007_ffff;
  localparam [31:0] M_SID2 = 32'hffff_0fff;
  localparam [31:0] M_FLT0 = 32'h801f_ffff;
  localparam [31:0] M_FLT1 = 32'h0001_3fff;
  localparam [31:0] M_FLT2 = 32'h0000_8f87;
  localparam [31:0] M_RATE = 32'h001f_ffff;
  localparam [31:0] M_BURST = 32'h007f_ffff;
  localparam [31:0] M_MFLG = 32'h0000_000f;
  localparam [31:0] INFO = {GATES[7:0], METERS[7:0], FILTERS[7:0], SID_ENTRIES[7:0]};
  localparam [9:0] WI_CTRL = VG_PSFP_CTRL[11:2];
  localparam [9:0] WI_INFO = VG_PSFP_INFO[11:2];
  localparam [9:0] WI_BLK = VG_PSFP_FLT_BLOCK[11:2];
  localparam [9:0] WI_RED = VG_PSFP_MTR_RED[11:2];
  localparam [9:0] WI_SSTG = VG_PSFP_SID_STG0[11:2];
  localparam [9:0] WI_SWR = VG_PSFP_SID_WR[11:2];
  localparam [9:0] WI_SRD = VG_PSFP_SID_RD[11:2];
  localparam [9:0] WI_SRB = VG_PSFP_SID_RB0[11:2];
  localparam [9:0] WI_FSTG = VG_PSFP_FLT_STG0[11:2];
  localparam [9:0] WI_FWR = VG_PSFP_FLT_WR[11:2];
  localparam [9:0] WI_FRD = VG_PSFP_FLT_RD[11:2];
  localparam [9:0] WI_FRB = VG_PSFP_FLT_RB0[11:2];
  localparam [9:0] WI_MSTG = VG_PSFP_MTR_STG0[11:2];
  localparam [9:0] WI_MWR = VG_PSFP_MTR_WR[11:2];
  localparam [9:0] WI_MRD = VG_PSFP_MTR_RD[11:2];
  localparam [9:0] WI_MRB = VG_PSFP_MTR_RB0[11:2];
  localparam integer SW = 3;  // staging words of an identification entry or filter
  localparam integer MW = 5;  // staging words of a meter
  localparam integer MRB = 7;  // meter read-back words (entry and two buckets)
  localparam [9:0] SWL = 10'd3;
  localparam [9:0] MWL = 10'd5;
  localparam [9:0] MRBL = 10'd7;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (SID_ENTRIES < 1 || SID_ENTRIES > 32) begin : g_check_sid
      vg_param_error_psfp_regs_sid_entries u_param_error ();
    end
    if (FILTERS < 1 || FILTERS > 32) begin : g_check_flt
      vg_param_error_psfp_regs_filters u_param_error ();
    end
    if (METERS < 1 || METERS > 16) begin : g_check_mtr
      vg_param_error_psfp_regs_meters u_param_error ();
    end
    if (GATES < 1 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_regs_gates u_param_error ();
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Access decode (cycle after the request)
  // -----------------------------------------------------------------------------------------
  reg         req_q;
  reg         ack_q;
  reg         err_q;
  reg  [31:0] rdata_q;
  wire [ 9:0] wi;
  wire [31:0] idx;
  wire        wr;
  wire        hit_ctrl;
  wire        hit_info;
  wire        hit_blk;
  wire        hit_red;
  wire        hit_sstg;
  wire        hit_fstg;
  wire        hit_mstg;
  wire        hit_srb;
  wire        hit_frb;
  wire        hit_mrb;
  wire        hit_scmd;
  wire        hit_fcmd;
  wire        hit_mcmd;
  wire        hit_any;
  wire        idx_err;
  wire        lock_err;
  wire        acc_err;
  wire        wr_ok;
  wire        unused_addr_lsb;
  wire [ 9:0] sstg_i;
  wire [ 9:0] fstg_i;
  wire [ 9:0] mstg_i;
  wire [ 9:0] srb_i;
  wire [ 9:0] frb_i;
  wire [ 9:0] mrb_i;

  assign unused_addr_lsb = ^rb_addr[1:0];
  assign wi       = rb_addr[11:2];
  assign idx      = rb_wdata;
  assign wr       = req_q && rb_wr;
  assign sstg_i   = wi - WI_SSTG;
  assign fstg_i   = wi - WI_FSTG;
  assign mstg_i   = wi - WI_MSTG;
  assign srb_i    = wi - WI_SRB;
  assign frb_i    = wi - WI_FRB;
  assign mrb_i    = wi - WI_MRB;
  assign hit_ctrl = wi == WI_CTRL;
  assign hit_info = wi == WI_INFO;
  assign hit_blk  = wi == WI_BLK;
  assign hit_red  = wi == WI_RED;
  assign hit_sstg = (wi >= WI_SSTG) && (sstg_i < SWL);
  assign hit_fstg = (wi >= WI_FSTG) && (fstg_i < SWL);
  assign hit_mstg = (wi >= WI_MSTG) && (mstg_i < MWL);
  assign hit_srb  = (wi >= WI_SRB) && (srb_i < SWL);
  assign hit_frb  = (wi >= WI_FRB) && (frb_i < SWL);
  assign hit_mrb  = (wi >= WI_MRB) && (mrb_i < MRBL);
  assign hit_scmd = (wi == WI_SWR) || (wi == WI_SRD);
  assign hit_fcmd = (wi == WI_FWR) || (wi == WI_FRD);
  assign hit_mcmd = (wi == WI_MWR) || (wi == WI_MRD);
  assign hit_any  = hit_ctrl || hit_info || hit_blk || hit_red || hit_sstg || hit_fstg ||
                    hit_mstg || hit_srb || hit_frb || hit_mrb || hit_scmd || hit_fcmd || hit_mcmd;
  // A command names an entry of its table.
  assign idx_err  = rb_wr && ((hit_scmd && (idx >= SID_ENTRIES)) ||
                              (hit_fcmd && (idx >= FILTERS)) || (hit_mcmd && (idx >= METERS)));
  assign lock_err = rb_wr && rb_lock &&
                    (hit_ctrl || (wi == WI_SWR) || (wi == WI_FWR) || (wi == WI_MWR));
  assign acc_err  = !hit_any || idx_err || lock_err;
  assign wr_ok    = wr && !acc_err;

  // Write strobes of this cycle.
  wire wr_ctrl;
  wire wr_blk;
  wire wr_red;
  wire wr_sid;
  wire rd_sid;
  wire wr_flt;
  wire rd_flt;
  wire rd_mtr;

  assign wr_ctrl = wr_ok && hit_ctrl;
  assign wr_blk  = wr_ok && hit_blk;
  assign wr_red  = wr_ok && hit_red;
  assign wr_sid  = wr_ok && (wi == WI_SWR);
  assign rd_sid  = wr_ok && (wi == WI_SRD);
  assign wr_flt  = wr_ok && (wi == WI_FWR);
  assign rd_flt  = wr_ok && (wi == WI_FRD);
  assign mtr_wr  = wr_ok && (wi == WI_MWR);
  assign rd_mtr  = wr_ok && (wi == WI_MRD);
  assign mtr_wr_idx = idx[3:0];

  // -----------------------------------------------------------------------------------------
  // Control, staging and read-back registers
  // -----------------------------------------------------------------------------------------
  reg  [      31:0] ctrl_q;
  reg  [      31:0] sstg_q  [ 0:SW-1];
  reg  [      31:0] fstg_q  [ 0:SW-1];
  reg  [      31:0] mstg_q  [ 0:MW-1];
  reg  [      31:0] srb_q   [ 0:SW-1];
  reg  [      31:0] frb_q   [ 0:SW-1];
  reg  [      31:0] mrb_q   [0:MRB-1];

  wire [ SW*32-1:0] sid_sel;
  wire [ SW*32-1:0] flt_sel;
  wire [ MW*32-1:0] mtr_sel;
  wire [MRB*32-1:0] mrb_d;

  assign sid_sel = sid_tab[idx[4:0]*96+:96];
  assign flt_sel = flt_tab[idx[4:0]*96+:96];
  assign mtr_sel = mtr_tab[idx[3:0]*160+:160];
  assign mrb_d   = {bkt_e[idx[3:0]*32+:32], bkt_c[idx[3:0]*32+:32], mtr_sel};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= 32'd0;
    end else if (wr_ctrl) begin
      ctrl_q <= rb_wdata & M_CTRL;
    end
  end

  genvar w;
  generate
    for (w = 0; w < SW; w = w + 1) begin : g_sw
      localparam [31:0] SM = (w == 0) ? M_SID0 : (w == 1) ? M_SID1 : M_SID2;
      localparam [31:0] FM = (w == 0) ? M_FLT0 : (w == 1) ? M_FLT1 : M_FLT2;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sstg_q[w] <= 32'd0;
          fstg_q[w] <= 32'd0;
          srb_q[w]  <= 32'd0;
          frb_q[w]  <= 32'd0;
        end else begin
          if (wr_ok && hit_sstg && (sstg_i == w)) begin
            sstg_q[w] <= rb_wdata & SM;
          end
          if (wr_ok && hit_fstg && (fstg_i == w)) begin
            fstg_q[w] <= rb_wdata & FM;
          end
          if (rd_sid) begin
            srb_q[w] <= sid_sel[w*32+:32];
          end
          if (rd_flt) begin
            frb_q[w] <= flt_sel[w*32+:32];
          end
        end
      end
    end
    for (w = 0; w < MW; w = w + 1) begin : g_mw
      localparam [31:0] MM = (w < 2) ? M_RATE : (w < 4) ? M_BURST : M_MFLG;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mstg_q[w] <= 32'd0;
        end else if (wr_ok && hit_mstg && (mstg_i == w)) begin
          mstg_q[w] <= rb_wdata & MM;
        end
      end
    end
    for (w = 0; w < MRB; w = w + 1) begin : g_mrb
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mrb_q[w] <= 32'd0;
        end else if (rd_mtr) begin
          mrb_q[w] <= mrb_d[w*32+:32];
        end
      end
    end
  endgenerate

  assign cfg_en       = ctrl_q[VG_PSFP_CTRL_EN];
  assign cfg_def_prio = ctrl_q[VG_PSFP_CTRL_PRIO_LSB+:3];

  // -----------------------------------------------------------------------------------------
  // Tables: an entry is copied whole from the staging registers by its write command
  // -----------------------------------------------------------------------------------------
  reg [ 95:0] sid_q[0:SID_ENTRIES-1];
  reg [ 95:0] flt_q[    0:FILTERS-1];
  reg [159:0] mtr_q[     0:METERS-1];

  genvar e;
  generate
    for (e = 0; e < SID_ENTRIES; e = e + 1) begin : g_sid
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sid_q[e] <= 96'd0;
        end else if (wr_sid && (idx[4:0] == e)) begin
          sid_q[e] <= {sstg_q[2], sstg_q[1], sstg_q[0]};
        end
      end
      assign sid_tab[e*96+:96] = sid_q[e];
    end
    for (e = 0; e < FILTERS; e = e + 1) begin : g_flt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flt_q[e] <= 96'd0;
        end else if (wr_flt && (idx[4:0] == e)) begin
          flt_q[e] <= {fstg_q[2], fstg_q[1], fstg_q[0]};
        end
      end
      assign flt_tab[e*96+:96] = flt_q[e];
    end
    for (e = 0; e < METERS; e = e + 1) begin : g_mtr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mtr_q[e] <= 160'd0;
        end else if (mtr_wr && (idx[3:0] == e)) begin
          mtr_q[e] <= {mstg_q[4], mstg_q[3], mstg_q[2], mstg_q[1], mstg_q[0]};
        end
      end
      assign mtr_tab[e*160+:160] = mtr_q[e];
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Blocked state per filter (datapath reset); a set in the same cycle as a clear wins
  // -----------------------------------------------------------------------------------------
  reg  [FILTERS-1:0] blk_q;
  wire [FILTERS-1:0] blk_clr;
  wire [       31:0] flt_onehot;

  assign flt_onehot = 32'd1 << idx[4:0];
  generate
    if (FILTERS < 32) begin : g_unused_flt_onehot
      wire unused_flt_onehot;
      assign unused_flt_onehot = ^flt_onehot[31:FILTERS];
    end
  endgenerate
  assign blk_clr    = (wr_blk ? rb_wdata[FILTERS-1:0] : {FILTERS{1'b0}}) |
                      (wr_flt ? flt_onehot[FILTERS-1:0] : {FILTERS{1'b0}});

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      blk_q <= {FILTERS{1'b0}};
    end else begin
      blk_q <= (blk_q & ~blk_clr) | blk_set;
    end
  end

  assign blk_state = blk_q;
  assign red_clr   = wr_red ? rb_wdata[METERS-1:0] : {METERS{1'b0}};

  // -----------------------------------------------------------------------------------------
  // Read multiplexer and answer
  // -----------------------------------------------------------------------------------------
  reg [31:0] rdata_d;

  always @* begin
    rdata_d = 32'd0;
    if (hit_ctrl) begin
      rdata_d = ctrl_q;
    end
    if (hit_info) begin
      rdata_d = INFO;
    end
    if (hit_blk) begin
      rdata_d[FILTERS-1:0] = blk_q;
    end
    if (hit_red) begin
      rdata_d[METERS-1:0] = red_state;
    end
    if (hit_sstg) begin
      rdata_d = sstg_q[sstg_i[1:0]];
    end
    if (hit_fstg) begin
      rdata_d = fstg_q[fstg_i[1:0]];
    end
    if (hit_mstg) begin
      rdata_d = mstg_q[mstg_i[2:0]];
    end
    if (hit_srb) begin
      rdata_d = srb_q[srb_i[1:0]];
    end
    if (hit_frb) begin
      rdata_d = frb_q[frb_i[1:0]];
    end
    if (hit_mrb) begin
      rdata_d = mrb_q[mrb_i[2:0]];
    end
    if (rb_wr || acc_err) begin
      rdata_d = 32'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= 32'd0;
    end else begin
      req_q   <= rb_req;
      ack_q   <= req_q;
      err_q   <= req_q && acc_err;
      rdata_q <= req_q ? rdata_d : 32'd0;
    end
  end

  assign rg_rb_ack   = ack_q;
  assign rg_rb_rdata = rdata_q;
  assign rg_rb_err   = err_q;
  assign busy        = req_q || ack_q;

endmodule
