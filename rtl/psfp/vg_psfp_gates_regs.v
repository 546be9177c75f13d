// vg_psfp_gates_regs: register sub-window 0x800..0xFFF of the psfp window: per gate control,
// status and list parameters, the list staging, write and read-back registers.
//
// Function: doc/registers.rst, "psfp window, stream gates". Per gate block of 0x80 bytes at
// 0x800 + 0x80 g (offsets 0x00..0x40), the list registers at 0xC00..0xC20; anything else in
// the sub-window, and a gate at or above GATES, answers an error. Lockable writes while rb_lock
// answer an error; the administrative registers of a gate also while its change is pending.
// A list write or read (PSG_ENT_WR, PSG_ENT_RD) becomes one access of the list RAM port
// (sw_req held until sw_done) and is answered in the cycle after sw_done.
// Latency: rb_ack one cycle after rb_req, or one cycle after sw_done for list accesses (at
// most 7 cycles after the request). cfg_chg and the clears are strobes in the cycle after the
// write; the configuration levels change at the edge that ends the write's request cycle.
// Handshakes: core register bus, one access at a time; sw_req / sw_done.
module vg_psfp_gates_regs #(
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16
) (
  // Clock and reset
  input  wire                clk,
  input  wire                rst_n,
  // Core register bus (sub-window)
  input  wire                rb_req,
  input  wire                rb_wr,
  input  wire [        11:0] rb_addr,
  input  wire [        31:0] rb_wdata,
  input  wire                rb_lock,
  output reg                 rb_ack,
  output reg  [        31:0] rb_rdata,
  output reg                 rb_err,
  // Per gate configuration
  output reg  [   GATES-1:0] cfg_en,
  output reg  [   GATES-1:0] cfg_chg,
  output reg  [   GATES-1:0] cfg_state,
  output reg  [   GATES-1:0] cfg_ipv_v,
  output reg  [ 3*GATES-1:0] cfg_ipv,
  output reg  [   GATES-1:0] cfg_inv_en,
  output reg  [   GATES-1:0] cfg_oct_en,
  output reg  [ 5*GATES-1:0] cfg_len,
  output reg  [48*GATES-1:0] cfg_base_sec,
  output reg  [30*GATES-1:0] cfg_base_ns,
  output reg  [30*GATES-1:0] cfg_cycle,
  output reg  [30*GATES-1:0] cfg_ext,
  // Status clears (W1C strobes)
  output reg  [   GATES-1:0] clr_inv,
  output reg  [   GATES-1:0] clr_oct,
  output reg  [   GATES-1:0] clr_err,
  // List access to the engine
  output reg                 sw_req,
  output reg                 sw_we,
  output reg  [         2:0] sw_gate,
  output reg                 sw_oper,
  output reg  [         3:0] sw_entry,
  output reg  [        63:0] sw_wdata,
  input  wire                sw_done,
  input  wire [        63:0] sw_rdata,
  // Status and operational values
  input  wire [   GATES-1:0] g_state,
  input  wire [   GATES-1:0] g_ipv_v,
  input  wire [ 3*GATES-1:0] g_ipv,
  input  wire [   GATES-1:0] closed_inv,
  input  wire [   GATES-1:0] closed_oct,
  input  wire [   GATES-1:0] st_pending,
  input  wire [   GATES-1:0] st_cct_valid,
  input  wire [   GATES-1:0] st_running,
  input  wire [   GATES-1:0] st_oper_valid,
  input  wire [   GATES-1:0] st_cfg_err,
  input  wire [ 4*GATES-1:0] st_index,
  input  wire [ 5*GATES-1:0] op_len,
  input  wire [48*GATES-1:0] op_base_sec,
  input  wire [30*GATES-1:0] op_base_ns,
  input  wire [30*GATES-1:0] op_cycle,
  input  wire [30*GATES-1:0] op_ext,
  input  wire [48*GATES-1:0] cct_sec,
  input  wire [30*GATES-1:0] cct_ns,
  // An access or a strobe is in progress
  output wire                busy
);
  `include "vg_regmap.vh"
  `include "vg_psfp_gate_impl.vh"

  localparam integer G = GATES;
  localparam integer GW = $clog2(GATES);
  localparam [4:0] GE5 = GCL_ENTRIES[4:0];
  localparam [3:0] GT4 = GATES[3:0];
  localparam [31:0] INFO = {19'd0, GE5, 4'd0, GT4};

  // ---------------------------------------------------------------------------------------
  // Decode: gate block (rb_addr[11:10] = 2'b10) or list registers (rb_addr[11:8] = 4'hc)
  // ---------------------------------------------------------------------------------------
  wire [   2:0] gi_w = rb_addr[9:7];
  wire [   6:0] go_w = rb_addr[6:0];
  wire          gblk_w = (rb_addr[11:10] == 2'b10) && ({1'b0, gi_w} < GT4);
  wire          lblk_w = (rb_addr[11:8] == 4'hc);
  wire [GW-1:0] gix_w = gi_w[GW-1:0];
  wire          pend_w = st_pending[gix_w];
  // Ranges of written values.
  wire          ns_ok_w = {2'b00, rb_wdata[29:0]} < VG_PSG_NS_LIMIT && rb_wdata[31:30] == 2'b00;
  wire          min_ok_w = rb_wdata >= VG_PSFP_GCL_MIN_NS;
  wire          len_ok_w = rb_wdata[4:0] != 5'd0 && rb_wdata[4:0] <= GE5 && rb_wdata[31:5] == 27'd0;
  wire [   2:0] eg_w = rb_wdata[10:8];
  wire [   3:0] ee_w = rb_wdata[3:0];
  wire          ent_ok_w = {1'b0, eg_w} < GT4 && {1'b0, ee_w} < GE5;
  reg           known_w;
  reg           refuse_w;
  reg  [  31:0] rdata_w;
  reg  [   5:0] rd_ctrl_q;
  reg  [  29:0] rd_ivl_q;
  reg  [  27:0] rd_oct_q;
  reg  [   5:0] st_ctrl_q;
  reg  [  29:0] st_ivl_q;
  reg  [  27:0] st_oct_q;

  always @* begin
    known_w  = 1'b1;
    refuse_w = 1'b0;
    rdata_w  = 32'd0;
    if (gblk_w) begin
      case ({
        5'd0, go_w
      })
        VG_PSG_CTRL: begin
          rdata_w  = {18'd0, cfg_oct_en[gix_w], cfg_inv_en[gix_w], 1'b0, cfg_ipv[gi_w*3+:3],
                      2'b00, cfg_ipv_v[gix_w], cfg_state[gix_w], 3'b000, cfg_en[gix_w]};
          refuse_w = rb_lock;
        end
        VG_PSG_STATUS: begin
          rdata_w = {
            st_index[gi_w*4+:4],
            3'd0,
            st_cfg_err[gix_w],
            st_oper_valid[gix_w],
            st_running[gix_w],
            st_cct_valid[gix_w],
            st_pending[gix_w],
            2'd0,
            closed_oct[gix_w],
            closed_inv[gix_w],
            9'd0,
            g_ipv[gi_w*3+:3],
            1'b0,
            g_ipv_v[gix_w],
            g_state[gix_w] && !closed_inv[gix_w] && !closed_oct[gix_w],
            g_state[gix_w]
          };
        end
        VG_PSG_ADMIN_LEN: begin
          rdata_w  = {27'd0, cfg_len[gi_w*5+:5]};
          refuse_w = rb_lock || pend_w || !len_ok_w;
        end
        VG_PSG_ADMIN_BASE_NS: begin
          rdata_w  = {2'd0, cfg_base_ns[gi_w*30+:30]};
          refuse_w = rb_lock || pend_w || !ns_ok_w;
        end
        VG_PSG_ADMIN_BASE_S_LO: begin
          rdata_w  = cfg_base_sec[gi_w*48+:32];
          refuse_w = rb_lock || pend_w;
        end
        VG_PSG_ADMIN_BASE_S_HI: begin
          rdata_w  = {16'd0, cfg_base_sec[gi_w*48+32+:16]};
          refuse_w = rb_lock || pend_w;
        end
        VG_PSG_ADMIN_CYCLE: begin
          rdata_w  = {2'd0, cfg_cycle[gi_w*30+:30]};
          refuse_w = rb_lock || pend_w || !ns_ok_w || !min_ok_w;
        end
        VG_PSG_ADMIN_CYC_EXT: begin
          rdata_w  = {2'd0, cfg_ext[gi_w*30+:30]};
          refuse_w = rb_lock || pend_w || !ns_ok_w;
        end
        VG_PSG_OPER_LEN:       rdata_w = {27'd0, op_len[gi_w*5+:5]};
        VG_PSG_OPER_BASE_NS:   rdata_w = {2'd0, op_base_ns[gi_w*30+:30]};
        VG_PSG_OPER_BASE_S_LO: rdata_w = op_base_sec[gi_w*48+:32];
        VG_PSG_OPER_BASE_S_HI: rdata_w = {16'd0, op_base_sec[gi_w*48+32+:16]};
        VG_PSG_OPER_CYCLE:     rdata_w = {2'd0, op_cycle[gi_w*30+:30]};
        VG_PSG_OPER_CYC_EXT:   rdata_w = {2'd0, op_ext[gi_w*30+:30]};
        VG_PSG_CCT_NS:         rdata_w = {2'd0, cct_ns[gi_w*30+:30]};
        VG_PSG_CCT_S_LO:       rdata_w = cct_sec[gi_w*48+:32];
        VG_PSG_CCT_S_HI:       rdata_w = {16'd0, cct_sec[gi_w*48+32+:16]};
        default:               known_w = 1'b0;
      endcase
    end else if (lblk_w) begin
      case (rb_addr)
        VG_PSG_INFO:      rdata_w = INFO;
        VG_PSG_ENT_CTRL:  rdata_w = {26'd0, st_ctrl_q};
        VG_PSG_ENT_INTERVAL: begin
          rdata_w  = {2'd0, st_ivl_q};
          refuse_w = !ns_ok_w || !min_ok_w;
        end
        VG_PSG_ENT_OCTMAX: rdata_w = {4'd0, st_oct_q};
        VG_PSG_ENT_WR: begin
          refuse_w = rb_lock || !ent_ok_w || st_pending[eg_w[GW-1:0]];
        end
        VG_PSG_ENT_RD: begin
          refuse_w = !ent_ok_w;
        end
        VG_PSG_RD_CTRL:     rdata_w = {26'd0, rd_ctrl_q};
        VG_PSG_RD_INTERVAL: rdata_w = {2'd0, rd_ivl_q};
        VG_PSG_RD_OCTMAX:   rdata_w = {4'd0, rd_oct_q};
        default:            known_w = 1'b0;
      endcase
    end else begin
      known_w = 1'b0;
    end
  end

  // A write that is accepted (known offset, not refused); refusals apply to writes only.
  wire wr_ok_w = rb_req && rb_wr && known_w && !refuse_w;
  wire wr_g_w = wr_ok_w && gblk_w;
  wire wr_l_w = wr_ok_w && lblk_w;
  wire acc_w = wr_l_w && (rb_addr == VG_PSG_ENT_WR || rb_addr == VG_PSG_ENT_RD);

  // ---------------------------------------------------------------------------------------
  // Answer: at once, or after the list access
  // ---------------------------------------------------------------------------------------
  reg  sw_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
      sw_req   <= 1'b0;
    end else begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
      if (acc_w) begin
        sw_req <= 1'b1;
      end else if (sw_done) begin
        sw_req <= 1'b0;
        rb_ack <= 1'b1;
      end else if (rb_req) begin
        rb_ack   <= 1'b1;
        rb_err   <= !known_w || (rb_wr && refuse_w);
        rb_rdata <= (known_w && !rb_wr) ? rdata_w : 32'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (acc_w) begin
      sw_we    <= rb_addr == VG_PSG_ENT_WR;
      sw_gate  <= eg_w;
      sw_entry <= ee_w;
      sw_oper  <= rb_addr == VG_PSG_ENT_RD && rb_wdata[VG_PSG_RD_BANK];
      sw_wdata <= {st_oct_q, st_ivl_q, st_ctrl_q};
      sw_rd_q  <= rb_addr == VG_PSG_ENT_RD;
    end
  end

  assign busy = rb_req || sw_req || (cfg_chg != {G{1'b0}}) || (clr_inv != {G{1'b0}}) ||
      (clr_oct != {G{1'b0}}) || (clr_err != {G{1'b0}});

  // ---------------------------------------------------------------------------------------
  // Staging and read-back registers
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_ctrl_q <= 6'd0;
      st_ivl_q  <= VG_PSFP_GCL_MIN_NS[29:0];
      st_oct_q  <= 28'd0;
      rd_ctrl_q <= 6'd0;
      rd_ivl_q  <= 30'd0;
      rd_oct_q  <= 28'd0;
    end else begin
      if (wr_l_w && rb_addr == VG_PSG_ENT_CTRL) begin
        st_ctrl_q <= rb_wdata[5:0];
      end
      if (wr_l_w && rb_addr == VG_PSG_ENT_INTERVAL) begin
        st_ivl_q <= rb_wdata[29:0];
      end
      if (wr_l_w && rb_addr == VG_PSG_ENT_OCTMAX) begin
        st_oct_q <= rb_wdata[27:0];
      end
      if (sw_done && sw_rd_q) begin
        rd_ctrl_q <= sw_rdata[5:0];
        rd_ivl_q  <= sw_rdata[VG_PSG_ENT_IVL_LSB+:30];
        rd_oct_q  <= sw_rdata[VG_PSG_ENT_OCT_LSB+:28];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per gate registers
  // ---------------------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < G; g = g + 1) begin : g_gate
      wire sel_w = wr_g_w && (gi_w == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_en[g]           <= 1'b0;
          cfg_chg[g]          <= 1'b0;
          cfg_state[g]        <= 1'b1;
          cfg_ipv_v[g]        <= 1'b0;
          cfg_ipv[g*3+:3]     <= 3'd0;
          cfg_inv_en[g]       <= 1'b0;
          cfg_oct_en[g]       <= 1'b0;
          cfg_len[g*5+:5]     <= 5'd1;
          cfg_base_sec[g*48+:48] <= 48'd0;
          cfg_base_ns[g*30+:30]  <= 30'd0;
          cfg_cycle[g*30+:30]    <= 30'd1000;
          cfg_ext[g*30+:30]      <= 30'd0;
          clr_inv[g]          <= 1'b0;
          clr_oct[g]          <= 1'b0;
          clr_err[g]          <= 1'b0;
        end else begin
          cfg_chg[g] <= sel_w && go_w == VG_PSG_CTRL[6:0] && rb_wdata[VG_PSG_CTRL_EN] &&
              rb_wdata[VG_PSG_CTRL_CHANGE];
          clr_inv[g] <= sel_w && go_w == VG_PSG_STATUS[6:0] && rb_wdata[VG_PSG_ST_CLOSED_INV];
          clr_oct[g] <= sel_w && go_w == VG_PSG_STATUS[6:0] && rb_wdata[VG_PSG_ST_CLOSED_OCT];
          clr_err[g] <= sel_w && go_w == VG_PSG_STATUS[6:0] && rb_wdata[VG_PSG_ST_CFG_ERR];
          if (sel_w && go_w == VG_PSG_CTRL[6:0]) begin
            cfg_en[g]       <= rb_wdata[VG_PSG_CTRL_EN];
            cfg_state[g]    <= rb_wdata[VG_PSG_CTRL_STATE];
            cfg_ipv_v[g]    <= rb_wdata[VG_PSG_CTRL_IPV_V];
            cfg_ipv[g*3+:3] <= rb_wdata[VG_PSG_CTRL_IPV_LSB+:3];
            cfg_inv_en[g]   <= rb_wdata[VG_PSG_CTRL_INV_EN];
            cfg_oct_en[g]   <= rb_wdata[VG_PSG_CTRL_OCT_EN];
          end
          if (sel_w && go_w == VG_PSG_ADMIN_LEN[6:0]) begin
            cfg_len[g*5+:5] <= rb_wdata[4:0];
          end
          if (sel_w && go_w == VG_PSG_ADMIN_BASE_NS[6:0]) begin
            cfg_base_ns[g*30+:30] <= rb_wdata[29:0];
          end
          if (sel_w && go_w == VG_PSG_ADMIN_BASE_S_LO[6:0]) begin
            cfg_base_sec[g*48+:32] <= rb_wdata;
          end
          if (sel_w && go_w == VG_PSG_ADMIN_BASE_S_HI[6:0]) begin
            cfg_base_sec[g*48+32+:16] <= rb_wdata[15:0];
          end
          if (sel_w && go_w == VG_PSG_ADMIN_CYCLE[6:0]) begin
            cfg_cycle[g*30+:30] <= rb_wdata[29:0];
          end
          if (sel_w && go_w == VG_PSG_ADMIN_CYC_EXT[6:0]) begin
            cfg_ext[g*30+:30] <= rb_wdata[29:0];
          end
        end
      end
    end
  endgenerate

endmodule
