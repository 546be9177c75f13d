// vg_tsel_regs: transmission selector register window (0x5000): class-to-MAC map, status,
// gate control list parameters and access registers, credit-based shaper registers and the
// shapers' line overhead per mPacket.
//
// Function: the configuration registers (reset by rst_n, kept through a soft reset), the
// read-only status and operational values, the read and clear of the two list event counters
// (counted in vg_tsel_gcl, cleared by a write), and the list access port: a write of
// GCL_ACC_CMD.WRITE is posted as one write of the administrative bank; GCL_RD_* read a buffer
// refreshed from the addressed entry after each write of GCL_ACC_ADDR and each list write.
// Refused writes (range, lock, operational bank, pending change) answer with rb_err and change
// nothing.
// Latency: rb_ack one cycle after rb_req; a list access completes within VG_TSEL_SW_WAIT + 3
// cycles. Handshakes: core register bus, one access at a time; sw_req held until sw_done.
// Power: busy is 1 while a list write or a buffer refresh is posted and not yet started (the
// cycle between the access, or the end of a list write, and sw_req), for the idle flag.
// Parameters: NUM_CLASSES 2 to 8, GCL_ENTRIES 8 to 256 (power of two), NUM_CBS 1 to 4.
module vg_tsel_regs #(
  parameter integer NUM_CLASSES = 8,
  parameter integer GCL_ENTRIES = 256,
  parameter integer NUM_CBS     = 4
) (
  // Clock and reset
  input  wire                           clk,
  input  wire                           rst_n,
  // Core register bus
  input  wire                           rb_req,
  input  wire                           rb_wr,
  input  wire [                   11:0] rb_addr,
  input  wire [                   31:0] rb_wdata,
  input  wire                           rb_lock,
  output reg                            rb_ack,
  output reg  [                   31:0] rb_rdata,
  output reg                            rb_err,
  // Configuration out
  output reg  [        NUM_CLASSES-1:0] pmac_map_q,
  output reg                            gate_en_q,
  output wire                           cfg_change,
  output reg  [        NUM_CLASSES-1:0] admin_gates_q,
  output reg  [                    8:0] admin_len_q,
  output reg  [                   47:0] admin_base_sec_q,
  output reg  [                   29:0] admin_base_ns_q,
  output reg  [                   29:0] admin_cycle_q,
  output reg  [                   29:0] admin_ext_q,
  output reg  [                   15:0] hold_adv_q,
  output reg  [                   15:0] rel_adv_q,
  output reg  [                   15:0] gb_margin_q,
  output reg  [            NUM_CBS-1:0] cbs_en_q,
  output reg  [          NUM_CBS*3-1:0] cbs_class_q,
  output reg  [         NUM_CBS*23-1:0] cbs_idle_q,
  output reg  [         NUM_CBS*23-1:0] cbs_send_q,
  output reg  [         NUM_CBS*23-1:0] cbs_hi_q,
  output reg  [         NUM_CBS*23-1:0] cbs_lo_q,
  output reg  [                    7:0] cbs_line_ovh_q,
  // List bank access (vg_tsel_gcl_mem)
  input  wire                           oper_bank,
  output reg                            sw_req,
  output reg                            sw_we,
  output reg                            sw_phys,
  output reg  [$clog2(GCL_ENTRIES)-1:0] sw_addr,
  output wire [                  127:0] sw_wdata,
  input  wire                           sw_done,
  input  wire [                  127:0] sw_rdata,
  // A list access is posted and not yet started (power idle term)
  output wire                           busy,
  // Status in
  input  wire [        NUM_CLASSES-1:0] st_eligible,
  input  wire [        NUM_CLASSES-1:0] st_nonempty,
  input  wire [        NUM_CLASSES-1:0] st_gates,
  input  wire                           st_pending,
  input  wire                           st_cct_valid,
  input  wire                           st_running,
  input  wire                           st_oper_valid,
  input  wire                           st_hold,
  input  wire [                    7:0] st_index,
  input  wire [                    8:0] st_oper_len,
  input  wire [                    8:0] st_oper_lenx,
  input  wire [                   47:0] st_oper_base_sec,
  input  wire [                   29:0] st_oper_base_ns,
  input  wire [                   29:0] st_oper_cycle,
  input  wire [                   29:0] st_oper_ext,
  input  wire [                   47:0] st_cct_sec,
  input  wire [                   29:0] st_cct_ns,
  input  wire [         NUM_CBS*32-1:0] st_credit,
  // List event counters (counted in the ungated part) and their clear strobes
  input  wire [                   31:0] cnt_err,
  input  wire [                   31:0] cnt_late,
  output wire                           clr_err,
  output wire                           clr_late
);
  `include "vg_regmap.vh"
  `include "vg_tsel_impl.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer NS = NUM_CBS;
  localparam integer AW = $clog2(GCL_ENTRIES);
  localparam integer CW = $clog2(NUM_CLASSES);
  localparam integer GE_INT = GCL_ENTRIES;
  localparam [31:0] GE_32 = GE_INT[31:0];
  localparam [29:0] CYCLE_RST = 30'd1000000;
  localparam [15:0] MARGIN_RST = 16'd256;
  // Line octets per mPacket beyond data and padding: preamble and SFD/SMD 8, FCS or mCRC 4,
  // the average IPG 12.
  localparam [7:0] LINE_OVH_RST = 8'd24;
  localparam [8:0] NC_MASK9 = (9'd1 << NC) - 9'd1;
  localparam [7:0] NC_MASK = NC_MASK9[7:0];
  localparam [3:0] CLS_MASK4 = (4'd1 << CW) - 4'd1;
  localparam [2:0] CLS_MASK = CLS_MASK4[2:0];
  // Register groups of the window: bits [11:8] of the offset.
  localparam [3:0] GRP_CBS = 4'h1;
  // Register index within a shaper's block of 0x20 octets.
  localparam [2:0] CBS_R_CTRL = 3'd0;
  localparam [2:0] CBS_R_IDLE = 3'd1;
  localparam [2:0] CBS_R_SEND = 3'd2;
  localparam [2:0] CBS_R_HI = 3'd3;
  localparam [2:0] CBS_R_LO = 3'd4;
  localparam [2:0] CBS_R_CREDIT = 3'd5;
  // Bits of GCL_CTRL and GCL_ACC_ADDR.
  localparam integer CTRL_EN = 0;
  localparam integer CTRL_CC = 1;
  localparam integer ADDR_BANK = 16;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_classes
      vg_param_error_tsel_regs_num_classes u_param_error ();
    end
    if (GCL_ENTRIES < 8 || GCL_ENTRIES > 256 || (1 << AW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_tsel_regs_gcl_entries u_param_error ();
    end
    if (NUM_CBS < 1 || NUM_CBS > 4) begin : g_check_cbs
      vg_param_error_tsel_regs_num_cbs u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  wire [1:0] cbs_sel = rb_addr[6:5];
  wire [2:0] cbs_reg = rb_addr[4:2];
  wire          in_cbs = (rb_addr[11:8] == GRP_CBS) && (rb_addr[7] == 1'b0) &&
      ({30'd0, cbs_sel} < NS) && (cbs_reg <= CBS_R_CREDIT);
  wire [31:0] wd = rb_wdata;
  wire ns_ok = wd < VG_TSEL_NS_LIMIT;
  wire cyc_ok = ns_ok && (wd >= VG_TSEL_MIN_CYCLE_NS);
  wire len_ok = (wd >= 32'd1) && (wd <= GE_32);
  reg [8:0] acc_gates_q;  // [7:0] gate states (bits of classes above NC-1 zero)
  reg [1:0] acc_op_q;
  reg [29:0] acc_ivl_q;
  reg [AW-1:0] acc_entry_q;
  reg acc_bank_q;

  reg sel_valid;  // offset defined
  reg wr_bad;  // write refused
  reg is_list_rd;  // read served from a list bank
  reg is_list_wr;  // write into the administrative bank
  reg [31:0] rd_val;
  reg [31:0] cbs_rd;
  integer s_rd;

  // Shaper register read multiplexer.
  always @* begin
    cbs_rd = 32'd0;
    for (s_rd = 0; s_rd < NS; s_rd = s_rd + 1) begin
      if ({30'd0, cbs_sel} == s_rd) begin
        case (cbs_reg)
          CBS_R_CTRL: begin
            cbs_rd[8]      = cbs_en_q[s_rd];
            cbs_rd[CW-1:0] = cbs_class_q[s_rd*3+:CW];
          end
          CBS_R_IDLE:   cbs_rd[22:0] = cbs_idle_q[s_rd*23+:23];
          CBS_R_SEND:   cbs_rd[22:0] = cbs_send_q[s_rd*23+:23];
          CBS_R_HI:     cbs_rd[22:0] = cbs_hi_q[s_rd*23+:23];
          CBS_R_LO:     cbs_rd[22:0] = cbs_lo_q[s_rd*23+:23];
          default:      cbs_rd = st_credit[s_rd*32+:32];
        endcase
      end
    end
  end

  always @* begin
    sel_valid  = 1'b1;
    wr_bad     = 1'b0;
    is_list_rd = 1'b0;
    is_list_wr = 1'b0;
    rd_val     = 32'd0;
    case (rb_addr)
      VG_TSEL_PMAC_MAP: begin
        rd_val[NC-1:0] = pmac_map_q;
        wr_bad         = rb_lock;
      end
      VG_TSEL_STATUS: begin
        rd_val[NC-1:0]  = st_eligible;
        rd_val[8+:NC]   = st_nonempty;
        rd_val[16+:NC]  = st_gates;
      end
      VG_TSEL_GCL_CTRL: rd_val[CTRL_EN] = gate_en_q;
      VG_TSEL_GCL_STATUS: begin
        rd_val[0]     = st_pending;
        rd_val[1]     = st_cct_valid;
        rd_val[2]     = st_running;
        rd_val[3]     = st_oper_valid;
        rd_val[4]     = st_hold;
        rd_val[23:16] = st_index;
      end
      VG_TSEL_ADMIN_GATES: rd_val[NC-1:0] = admin_gates_q;
      VG_TSEL_ADMIN_LIST_LEN: begin
        rd_val[8:0] = admin_len_q;
        wr_bad      = !len_ok;
      end
      VG_TSEL_ADMIN_BASE_NS: begin
        rd_val[29:0] = admin_base_ns_q;
        wr_bad       = !ns_ok;
      end
      VG_TSEL_ADMIN_BASE_SEC_LO: rd_val = admin_base_sec_q[31:0];
      VG_TSEL_ADMIN_BASE_SEC_HI: rd_val[15:0] = admin_base_sec_q[47:32];
      VG_TSEL_ADMIN_CYCLE: begin
        rd_val[29:0] = admin_cycle_q;
        wr_bad       = !cyc_ok;
      end
      VG_TSEL_ADMIN_CYCLE_EXT: begin
        rd_val[29:0] = admin_ext_q;
        wr_bad       = !ns_ok;
      end
      VG_TSEL_HOLD_ADV: rd_val[15:0] = hold_adv_q;
      VG_TSEL_REL_ADV: rd_val[15:0] = rel_adv_q;
      VG_TSEL_GB_MARGIN: rd_val[15:0] = gb_margin_q;
      VG_TSEL_OPER_LIST_LEN: begin
        rd_val[8:0]   = st_oper_len;
        rd_val[24:16] = st_oper_lenx;
      end
      VG_TSEL_OPER_BASE_NS: rd_val[29:0] = st_oper_base_ns;
      VG_TSEL_OPER_BASE_SEC_LO: rd_val = st_oper_base_sec[31:0];
      VG_TSEL_OPER_BASE_SEC_HI: rd_val[15:0] = st_oper_base_sec[47:32];
      VG_TSEL_OPER_CYCLE: rd_val[29:0] = st_oper_cycle;
      VG_TSEL_OPER_CYCLE_EXT: rd_val[29:0] = st_oper_ext;
      VG_TSEL_CCT_NS: rd_val[29:0] = st_cct_ns;
      VG_TSEL_CCT_SEC_LO: rd_val = st_cct_sec[31:0];
      VG_TSEL_CCT_SEC_HI: rd_val[15:0] = st_cct_sec[47:32];
      VG_TSEL_CFG_CHANGE_ERR: rd_val = cnt_err;
      VG_TSEL_GCL_LATE: rd_val = cnt_late;
      VG_TSEL_ACC_ADDR: begin
        rd_val[AW-1:0]    = acc_entry_q;
        rd_val[ADDR_BANK] = acc_bank_q;
      end
      VG_TSEL_ACC_GATES: begin
        rd_val[NC-1:0] = acc_gates_q[NC-1:0];
        rd_val[9:8]    = acc_op_q;
      end
      VG_TSEL_ACC_INTERVAL: begin
        rd_val[29:0] = acc_ivl_q;
        wr_bad       = !ns_ok;
      end
      VG_TSEL_ACC_CMD: begin
        // A write of WRITE = 1 goes to the administrative bank only, and not while a change
        // is pending (the end-offset pass has read the list).
        is_list_wr = rb_wdata[0] && !acc_bank_q && !st_pending;
        wr_bad     = rb_wdata[0] && (acc_bank_q || st_pending);
      end
      VG_TSEL_RD_GATES, VG_TSEL_RD_INTERVAL, VG_TSEL_RD_END: is_list_rd = 1'b1;
      VG_TSEL_CBS_LINE_OVH: rd_val[7:0] = cbs_line_ovh_q;
      default: begin
        if (in_cbs) begin
          rd_val = cbs_rd;
        end else begin
          sel_valid = 1'b0;
        end
      end
    endcase
  end

  // Entry staged by GCL_ACC_GATES and GCL_ACC_INTERVAL (end offset 0 until the next pass).
  wire [ 127:0] stage_w = {50'd0, 30'd0, 2'd0, acc_ivl_q, 6'd0, acc_op_q, acc_gates_q[7:0]};

  // ---------------------------------------------------------------------------------------
  // Access answer (always in the next cycle) and the list access engine
  // ---------------------------------------------------------------------------------------
  // List writes are posted and the read registers GCL_RD_* show a buffer, refreshed by a read
  // of the addressed entry after every write of GCL_ACC_ADDR and after every list write (when
  // the address has advanced). Accesses of the register bus are several cycles apart (the APB
  // bridge), longer than the at most VG_TSEL_SW_WAIT + 3 cycles of one list access.
  wire          bad = !sel_valid || (rb_wr && wr_bad);
  wire          wr_ok = rb_req && rb_wr && !bad;
  wire          wr_list = wr_ok && is_list_wr;
  wire          wr_addr = wr_ok && (rb_addr == VG_TSEL_ACC_ADDR);
  reg           wr_pend_q;  // posted list write not yet started
  reg           rd_pend_q;  // buffer refresh not yet started
  reg  [ 127:0] wbuf_q;  // entry of the posted write
  reg  [AW-1:0] waddr_q;
  reg  [ 127:0] rdbuf_q;
  reg  [ 127:0] sw_wdata_q;  // entry of the write in progress
  wire          eng_idle = !sw_req;
  wire          start_wr = eng_idle && wr_pend_q;
  wire          start_rd = eng_idle && !wr_pend_q && rd_pend_q;
  wire          done_wr = sw_req && sw_done && sw_we;
  wire          done_rd = sw_req && sw_done && !sw_we;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= 1'b0;
      rd_pend_q <= 1'b0;
      sw_req    <= 1'b0;
    end else begin
      if (wr_list) begin
        wr_pend_q <= 1'b1;
      end else if (start_wr) begin
        wr_pend_q <= 1'b0;
      end
      if (wr_addr || done_wr) begin
        rd_pend_q <= 1'b1;
      end else if (start_rd) begin
        rd_pend_q <= 1'b0;
      end
      if (start_wr || start_rd) begin
        sw_req <= 1'b1;
      end else if (sw_done) begin
        sw_req <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_list) begin
      wbuf_q  <= stage_w;
      waddr_q <= acc_entry_q;
    end
    if (start_wr) begin
      sw_wdata_q <= wbuf_q;
      sw_we   <= 1'b1;
      sw_phys <= !oper_bank;
      sw_addr <= waddr_q;
    end else if (start_rd) begin
      sw_we   <= 1'b0;
      sw_phys <= acc_bank_q ? oper_bank : !oper_bank;
      sw_addr <= acc_entry_q;
    end
  end

  // The read buffer is read by software (GCL_RD_*): reset, loaded by each refresh.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdbuf_q <= 128'd0;
    end else if (done_rd) begin
      rdbuf_q <= sw_rdata;
    end
  end

  assign sw_wdata = sw_wdata_q;
  assign busy     = wr_pend_q || rd_pend_q;

  reg [31:0] list_rd;

  always @* begin
    list_rd = 32'd0;
    case (rb_addr)
      VG_TSEL_RD_GATES: begin
        list_rd[NC-1:0] = rdbuf_q[VG_TSEL_ENT_GATES_LSB+:NC];
        list_rd[9:8]    = rdbuf_q[VG_TSEL_ENT_OP_LSB+:2];
      end
      VG_TSEL_RD_INTERVAL: list_rd[29:0] = rdbuf_q[VG_TSEL_ENT_IVL_LSB+:30];
      VG_TSEL_RD_END: list_rd[29:0] = rdbuf_q[VG_TSEL_ENT_END_LSB+:30];
      default: list_rd = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_rdata <= 32'd0;
      rb_err   <= 1'b0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= rb_req && bad;
      rb_rdata <= (rb_req && !rb_wr && sel_valid) ? (is_list_rd ? list_rd : rd_val) : 32'd0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------
  wire wr_at_map = wr_ok && (rb_addr == VG_TSEL_PMAC_MAP);
  wire wr_at_ctrl = wr_ok && (rb_addr == VG_TSEL_GCL_CTRL);

  // A config change needs GATE_ENABLE in the same write.
  assign cfg_change = wr_at_ctrl && wd[CTRL_EN] && wd[CTRL_CC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmac_map_q <= {NC{1'b0}};
    end else if (wr_at_map) begin
      pmac_map_q <= wd[NC-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q <= 1'b0;
    end else if (wr_at_ctrl) begin
      gate_en_q <= wd[CTRL_EN];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_gates_q    <= {NC{1'b1}};
      admin_len_q      <= 9'd1;
      admin_base_ns_q  <= 30'd0;
      admin_base_sec_q <= 48'd0;
      admin_cycle_q    <= CYCLE_RST;
      admin_ext_q      <= 30'd0;
      hold_adv_q       <= 16'd0;
      rel_adv_q        <= 16'd0;
      gb_margin_q      <= MARGIN_RST;
      cbs_line_ovh_q   <= LINE_OVH_RST;
    end else if (wr_ok) begin
      case (rb_addr)
        VG_TSEL_ADMIN_GATES:       admin_gates_q <= wd[NC-1:0];
        VG_TSEL_ADMIN_LIST_LEN:    admin_len_q <= wd[8:0];
        VG_TSEL_ADMIN_BASE_NS:     admin_base_ns_q <= wd[29:0];
        VG_TSEL_ADMIN_BASE_SEC_LO: admin_base_sec_q[31:0] <= wd;
        VG_TSEL_ADMIN_BASE_SEC_HI: admin_base_sec_q[47:32] <= wd[15:0];
        VG_TSEL_ADMIN_CYCLE:       admin_cycle_q <= wd[29:0];
        VG_TSEL_ADMIN_CYCLE_EXT:   admin_ext_q <= wd[29:0];
        VG_TSEL_HOLD_ADV:          hold_adv_q <= wd[15:0];
        VG_TSEL_REL_ADV:           rel_adv_q <= wd[15:0];
        VG_TSEL_GB_MARGIN:         gb_margin_q <= wd[15:0];
        VG_TSEL_CBS_LINE_OVH:      cbs_line_ovh_q <= wd[7:0];
        default:                   admin_len_q <= admin_len_q;
      endcase
    end
  end

  // List access registers; the entry field advances after each list write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_entry_q <= {AW{1'b0}};
      acc_bank_q  <= 1'b0;
    end else if (wr_ok && (rb_addr == VG_TSEL_ACC_ADDR)) begin
      acc_entry_q <= wd[AW-1:0];
      acc_bank_q  <= wd[ADDR_BANK];
    end else if (done_wr) begin
      acc_entry_q <= acc_entry_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_gates_q <= 9'd0;
      acc_op_q    <= 2'd0;
      acc_ivl_q   <= 30'd0;
    end else if (wr_ok && (rb_addr == VG_TSEL_ACC_GATES)) begin
      acc_gates_q <= {1'b0, wd[7:0] & NC_MASK};
      acc_op_q    <= wd[9:8];
    end else if (wr_ok && (rb_addr == VG_TSEL_ACC_INTERVAL)) begin
      acc_ivl_q <= wd[29:0];
    end
  end

  // Shaper registers.
  genvar gs;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_cbs
      localparam [1:0] SI = gs;
      wire wr_s = wr_ok && in_cbs && (cbs_sel == SI);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cbs_en_q[gs]          <= 1'b0;
          cbs_class_q[gs*3+:3]  <= 3'd0;
          cbs_idle_q[gs*23+:23] <= 23'd0;
          cbs_send_q[gs*23+:23] <= 23'd0;
          cbs_hi_q[gs*23+:23]   <= 23'd0;
          cbs_lo_q[gs*23+:23]   <= 23'd0;
        end else if (wr_s) begin
          case (cbs_reg)
            CBS_R_CTRL: begin
              cbs_en_q[gs]         <= wd[8];
              cbs_class_q[gs*3+:3] <= wd[2:0] & CLS_MASK;
            end
            CBS_R_IDLE: cbs_idle_q[gs*23+:23] <= wd[22:0];
            CBS_R_SEND: cbs_send_q[gs*23+:23] <= wd[22:0];
            CBS_R_HI:   cbs_hi_q[gs*23+:23] <= wd[22:0];
            CBS_R_LO:   cbs_lo_q[gs*23+:23] <= wd[22:0];
            default:    cbs_en_q[gs] <= cbs_en_q[gs];
          endcase
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Event counters (in vg_tsel_gcl): a write of the register clears it.
  // ---------------------------------------------------------------------------------------
  assign clr_err  = wr_ok && (rb_addr == VG_TSEL_CFG_CHANGE_ERR);
  assign clr_late = wr_ok && (rb_addr == VG_TSEL_GCL_LATE);

  wire unused_w = &{1'b0, rb_wdata, acc_gates_q[8], rdbuf_q};

endmodule
