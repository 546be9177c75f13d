// vg_pcs_tx_pma: PMA-side block source of the transmit PCS, clk_tx_pma (stage P0, decision).
//
// Function: a slot counter runs 0..32; slots 0..31 carry a block (phase 2k), slot 32 none. In a
// block slot: when the last block taken from the FIFO left no frame open and the FIFO level is
// below VG_PTX_LOW_MARK, an idle block is inserted without a pop (LBLOCK_T instead while no
// block has been read since reset); when the FIFO is empty inside a frame the error block is
// sent (underflow); otherwise the FIFO head is popped. The first block after reset is popped
// in slot 0 (LBLOCK_T until then). Inserted idles and underflows give one-cycle event pulses;
// inserted idles also advance an 8-bit count, exported Gray coded. A
// popped marked block gives a timestamp record {number, depth, idles, phase} and steps the
// marked-pop count (Gray coded, registered at the popping edge: the core times the step). The
// record phase is the bit position of the block's first bit in its PMA word: 2k through the
// gearbox, k with BASE-R FEC on (fec_en).
// Latency: the selected block is combinational from the FIFO output register and levels; the
// scrambler (vg_pcs_tx_scr) registers it, in the same stage, at the popping edge. Events and
// the timestamp record are registered at that edge.
// Handshakes: rd_en pops the FIFO head (only while rd_empty is low); ts_push writes one record
// into the staging FIFO (the caller drops it when that FIFO is full).
module vg_pcs_tx_pma (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // BASE-R FEC on (synchronized quasi-static level): the record phase is the slot
  input  wire        fec_en,
  // Block FIFO read side
  input  wire [81:0] fifo_data,   // VG_PTX_FIFO_W bits
  input  wire        fifo_empty,
  input  wire [ 5:0] fifo_level,  // read level, zero-extended to 6 bits
  output wire        fifo_rd_en,
  // Block out (combinational, to the scrambler of the same stage)
  output wire        blk_valid,
  output wire [65:0] blk,
  output wire [ 5:0] blk_phase,
  // Timestamp record
  output wire        ts_push,
  output wire [23:0] ts_rec,      // VG_PTX_TS_W bits
  output wire [ 2:0] mk_gray,     // marked-pop count, Gray coded (VG_PTX_MK_W bits)
  // Events (one-cycle pulses) and the Gray-coded insertion count
  output wire        ev_idle,
  output wire        ev_uflow,
  output wire [ 7:0] ins_gray     // VG_PTX_INS_W bits
);

  `include "vg_pcs.vh"
  `include "vg_xgmii.vh"
  `include "vg_pcs_impl.vh"

  // The port widths above are written out; they must match the implementation constants.
  generate
    if ((VG_PTX_FIFO_W != 82) || (VG_PTX_FIFO_AW > 5) || (VG_PTX_TS_W != 24) ||
        (VG_PTX_INS_W != 8) || (VG_PTX_MK_W != 3) ||
        (VG_PTX_MK_W + VG_PTX_DEP_W + VG_PTX_INS_W + 7 != VG_PTX_TS_W)) begin : g_check_w
      vg_param_error_port_width u_param_error ();
    end
  endgenerate

  localparam integer LOW_MARK_I = VG_PTX_LOW_MARK;
  localparam [5:0] LOW_MARK = LOW_MARK_I[5:0];

  reg  [VG_PCS_SLOT_W-1:0] slot_q;
  reg                      in_frame_q;  // the last block read left a frame open
  reg                      started_q;  // a block has been read since reset
  reg  [ VG_PTX_INS_W-1:0] ins_cnt_q;
  reg  [ VG_PTX_INS_W-1:0] ins_gray_q;

  wire                     slot_blk = (slot_q != VG_PCS_SLOT_LAST);
  wire                     low = (fifo_level < LOW_MARK);
  // The first block after reset is read in slot 0, so that block i written after the datapath
  // reset leaves in slot i mod 32 until an idle is inserted (the time-stamp unit's phase
  // prediction starts from that without a record).
  wire                     wait_slot0 = !started_q && (slot_q != {VG_PCS_SLOT_W{1'b0}});
  // Exactly one of insert, uflow and pop in a block slot. pop implies a stored word: outside a
  // frame the level is at least the low mark, inside a frame the FIFO is not empty.
  wire                     insert = slot_blk && !in_frame_q && (low || wait_slot0);
  wire                     uflow = slot_blk && in_frame_q && fifo_empty;
  wire                     pop = slot_blk && !insert && !uflow;
  wire                     count_ins = insert && started_q;
  wire [ VG_PTX_INS_W-1:0] ins_cnt_next = ins_cnt_q + {{(VG_PTX_INS_W - 1) {1'b0}}, count_ins};
  wire [ VG_PTX_INS_W-1:0] ins_gray_next = ins_cnt_next ^ (ins_cnt_next >> 1);
  wire [VG_PCS_SLOT_W-1:0] slot_next = slot_blk ? slot_q + 6'd1 : {VG_PCS_SLOT_W{1'b0}};

  assign fifo_rd_en = pop;

  // Slot counter and insertion count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q     <= {VG_PCS_SLOT_W{1'b0}};
      ins_cnt_q  <= {VG_PTX_INS_W{1'b0}};
      ins_gray_q <= {VG_PTX_INS_W{1'b0}};
    end else begin
      slot_q     <= slot_next;
      ins_cnt_q  <= ins_cnt_next;
      ins_gray_q <= ins_gray_next;
    end
  end

  // Frame state of the last block read, and whether one has been read since reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      started_q  <= 1'b0;
    end else if (pop) begin
      in_frame_q <= fifo_data[VG_PTX_FE_INFRAME];
      started_q  <= 1'b1;
    end
  end

  // Block selection: FIFO head, error block, idle block, or LBLOCK_T. Not registered here:
  // the scrambler registers the block after its XOR network.
  reg  [65:0] blk_next;
  wire [ 5:0] phase_next = {slot_q[4:0], 1'b0};

  always @* begin
    if (pop) begin
      blk_next = fifo_data[65:0];
    end else if (uflow) begin
      blk_next = {VG_PCS_PAY_EBLOCK, VG_PCS_SH_CTRL};
    end else if (started_q) begin
      blk_next = {VG_PCS_PAY_IDLE, VG_PCS_SH_CTRL};
    end else begin
      blk_next = {VG_PCS_PAY_LBLOCK, VG_PCS_SH_CTRL};
    end
  end

  // Events and timestamp record.
  reg ev_idle_q;
  reg ev_uflow_q;
  reg ts_push_q;
  reg [VG_PTX_TS_W-1:0] ts_rec_q;
  wire [VG_PTX_INS_W-1:0] ts_idles = ins_cnt_q - fifo_data[VG_PTX_FE_INS_LSB+:VG_PTX_INS_W];
  wire ts_push_next = pop && fifo_data[VG_PTX_FE_MARK];
  reg [VG_PTX_MK_W-1:0] mk_cnt_q;
  reg [VG_PTX_MK_W-1:0] mk_gray_q;
  wire [VG_PTX_MK_W-1:0] mk_cnt_next = mk_cnt_q + {{(VG_PTX_MK_W - 1) {1'b0}}, ts_push_next};
  wire [6:0] ts_phase = fec_en ? {2'b00, slot_q[4:0]} : {1'b0, slot_q[4:0], 1'b0};
  wire [VG_PTX_TS_W-1:0] ts_rec_next = {
    mk_cnt_next, fifo_data[VG_PTX_FE_DEP_LSB+:VG_PTX_DEP_W], ts_idles, ts_phase
  };

  // Marked-pop count: the record carries the count it made, the Gray copy crosses to the core
  // (one step per marked block; the /S/ blocks of two frames are at least eight blocks apart).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mk_cnt_q  <= {VG_PTX_MK_W{1'b0}};
      mk_gray_q <= {VG_PTX_MK_W{1'b0}};
    end else begin
      mk_cnt_q  <= mk_cnt_next;
      mk_gray_q <= mk_cnt_next ^ (mk_cnt_next >> 1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_idle_q  <= 1'b0;
      ev_uflow_q <= 1'b0;
      ts_push_q  <= 1'b0;
    end else begin
      ev_idle_q  <= count_ins;
      ev_uflow_q <= uflow;
      ts_push_q  <= ts_push_next;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      ts_rec_q <= ts_rec_next;
    end
  end

  assign blk_valid = slot_blk;
  assign blk       = blk_next;
  assign blk_phase = phase_next;
  assign ts_push   = ts_push_q;
  assign ts_rec    = ts_rec_q;
  assign ev_idle   = ev_idle_q;
  assign ev_uflow  = ev_uflow_q;
  assign ins_gray  = ins_gray_q;
  assign mk_gray   = mk_gray_q;

endmodule
