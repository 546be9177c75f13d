// vg_tsu_regs: time-stamp unit register window (0xA000) in clk_core.
//
// Function: control, status (W1C), commands (self-clearing set and step pulses), the time
// read with its latch, increment, set and offset values, PPS width, capture registers,
// latency adjusts (lockable) and the 32-bit saturating TSU_NO_RECORD counter (datapath reset,
// cleared by a write of any value; the write wins over an event in its cycle). Dropped
// completions set CPL_OVERFLOW here and are counted by the statistics unit. Configuration and
// the capture registers use the register reset and survive a soft reset.
// Latency: rb_ack, rb_rdata and rb_err one cycle after rb_req; set_go and step_go are high in
// the cycle after the request of a TSU_CMD write.
// Handshakes: one access at a time (core register bus).
module vg_tsu_regs (
  input  wire        clk,
  input  wire        rst_n,        // register reset
  input  wire        dp_rst_n,     // datapath reset (counters)
  // core register bus
  input  wire        rb_req,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        rb_ack,
  output wire [31:0] rb_rdata,
  output wire        rb_err,
  // time, for reads
  input  wire [47:0] time_sec,
  input  wire [29:0] time_ns,
  input  wire [31:0] time_frac,
  // configuration and commands
  output wire        rx_ts_en,
  output wire        pps_en,
  output wire [ 1:0] cap_edge,
  output wire [31:0] incr,
  output wire        set_go,
  output wire        step_go,
  output wire [47:0] set_sec,
  output wire [29:0] set_ns,
  output wire [47:0] ofs_sec,
  output wire [29:0] ofs_ns,
  output wire        ofs_neg,
  output wire [31:0] pps_width,
  output wire [23:0] egress_lat,
  output wire [23:0] ingress_lat,
  // capture
  input  wire        cap_new,
  input  wire [47:0] cap_sec,
  input  wire [29:0] cap_ns,
  input  wire        cap_ovr,
  output wire        cap_valid,
  // events
  input  wire        cpl_drop_ev,
  input  wire        no_rec_ev
);

  `include "vg_regmap.vh"
  `include "vg_tsu_impl.vh"

  generate
    if (VG_TSU_NS_W != 30) begin : g_check
      vg_param_error_tsu_regs_ns u_param_error ();
    end
  endgenerate

  function automatic [31:0] sat_inc;
    input [31:0] cnt;
    begin
      sat_inc = (cnt == 32'hffff_ffff) ? cnt : cnt + 32'd1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------
  reg  [ 5:0] ctrl_q;
  reg         st_ovf_q;
  reg         st_capv_q;
  reg         st_capo_q;
  reg         set_go_q;
  reg         step_go_q;
  reg  [31:0] incr_q;
  reg  [29:0] set_ns_q;
  reg  [47:0] set_sec_q;
  reg  [29:0] ofs_ns_q;
  reg         ofs_neg_q;
  reg  [47:0] ofs_sec_q;
  reg  [31:0] pps_w_q;
  reg  [29:0] cap_ns_q;
  reg  [47:0] cap_sec_q;
  reg  [23:0] eg_q;
  reg  [23:0] ig_q;
  reg  [47:0] tl_sec_q;
  reg  [31:0] tl_frac_q;
  reg  [31:0] cnt_norec_q;
  reg         ack_q;
  reg  [31:0] rdata_q;
  reg         err_q;

  // ---------------------------------------------------------------------------------------
  // Decode.
  // ---------------------------------------------------------------------------------------
  reg         known;
  reg         bad_val;
  reg         lockable;
  reg  [31:0] rdata_d;
  wire        ns_big = rb_wdata >= VG_TSU_NS_PER_S;

  always @* begin
    known    = 1'b1;
    bad_val  = 1'b0;
    lockable = 1'b0;
    rdata_d  = 32'd0;
    case (rb_addr)
      VG_TSU_CTRL:        rdata_d = {26'd0, ctrl_q};
      VG_TSU_STATUS:      rdata_d = {29'd0, st_capo_q, st_capv_q, st_ovf_q};
      VG_TSU_CMD:         rdata_d = 32'd0;
      VG_TSU_TIME_NS:     rdata_d = {2'd0, time_ns};
      VG_TSU_TIME_SEC_LO: rdata_d = tl_sec_q[31:0];
      VG_TSU_TIME_SEC_HI: rdata_d = {16'd0, tl_sec_q[47:32]};
      VG_TSU_TIME_FRAC:   rdata_d = tl_frac_q;
      VG_TSU_INCR:        rdata_d = incr_q;
      VG_TSU_SET_NS: begin
        rdata_d = {2'd0, set_ns_q};
        bad_val = ns_big;
      end
      VG_TSU_SET_SEC_LO:  rdata_d = set_sec_q[31:0];
      VG_TSU_SET_SEC_HI:  rdata_d = {16'd0, set_sec_q[47:32]};
      VG_TSU_OFS_NS: begin
        rdata_d = {2'd0, ofs_ns_q};
        bad_val = ns_big;
      end
      VG_TSU_OFS_SEC_LO:  rdata_d = ofs_sec_q[31:0];
      VG_TSU_OFS_SEC_HI:  rdata_d = {ofs_neg_q, 15'd0, ofs_sec_q[47:32]};
      VG_TSU_PPS_WIDTH:   rdata_d = pps_w_q;
      VG_TSU_CAP_NS:      rdata_d = {2'd0, cap_ns_q};
      VG_TSU_CAP_SEC_LO:  rdata_d = cap_sec_q[31:0];
      VG_TSU_CAP_SEC_HI:  rdata_d = {16'd0, cap_sec_q[47:32]};
      VG_TSU_EGRESS_LAT: begin
        rdata_d  = {8'd0, eg_q};
        lockable = 1'b1;
      end
      VG_TSU_INGRESS_LAT: begin
        rdata_d  = {8'd0, ig_q};
        lockable = 1'b1;
      end
      VG_TSU_NO_RECORD:   rdata_d = cnt_norec_q;
      default:            known = 1'b0;
    endcase
  end

  wire err_d = !known || (rb_wr && (bad_val || (lockable && rb_lock)));
  wire wr_ok = rb_req && rb_wr && !err_d;
  wire rd_time = rb_req && !rb_wr && (rb_addr == VG_TSU_TIME_NS);

  function automatic wr_at;
    input [11:0] a;
    begin
      wr_at = wr_ok && (rb_addr == a);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Control state (register reset).
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q    <= VG_TSU_CTRL_RESET[5:0];
      st_ovf_q  <= 1'b0;
      st_capv_q <= 1'b0;
      st_capo_q <= 1'b0;
      set_go_q  <= 1'b0;
      step_go_q <= 1'b0;
      incr_q    <= VG_TSU_INCR_RESET;
      set_ns_q  <= 30'd0;
      set_sec_q <= 48'd0;
      ofs_ns_q  <= 30'd0;
      ofs_neg_q <= 1'b0;
      ofs_sec_q <= 48'd0;
      pps_w_q   <= VG_TSU_PPS_WIDTH_RESET;
      cap_ns_q  <= 30'd0;
      cap_sec_q <= 48'd0;
      eg_q      <= 24'd0;
      ig_q      <= 24'd0;
      ack_q     <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      ack_q     <= rb_req;
      err_q     <= rb_req && err_d;
      set_go_q  <= wr_at(VG_TSU_CMD) && rb_wdata[VG_TSU_CMD_SET];
      step_go_q <= wr_at(VG_TSU_CMD) && rb_wdata[VG_TSU_CMD_STEP];
      if (wr_at(VG_TSU_CTRL)) begin
        ctrl_q <= {rb_wdata[5:4], 2'b00, rb_wdata[1:0]};
      end
      // Status: an event sets, a write of 1 clears; the event wins.
      if (wr_at(VG_TSU_STATUS) && rb_wdata[VG_TSU_ST_CPL_OVF]) begin
        st_ovf_q <= 1'b0;
      end
      if (cpl_drop_ev) begin
        st_ovf_q <= 1'b1;
      end
      if (wr_at(VG_TSU_STATUS) && rb_wdata[VG_TSU_ST_CAP_VALID]) begin
        st_capv_q <= 1'b0;
      end
      if (cap_new) begin
        st_capv_q <= 1'b1;
        cap_ns_q  <= cap_ns;
        cap_sec_q <= cap_sec;
      end
      if (wr_at(VG_TSU_STATUS) && rb_wdata[VG_TSU_ST_CAP_OVR]) begin
        st_capo_q <= 1'b0;
      end
      if (cap_ovr) begin
        st_capo_q <= 1'b1;
      end
      if (wr_at(VG_TSU_INCR)) begin
        incr_q <= rb_wdata;
      end
      if (wr_at(VG_TSU_SET_NS)) begin
        set_ns_q <= rb_wdata[29:0];
      end
      if (wr_at(VG_TSU_SET_SEC_LO)) begin
        set_sec_q[31:0] <= rb_wdata;
      end
      if (wr_at(VG_TSU_SET_SEC_HI)) begin
        set_sec_q[47:32] <= rb_wdata[15:0];
      end
      if (wr_at(VG_TSU_OFS_NS)) begin
        ofs_ns_q <= rb_wdata[29:0];
      end
      if (wr_at(VG_TSU_OFS_SEC_LO)) begin
        ofs_sec_q[31:0] <= rb_wdata;
      end
      if (wr_at(VG_TSU_OFS_SEC_HI)) begin
        ofs_sec_q[47:32] <= rb_wdata[15:0];
        ofs_neg_q        <= rb_wdata[VG_TSU_OFS_NEG];
      end
      if (wr_at(VG_TSU_PPS_WIDTH)) begin
        pps_w_q <= rb_wdata;
      end
      if (wr_at(VG_TSU_EGRESS_LAT)) begin
        eg_q <= rb_wdata[23:0];
      end
      if (wr_at(VG_TSU_INGRESS_LAT)) begin
        ig_q <= rb_wdata[23:0];
      end
    end
  end

  // Read data (a datapath register with an enable).
  always @(posedge clk) begin
    if (rb_req) begin
      rdata_q <= (err_d || rb_wr) ? 32'd0 : rdata_d;
    end
  end

  // Latched time (TSU_TIME_SEC_*, TSU_TIME_FRAC, read by software): reset, loaded by the
  // TSU_TIME_NS read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_sec_q  <= 48'd0;
      tl_frac_q <= 32'd0;
    end else if (rd_time) begin
      tl_sec_q  <= time_sec;
      tl_frac_q <= time_frac;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counters (datapath reset).
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      cnt_norec_q <= 32'd0;
    end else begin
      if (wr_at(VG_TSU_NO_RECORD)) begin
        cnt_norec_q <= 32'd0;
      end else if (no_rec_ev) begin
        cnt_norec_q <= sat_inc(cnt_norec_q);
      end
    end
  end

  wire unused_w = &{1'b0, rb_wdata[30], rb_wdata[3:2]};

  assign rb_ack      = ack_q;
  assign rb_rdata    = ack_q ? rdata_q : 32'd0;
  assign rb_err      = err_q;
  assign rx_ts_en    = ctrl_q[VG_TSU_CTRL_RX_TS_EN];
  assign pps_en      = ctrl_q[VG_TSU_CTRL_PPS_EN];
  assign cap_edge    = ctrl_q[VG_TSU_CTRL_CAP_LSB+:2];
  assign incr        = incr_q;
  assign set_go      = set_go_q;
  assign step_go     = step_go_q;
  assign set_sec     = set_sec_q;
  assign set_ns      = set_ns_q;
  assign ofs_sec     = ofs_sec_q;
  assign ofs_ns      = ofs_ns_q;
  assign ofs_neg     = ofs_neg_q;
  assign pps_width   = pps_w_q;
  assign egress_lat  = eg_q;
  assign ingress_lat = ig_q;
  assign cap_valid   = st_capv_q;

endmodule
