// vg_txq_host: host side of the TX queue manager (clk_host, the TXQ_HOST gated clock) and the
// crossings to and from clk_core: host FIFO, tail pulse, TX space status (free-running clk_host).
// Function: the AXI4-Stream slave. Forms the host FIFO word (octet count from TKEEP, class
// limited to NC-1, timestamp fields, abort, TLAST); TREADY = en && !full && run && !stop.
// en keeps TREADY low through the datapath reset and its first cycle after; a datapath reset
// released in the middle of a host frame discards the beats up to and including its TLAST
// (one event, crossed by a vg_cdc_pulse). pwr_q_stop_ingress stops the stream at the next
// frame boundary: a frame being sent is taken to its TLAST, then TREADY stays low and
// txq_ingress_stopped is 1. txq_host_idle: no TVALID, out of reset, the host FIFO empty as
// seen by its write side (the core side has taken every beat) and no tail pulse in flight.
// Latency: a beat accepted at an edge is in the host FIFO at that edge and visible to the core
// side (hf_empty low) 3 core edges later (4 when the edges are close; the pointer crosses on
// the free-running clk_core_aon, so a beat taken while TXQ_CORE opens is seen at its first
// edges); idle is registered;
// txq_tx_space follows the core-side status after 2 edges of clk_aon (3 when close).
// Handshakes: AXI4-Stream valid/ready; the FIFO is written only while not full and read with
// hf_rd_en only while hf_empty is low; the tail event is sent only while the pulse
// synchronizer is not busy (one per datapath reset at most).
module vg_txq_host #(
  parameter HOST_DW = 128,
  parameter NC      = 8,
  parameter HF_W    = 147,
  parameter HF_AW   = 4
) (
  // Clock (gated TXQ_HOST clock) and resets
  input  wire                 clk,
  input  wire                 rst_n,
  input  wire                 dp_rst_n,
  // Power: run level, quiesce ingress stop (clk_host levels), status
  input  wire                 pwr_run,
  input  wire                 pwr_q_stop_ingress,
  output wire                 txq_ingress_stopped,
  output wire                 txq_host_idle,
  // Host TX stream (AXI4-Stream slave)
  input  wire                 s_axis_tx_tvalid,
  output wire                 s_axis_tx_tready,
  input  wire [  HOST_DW-1:0] s_axis_tx_tdata,
  input  wire [HOST_DW/8-1:0] s_axis_tx_tkeep,
  input  wire                 s_axis_tx_tlast,
  input  wire [          2:0] s_axis_tx_tdest,
  input  wire [         10:0] s_axis_tx_tuser,
  // Core side of the crossings (TXQ_CORE gated clock, datapath reset): host FIFO read side,
  // discarded frame tail (one-cycle event); the free-running core clock for the host FIFO's
  // write-pointer synchronizer
  input  wire                 clk_core,
  input  wire                 clk_core_aon,
  input  wire                 dp_rst_core_n,
  input  wire                 hf_rd_en,
  output wire [     HF_W-1:0] hf_rdata,
  output wire                 hf_empty,
  output wire                 tail_ev_core,
  // TX space status: core-side register in, synchronized to the free-running host clock out
  input  wire                 clk_aon,
  input  wire [       NC-1:0] tx_space_core,
  output wire [       NC-1:0] txq_tx_space
);

  `include "vg_sideband.vh"

  localparam integer NBW = $clog2(HOST_DW / 8);
  localparam integer NC_M1 = NC - 1;
  localparam [2:0] CLASS_MAX = NC_M1[2:0];

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (HOST_DW != 64 && HOST_DW != 128) begin : g_check_host_dw
      vg_param_error_txq_host_dw u_param_error ();
    end
    if (NC < 2 || NC > 8 || HF_W != HOST_DW + NBW + 15) begin : g_check_nc
      vg_param_error_txq_host_nc u_param_error ();
    end
    if (HF_AW < 3 || HF_AW > 5) begin : g_check_hf_aw
      vg_param_error_txq_host_hf_aw u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Host FIFO word: octet count from TKEEP, class limit
  // ------------------------------------------------------------------------------------------
  reg  [ NBW-1:0] h_nbm1;
  wire [     2:0] h_class;
  wire [HF_W-1:0] hf_wdata;

  // TKEEP is contiguous from bit 0: octets - 1 is the index of its highest set bit.
  always @* begin : p_nbm1
    integer i;
    h_nbm1 = {NBW{1'b0}};
    for (i = 1; i < HOST_DW / 8; i = i + 1) begin
      if (s_axis_tx_tkeep[i]) begin
        h_nbm1 = i[NBW-1:0];
      end
    end
  end

  // Class values of NC and above select class NC - 1.
  generate
    if (NC == 8) begin : g_class_full
      assign h_class = s_axis_tx_tdest;
    end else begin : g_class_limit
      assign h_class = (s_axis_tx_tdest > CLASS_MAX) ? CLASS_MAX : s_axis_tx_tdest;
    end
  endgenerate

  assign hf_wdata = {
    s_axis_tx_tuser[VG_TXU_TSID_LSB+:VG_TXU_TSID_W],
    s_axis_tx_tuser[VG_TXU_TSCMD_LSB+:VG_TXU_TSCMD_W],
    h_class,
    s_axis_tx_tuser[VG_TXU_ABORT_BIT],
    s_axis_tx_tlast,
    h_nbm1,
    s_axis_tx_tdata
  };

  // ------------------------------------------------------------------------------------------
  // Stream position, reset and ingress stop. h_en_q keeps TREADY low through the datapath
  // reset and its first cycle after. h_mid_q (register reset only, so kept through a datapath
  // reset) records that the last transferred beat was not a TLAST: a datapath reset released
  // then leaves the host in the middle of a frame, and h_tail_q discards its beats up to and
  // including the next TLAST, so that a frame tail never becomes a frame. The ingress stop
  // acts only at a frame boundary (h_mid_q low), so a frame being sent is never cut; stop_now
  // is formed from registers, so TREADY has no path from TVALID.
  // ------------------------------------------------------------------------------------------
  reg  h_en_q;
  reg  h_mid_q;
  reg  h_tail_q;
  wire stop_now;
  wire h_xfer;
  wire h_mid_next;
  wire h_tail_next;
  wire hf_full;
  wire hf_wr_en;
  wire tail_ev;
  wire tail_busy;

  assign stop_now         = pwr_q_stop_ingress && !h_mid_q;
  // A closed TXQ_HOST clock (pwr_run low) shows not-ready: no beat is accepted on an edge the
  // unit does not see.
  assign s_axis_tx_tready = h_en_q && !hf_full && pwr_run && !stop_now;
  assign h_xfer           = s_axis_tx_tvalid && s_axis_tx_tready;
  assign h_mid_next       = h_xfer ? !s_axis_tx_tlast : h_mid_q;
  assign h_tail_next      = !h_en_q ? h_mid_q : (h_tail_q && !(h_xfer && s_axis_tx_tlast));
  assign tail_ev          = h_xfer && h_tail_q && s_axis_tx_tlast;
  assign hf_wr_en         = h_xfer && !h_tail_q;
  // Both terms are registers (h_mid_q here, the stop in pwr): the level holds while the clock
  // is closed, and a stop requested while the gate is closed at a boundary reads 1 at once.
  assign txq_ingress_stopped = stop_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_mid_q <= 1'b0;
    end else begin
      h_mid_q <= h_mid_next;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      h_en_q   <= 1'b0;
      h_tail_q <= 1'b0;
    end else begin
      h_en_q   <= 1'b1;
      h_tail_q <= h_tail_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Idle flag (power page, "Clock gating")
  // ------------------------------------------------------------------------------------------
  reg  idle_q;
  wire idle_next;
  wire hf_wr_empty;

  // TVALID held under the quiesce ingress stop (at a frame boundary) is no work: TREADY stays
  // low, and the power unit's TVALID wake is masked the same way until the stop is released.
  assign idle_next = (!s_axis_tx_tvalid || stop_now) && h_en_q && hf_wr_empty && !tail_busy &&
                     !tail_ev;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_next;
    end
  end

  assign txq_host_idle = idle_q;

  // ------------------------------------------------------------------------------------------
  // Crossings to clk_core: the host FIFO and the tail pulse synchronizer
  // ------------------------------------------------------------------------------------------
  wire [HF_AW:0] hf_wr_level;
  wire [HF_AW:0] hf_rd_level_unused;

  assign hf_wr_empty = hf_wr_level == {(HF_AW + 1) {1'b0}};

  vg_async_fifo #(
    .W          (HF_W),
    .AW         (HF_AW),
    .SYNC_STAGES(2)
  ) u_host_fifo (
    .wr_clk     (clk),
    .wr_rst_n   (dp_rst_n),
    .wr_en      (hf_wr_en),
    .wr_data    (hf_wdata),
    .wr_full    (hf_full),
    .wr_level   (hf_wr_level),
    .rd_clk     (clk_core),
    .rd_sync_clk(clk_core_aon),
    .rd_rst_n   (dp_rst_core_n),
    .rd_en      (hf_rd_en),
    .rd_data    (hf_rdata),
    .rd_empty   (hf_empty),
    .rd_level   (hf_rd_level_unused)
  );

  // A discarded frame tail is counted in clk_core (one per reset at most, so the pulse
  // synchronizer is never busy when it is used).
  vg_cdc_pulse u_tail_ev (
    .src_clk  (clk),
    .src_rst_n(dp_rst_n),
    .src_pulse(tail_ev),
    .src_busy (tail_busy),
    .dst_clk  (clk_core),
    .dst_rst_n(dp_rst_core_n),
    .dst_pulse(tail_ev_core)
  );

  // TX space status to the host. Each bit is its own level (no bit is decoded with another),
  // so bit-wise synchronizers are enough; the flops run on the free-running host clock, so
  // that a bit that falls while TXQ_HOST is closed reaches the port (TX queue page, "Host TX
  // space status"). Low through the datapath reset.
  vg_cdc_sync2 #(
    .W     (NC),
    .STAGES(2)
  ) u_space_sync (
    .clk  (clk_aon),
    .rst_n(dp_rst_n),
    .d    (tx_space_core),
    .q    (txq_tx_space)
  );

endmodule
