// Global register window (0x0000) in clk_core: identity, MAC control, frame lengths, configuration
// lock, interrupt cause/mask/pending, link status and the power registers (clock gating and
// quiesce, whose state comes from the gate controls and the sequencer). Answers every request on
// the next cycle. Interrupt causes are set by one-cycle events from the units and by any change of
// the link levels; a W1C write clears them, and a set in the same cycle wins over the clear.
module vg_pwr_glb_regs #(
  parameter integer HOST_DW      = 128,
  parameter integer NUM_CLASSES  = 8,
  parameter integer TX_BUF_BYTES = 65536,
  parameter integer RX_BUF_BYTES = 65536,
  parameter integer GCL_ENTRIES  = 256,
  parameter integer NUM_CBS      = 4,
  parameter integer HAS_25G      = 1
) (
  // clock and register reset (clk_core)
  input  wire        clk,
  input  wire        rst_n,
  // core register bus, this window
  input  wire        rb_req,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  output reg         rb_ack,
  output reg  [31:0] rb_rdata,
  output reg         rb_err,
  // configuration outputs (levels)
  output wire        pwr_tx_en,
  output wire        pwr_rx_en,
  output wire        pwr_speed_25g,
  output wire        pwr_soft_rst,
  output wire [13:0] pwr_max_len,
  output wire [13:0] pwr_jabber_len,
  output wire        rb_lock,
  // interrupt sources
  input  wire [24:0] irq_ev,             // VG_IRQ_W bits
  input  wire        prx_block_lock,
  input  wire        prx_hi_ber,
  input  wire        prx_signal_detect,
  input  wire [ 1:0] ra_fault_state,
  output reg         irq_core,
  // power management: configuration out, status in (clk_core)
  output wire [ 8:0] pwr_cg_en,
  output wire [ 7:0] pwr_cg_hold,
  output reg         pwr_wake_wr,        // one-cycle pulse: PWR_WAKE written with bit 0 set
  input  wire [ 8:0] cg_run,
  input  wire [ 8:0] cg_idle,
  input  wire [ 1:0] q_state,
  input  wire        q_wake,
  input  wire [ 2:0] q_reason,
  input  wire [19:0] q_bound,
  input  wire [19:0] q_time
);
  `include "vg_regmap.vh"
  `include "vg_mac.vh"
  `include "vg_sideband.vh"

  // The cause vector above is written out for VG_IRQ_W causes.
  generate
    if (VG_IRQ_W != 25) begin : g_check_irq_w
      vg_param_error_irq_w u_error ();
    end
  endgenerate

  // CONFIG register contents
  localparam integer CFG_HOST_B = HOST_DW / 8;
  localparam integer CFG_TXKB = (TX_BUF_BYTES == 65536) ? 6 : 2;
  localparam integer CFG_RXKB = (RX_BUF_BYTES == 65536) ? 6 : 2;
  localparam integer CFG_GCL = $clog2(GCL_ENTRIES);
  localparam [31:0]  CFG_VALUE   = (CFG_GCL << 28) | (CFG_RXKB << 24) | (CFG_TXKB << 20) |
                                   ((HAS_25G != 0 ? 1 : 0) << 16) | (NUM_CBS << 12) |
                                   (NUM_CLASSES << 8) | CFG_HOST_B;

  reg  [31:0] mac_ctrl_q;
  reg  [13:0] max_len_q;
  reg  [13:0] jabber_len_q;
  reg         lock_q;
  reg  [24:0] cause_q;
  reg  [24:0] mask_q;
  reg  [31:0] scratch_q;
  reg  [ 8:0] cg_en_q;
  reg  [ 7:0] cg_hold_q;
  reg  [ 3:0] link_prev_q;
  wire [ 4:0] link_w;
  wire [24:0] link_ev_w;
  wire [24:0] set_w;
  wire [24:0] clr_w;
  wire        wr_w;
  reg         known_w;
  reg         lockable_w;
  reg  [31:0] rdata_w;
  wire        wr_ok_w;
  wire        len_bad_w;

  assign link_w = {prx_signal_detect, ra_fault_state == VG_RS_REMOTE_FAULT,
                   ra_fault_state == VG_RS_LOCAL_FAULT, prx_hi_ber, prx_block_lock};
  assign link_ev_w = {21'd0, link_w[3:0] ^ link_prev_q};
  assign set_w     = irq_ev | link_ev_w;
  assign wr_w      = rb_req && rb_wr;
  // A frame length below the minimum frame would make every frame oversize or a jabber, and one
  // past the 14-bit field would be cut: such a write is refused with an error, changing nothing.
  assign len_bad_w = (rb_addr == VG_GLB_MAX_FRAME_LEN || rb_addr == VG_GLB_JABBER_LEN)
                     && (rb_wdata[13:0] < VG_MAC_MIN_FRAME[13:0] || rb_wdata[31:14] != 18'd0);
  assign wr_ok_w   = wr_w && known_w && !(lockable_w && lock_q) && !len_bad_w;
  assign clr_w     = (wr_ok_w && rb_addr == VG_GLB_IRQ_CAUSE) ? rb_wdata[24:0] : 25'd0;

  assign pwr_tx_en      = mac_ctrl_q[VG_MACCTL_TX_EN];
  assign pwr_rx_en      = mac_ctrl_q[VG_MACCTL_RX_EN];
  assign pwr_speed_25g  = mac_ctrl_q[VG_MACCTL_SPEED_25G];
  assign pwr_soft_rst   = mac_ctrl_q[VG_MACCTL_SOFT_RST];
  assign pwr_max_len    = max_len_q;
  assign pwr_jabber_len = jabber_len_q;
  assign rb_lock        = lock_q;
  assign pwr_cg_en      = cg_en_q;
  assign pwr_cg_hold    = cg_hold_q;

  // address decode and read multiplexer
  always @* begin
    known_w    = 1'b1;
    lockable_w = 1'b0;
    rdata_w    = 32'd0;
    case (rb_addr)
      VG_GLB_ID:            rdata_w = VG_GLB_ID_VALUE;
      VG_GLB_VERSION:       rdata_w = VG_GLB_VERSION_VALUE;
      VG_GLB_CONFIG:        rdata_w = CFG_VALUE;
      VG_GLB_MAC_CTRL:      rdata_w = mac_ctrl_q;
      VG_GLB_MAX_FRAME_LEN: begin
        rdata_w    = {18'd0, max_len_q};
        lockable_w = 1'b1;
      end
      VG_GLB_JABBER_LEN:    begin
        rdata_w    = {18'd0, jabber_len_q};
        lockable_w = 1'b1;
      end
      VG_GLB_CFG_LOCK:      rdata_w = {31'd0, lock_q};
      VG_GLB_IRQ_CAUSE:     rdata_w = {7'd0, cause_q};
      VG_GLB_IRQ_MASK:      rdata_w = {7'd0, mask_q};
      VG_GLB_LINK_STATUS:   rdata_w = {27'd0, link_w};
      VG_GLB_IRQ_PENDING:   rdata_w = {7'd0, cause_q & mask_q};
      VG_GLB_SCRATCH:       rdata_w = scratch_q;
      VG_GLB_PWR_CG_EN:     rdata_w = {23'd0, cg_en_q};
      VG_GLB_PWR_CG_HOLD:   rdata_w = {24'd0, cg_hold_q};
      VG_GLB_PWR_CG_STATUS: rdata_w = {7'd0, cg_idle, 7'd0, cg_run};
      VG_GLB_PWR_Q_STATUS:  rdata_w = {21'd0, q_reason, 3'd0, q_wake, 2'd0, q_state};
      VG_GLB_PWR_WAKE:      rdata_w = 32'd0;
      VG_GLB_PWR_Q_BOUND:   rdata_w = {12'd0, q_bound};
      VG_GLB_PWR_Q_TIME:    rdata_w = {12'd0, q_time};
      default:              known_w = 1'b0;
    endcase
  end

  // bus answer, one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      // Error: an unknown address, or a write refused (locked or out-of-range length).
      rb_err   <= rb_req && (!known_w || (wr_w && !wr_ok_w));
      rb_rdata <= (rb_req && !rb_wr && known_w) ? rdata_w : 32'd0;
    end
  end

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_ctrl_q   <= 32'd0;
      max_len_q    <= VG_MAC_MAX_LEN_DEF[13:0];
      jabber_len_q <= VG_MAC_JABBER_DEF[13:0];
      lock_q       <= 1'b0;
      mask_q       <= 25'd0;
      scratch_q    <= 32'd0;
      cg_en_q      <= 9'd0;
      cg_hold_q    <= VG_PWR_CG_HOLD_DEF[7:0];
    end else if (wr_ok_w) begin
      case (rb_addr)
        VG_GLB_MAC_CTRL: begin
          mac_ctrl_q[VG_MACCTL_TX_EN]     <= rb_wdata[VG_MACCTL_TX_EN];
          mac_ctrl_q[VG_MACCTL_RX_EN]     <= rb_wdata[VG_MACCTL_RX_EN];
          mac_ctrl_q[VG_MACCTL_SPEED_25G] <= rb_wdata[VG_MACCTL_SPEED_25G] && (HAS_25G != 0);
          mac_ctrl_q[VG_MACCTL_SOFT_RST]  <= rb_wdata[VG_MACCTL_SOFT_RST];
        end
        VG_GLB_MAX_FRAME_LEN: max_len_q    <= rb_wdata[13:0];
        VG_GLB_JABBER_LEN:    jabber_len_q <= rb_wdata[13:0];
        VG_GLB_CFG_LOCK:      lock_q       <= lock_q | rb_wdata[0];
        VG_GLB_IRQ_MASK:      mask_q       <= rb_wdata[24:0];
        VG_GLB_SCRATCH:       scratch_q    <= rb_wdata;
        VG_GLB_PWR_CG_EN:     cg_en_q      <= rb_wdata[8:0];
        VG_GLB_PWR_CG_HOLD:   cg_hold_q    <= rb_wdata[7:0];
        default: ;
      endcase
    end
  end

  // PWR_WAKE: write 1 gives one wake event; the register reads 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_wake_wr <= 1'b0;
    end else begin
      pwr_wake_wr <= wr_ok_w && (rb_addr == VG_GLB_PWR_WAKE) && rb_wdata[0];
    end
  end

  // interrupt causes and the level towards the host
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q     <= 25'd0;
      link_prev_q <= 4'd0;
      irq_core    <= 1'b0;
    end else begin
      cause_q     <= (cause_q & ~clr_w) | set_w;
      link_prev_q <= link_w[3:0];
      irq_core    <= |(cause_q & mask_q);
    end
  end
endmodule
