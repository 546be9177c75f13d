// vg_stats_regs: STATS register window (0xB000): control, commands, status and counters.
//
// Function: decodes the core register bus. Control registers answer one cycle after the
// request. A counter low-word read or write becomes one operation of the counter pipe that
// holds the counter (TX or RX, window A or B; vg_stats_dir picks the pipe); the answer comes
// when that pipe acknowledges (five cycles after the request), the high word of a read is
// latched for a following read of the high word. A pipe that does not answer within ACK_WAIT
// cycles (it is in datapath reset) ends the access with an error. Offsets that name no counter
// answer an error. STATUS.INIT_DONE is 0 while the datapath is in reset and in the cycle after
// (clr_busy covers it, so no command starts then).
// The per stream filter window (0xD000, rb_req_psf, psf_rb_*) holds counters only: counter k
// of filter f at 0x40 f + 8 k, through the PSF pipes, with the controls of this window.
// Latency: rb_ack 1 cycle after rb_req (control, high words, errors) or 5 cycles (counters).
// Handshakes: core register bus, one access at a time over both windows; sw_req_* one-cycle
// operation requests.
module vg_stats_regs #(
  parameter integer NUM_CLASSES = 8,
  parameter integer FILTERS     = 32
) (
  // Clock and register reset
  input  wire        clk,
  input  wire        rst_n,
  // Core register bus
  input  wire        rb_req,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  output reg         rb_ack,
  output reg  [31:0] rb_rdata,
  output reg         rb_err,
  // Core register bus, per stream filter window (the same rb_wr, rb_addr, rb_wdata)
  input  wire        rb_req_psf,
  output reg         psf_rb_ack,
  output reg  [31:0] psf_rb_rdata,
  output reg         psf_rb_err,
  // Counter operations: window select one-hot {RX B, RX A, TX B, TX A}
  output reg  [ 3:0] sw_req,
  output reg  [ 2:0] sw_kind,
  output reg  [ 6:0] sw_idx,
  output reg  [63:0] sw_wdata,
  output reg         sw_cor,
  input  wire        sw_ack_tx,
  input  wire [63:0] sw_rdata_tx,
  input  wire        sw_ack_rx,
  input  wire [63:0] sw_rdata_rx,
  // Counter operations of the PSF pipes (pipe p: filters 16 p .. 16 p + 15)
  output reg  [ 1:0] sw_req_psf,
  input  wire        sw_ack_psf,
  input  wire [63:0] sw_rdata_psf,
  // Commands and status
  output wire        cmd_snapshot,
  output wire        cmd_clear,
  input  wire        snap_busy,
  input  wire        clr_busy,
  input  wire        init_busy,
  input  wire        snap_done_ev,
  input  wire [ 3:0] lost,
  // A counter operation is pending (requested, not yet answered)
  output wire        busy
);
  `include "vg_regmap.vh"
  `include "vg_stats_impl.vh"

  localparam [8:0] CLS_W = (9'd1 << NUM_CLASSES) - 9'd1;
  localparam [7:0] CLS = CLS_W[7:0];
  localparam [63:0] TXB_DEF = {24'd0, CLS, 8'd0, CLS, 9'd0, 7'h7f};
  localparam [63:0] RXB_DEF = {16'd0, CLS, CLS, CLS, CLS, 9'd0, 7'h7f};
  localparam integer ACK_WAIT = 8;
  localparam [5:0] FILTERS6 = FILTERS[5:0];

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  wire [11:0] off_txb_w;
  wire [11:0] off_rxb_w;
  wire        unused_off_w;
  reg  [ 3:0] pipe_w;
  reg  [ 6:0] idx_w;
  reg         cnt_w;
  reg         cnt_def_w;
  reg         known_w;
  reg  [31:0] rdata_w;
  reg         ctrl_cor_q;
  reg         ctrl_snap_sel_q;
  reg  [31:0] wr_hi_q;
  reg  [31:0] rd_hi_q;
  reg         snap_done_q;
  reg         ovf_q;
  reg  [31:0] ovf_cnt_q;

  assign off_txb_w = rb_addr - VG_STATS_TXB_BASE;
  assign off_rxb_w = rb_addr - VG_STATS_RXB_BASE;
  // Only the counter number bits of the offsets are used; the range comes from rb_addr.
  assign unused_off_w = &{1'b0, off_txb_w[11:9], off_txb_w[2:0], off_rxb_w[11:9],
                          off_rxb_w[2:0]};

  always @* begin
    pipe_w    = 4'd0;
    idx_w     = 7'd0;
    cnt_w     = 1'b0;
    cnt_def_w = 1'b0;
    if (rb_addr[11:8] == VG_STATS_TXA_BASE[11:8]) begin
      pipe_w    = 4'b0001;
      idx_w     = {2'd0, rb_addr[7:3]};
      cnt_w     = 1'b1;
      cnt_def_w = VG_SC_TXA_DEFINED[rb_addr[7:3]];
    end else if (rb_addr[11:8] == 4'h5 || rb_addr[11:8] == 4'h6) begin
      pipe_w    = 4'b0010;
      idx_w     = {1'b0, off_txb_w[8:3]};
      cnt_w     = 1'b1;
      cnt_def_w = TXB_DEF[off_txb_w[8:3]];
    end else if (rb_addr[11:8] == VG_STATS_RXA_BASE[11:8]) begin
      pipe_w    = 4'b0100;
      idx_w     = {2'd0, rb_addr[7:3]};
      cnt_w     = 1'b1;
      cnt_def_w = VG_SC_RXA_DEFINED[rb_addr[7:3]];
    end else if (rb_addr[11:8] == 4'h9 || rb_addr[11:8] == 4'ha) begin
      pipe_w    = 4'b1000;
      idx_w     = {1'b0, off_rxb_w[8:3]};
      cnt_w     = 1'b1;
      cnt_def_w = RXB_DEF[off_rxb_w[8:3]];
    end
  end

  // Per stream filter window: every offset below 0x40 x FILTERS with k < 6 is a counter.
  wire [4:0] pf_f_w = rb_addr[10:6];
  wire [2:0] pf_k_w = rb_addr[5:3];
  wire       pf_def_w = !rb_addr[11] && ({1'b0, pf_f_w} < FILTERS6) && (pf_k_w < 3'd6);
  wire [1:0] pf_pipe_w = (FILTERS > 16 && pf_f_w[4]) ? 2'b10 : 2'b01;
  wire [6:0] pf_idx_w = {pf_f_w[3:0], pf_k_w};

  // Control registers and the high words.
  always @* begin
    known_w = 1'b1;
    rdata_w = 32'd0;
    if (cnt_w) begin
      known_w = cnt_def_w;
      rdata_w = rb_addr[2] ? rd_hi_q : 32'd0;
    end else begin
      case (rb_addr)
        VG_STATS_CTRL:      rdata_w = {30'd0, ctrl_snap_sel_q, ctrl_cor_q};
        VG_STATS_CMD:       rdata_w = 32'd0;
        VG_STATS_STATUS:    rdata_w = {27'd0, !init_busy, ovf_q, clr_busy, snap_busy, snap_done_q};
        VG_STATS_OVF_COUNT: rdata_w = ovf_cnt_q;
        VG_STATS_WR_HI:     rdata_w = wr_hi_q;
        default:            known_w = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Access sequencing
  // ---------------------------------------------------------------------------------------
  wire        op_w;
  wire        op_psf_w;
  wire        wr_ok_w;
  reg         pend_q;
  reg         pend_rx_q;
  reg         pend_psf_q;
  reg  [ 3:0] wait_q;
  wire        pend_ack_w;
  wire [63:0] pend_data_w;
  wire        timeout_w;

  // A counter low word (read or write) goes through a pipe; everything else answers at once.
  assign op_w        = rb_req && cnt_w && cnt_def_w && !rb_addr[2];
  assign op_psf_w    = rb_req_psf && pf_def_w && !rb_addr[2];
  assign wr_ok_w     = rb_req && rb_wr && known_w && !cnt_w;
  assign pend_ack_w  = pend_q && (pend_psf_q ? sw_ack_psf : (pend_rx_q ? sw_ack_rx : sw_ack_tx));
  assign pend_data_w = pend_psf_q ? sw_rdata_psf : (pend_rx_q ? sw_rdata_rx : sw_rdata_tx);
  assign timeout_w   = pend_q && !pend_ack_w && (wait_q == ACK_WAIT[3:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_req       <= 4'd0;
      sw_req_psf   <= 2'd0;
      pend_q       <= 1'b0;
      pend_rx_q    <= 1'b0;
      pend_psf_q   <= 1'b0;
      wait_q       <= 4'd0;
      rb_ack       <= 1'b0;
      rb_err       <= 1'b0;
      rb_rdata     <= 32'd0;
      psf_rb_ack   <= 1'b0;
      psf_rb_err   <= 1'b0;
      psf_rb_rdata <= 32'd0;
    end else begin
      sw_req       <= op_w ? pipe_w : 4'd0;
      sw_req_psf   <= op_psf_w ? pf_pipe_w : 2'd0;
      rb_ack       <= 1'b0;
      rb_err       <= 1'b0;
      rb_rdata     <= 32'd0;
      psf_rb_ack   <= 1'b0;
      psf_rb_err   <= 1'b0;
      psf_rb_rdata <= 32'd0;
      if (op_w || op_psf_w) begin
        pend_q     <= 1'b1;
        pend_rx_q  <= pipe_w[2] || pipe_w[3];
        pend_psf_q <= op_psf_w;
        wait_q     <= 4'd0;
      end else if (pend_ack_w || timeout_w) begin
        pend_q <= 1'b0;
        if (pend_psf_q) begin
          psf_rb_ack   <= 1'b1;
          psf_rb_err   <= timeout_w;
          psf_rb_rdata <= timeout_w ? 32'd0 : pend_data_w[31:0];
        end else begin
          rb_ack   <= 1'b1;
          rb_err   <= timeout_w;
          rb_rdata <= timeout_w ? 32'd0 : pend_data_w[31:0];
        end
      end else if (pend_q) begin
        wait_q <= wait_q + 4'd1;
      end else if (rb_req) begin
        rb_ack   <= 1'b1;
        rb_err   <= !known_w;
        rb_rdata <= (known_w && !rb_wr) ? rdata_w : 32'd0;
      end else if (rb_req_psf) begin
        // A high word reads the latch; a write to it is ignored.
        psf_rb_ack   <= 1'b1;
        psf_rb_err   <= !pf_def_w;
        psf_rb_rdata <= (pf_def_w && !rb_wr) ? rd_hi_q : 32'd0;
      end
    end
  end

  assign busy = pend_q || (sw_req != 4'd0) || (sw_req_psf != 2'd0);

  // Operation fields, held from the request to the answer.
  always @(posedge clk) begin
    if (op_w || op_psf_w) begin
      sw_idx   <= op_psf_w ? pf_idx_w : idx_w;
      sw_wdata <= {wr_hi_q, rb_wdata};
      sw_cor   <= ctrl_cor_q && !rb_wr && !ctrl_snap_sel_q;
      if (rb_wr) begin
        sw_kind <= VG_SOP_WRITE;
      end else if (ctrl_snap_sel_q) begin
        sw_kind <= VG_SOP_READ_SNAP;
      end else begin
        sw_kind <= VG_SOP_READ;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hi_q <= 32'd0;
    end else if (pend_ack_w && !timeout_w) begin
      rd_hi_q <= pend_data_w[63:32];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control, commands, status
  // ---------------------------------------------------------------------------------------
  wire        cmd_w;
  wire        ovf_any_w;
  wire [31:0] ovf_sum_w;

  assign cmd_w        = wr_ok_w && rb_addr == VG_STATS_CMD;
  assign cmd_snapshot = cmd_w && rb_wdata[VG_STATS_CMD_SNAPSHOT] && !snap_busy && !clr_busy;
  assign cmd_clear    = cmd_w && rb_wdata[VG_STATS_CMD_CLEAR] && !snap_busy && !clr_busy &&
                        !rb_wdata[VG_STATS_CMD_SNAPSHOT];
  assign ovf_any_w    = lost != 4'd0;
  assign ovf_sum_w    = ovf_cnt_q + {28'd0, lost};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cor_q      <= 1'b0;
      ctrl_snap_sel_q <= 1'b0;
      wr_hi_q         <= 32'd0;
      snap_done_q     <= 1'b0;
      ovf_q           <= 1'b0;
      ovf_cnt_q       <= 32'd0;
    end else begin
      if (wr_ok_w && rb_addr == VG_STATS_CTRL) begin
        ctrl_cor_q      <= rb_wdata[VG_STATS_CTRL_COR];
        ctrl_snap_sel_q <= rb_wdata[VG_STATS_CTRL_SNAP_SEL];
      end
      if (wr_ok_w && rb_addr == VG_STATS_WR_HI) begin
        wr_hi_q <= rb_wdata;
      end
      if (cmd_snapshot) begin
        snap_done_q <= 1'b0;
      end else if (snap_done_ev) begin
        snap_done_q <= 1'b1;
      end
      if (ovf_any_w) begin
        ovf_q <= 1'b1;
      end else if (wr_ok_w && rb_addr == VG_STATS_STATUS && rb_wdata[3]) begin
        ovf_q <= 1'b0;
      end
      if (ovf_any_w) begin
        ovf_cnt_q <= (ovf_sum_w < ovf_cnt_q) ? 32'hffff_ffff : ovf_sum_w;
      end else if (wr_ok_w && rb_addr == VG_STATS_OVF_COUNT) begin
        ovf_cnt_q <= 32'd0;
      end
    end
  end

endmodule
