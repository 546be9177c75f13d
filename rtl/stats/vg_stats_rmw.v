// vg_stats_rmw: read-modify-write pipeline over one pipe's live and snapshot counter RAMs.
//
// Function: issues one operation per cycle, highest first: a software operation (sw_req), an
// event update (upd_valid), a sweep step (snapshot copy or clear). Stages: I (operation
// register, live/snapshot RAM read), A (RAM word, forwarding from the W stage and from the
// write of the previous cycle, 64-bit add), W (RAM writes). Each counter has an epoch bit: an
// operation on a counter whose bit differs from epoch copies the value before its update into
// the snapshot RAM, and sets the bit at issue. A change of epoch starts the copy sweep over
// SLOTS counters; clr_start starts the clear sweep. Init: each counter has an init bit, clear
// after the datapath reset; an operation on a counter whose bit is clear takes zero as its
// value, writes the live word with its result and the snapshot word with zero, and sets the bit
// at issue, so no sweep is needed after the reset (init_busy only in the first cycle).
// RAMs: 128 words (one fakeregfile_128x64 each), or SLOTS words of flops with FLOPS.
// Latency: sw_ack and sw_rdata three cycles after sw_req; an update is in the RAM two cycles
// after it issues, and a later operation on the same counter sees it at once.
// Handshakes: sw_req is a one-cycle request that always issues in its cycle (the caller sends
// at most one every four cycles); upd_ready is low only in a cycle with sw_req.
module vg_stats_rmw #(
  parameter integer SLOTS = 32,  // counters in use, a power of two 2..128; sweeps: 0..SLOTS-1
  parameter integer FLOPS = 0    // 1: SLOTS words of flops per bank, 0: 128-word macros
) (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // Event updates from the emitter
  input  wire        upd_valid,
  output wire        upd_ready,
  input  wire [ 6:0] upd_idx,
  input  wire [13:0] upd_add,
  // Software operations
  input  wire        sw_req,
  input  wire [ 2:0] sw_kind,
  input  wire [ 6:0] sw_idx,
  input  wire [63:0] sw_wdata,
  input  wire        sw_cor,
  output reg         sw_ack,
  output reg  [63:0] sw_rdata,
  // Snapshot epoch and sweeps
  input  wire        epoch,
  input  wire        clr_start,
  output wire        copy_busy,
  output wire        clr_busy,
  output wire        init_busy
);
  `include "vg_stats_impl.vh"

  generate
    if (SLOTS < 2 || SLOTS > VG_SST_DEPTH || (SLOTS & (SLOTS - 1)) != 0) begin : g_bad_slots
      vg_param_error_slots u_error ();
    end
    if (FLOPS != 0 && FLOPS != 1) begin : g_bad_flops
      vg_param_error_flops u_error ();
    end
    if (FLOPS == 1 && SLOTS * VG_SST_CNT_W > 4096) begin : g_bad_flop_size
      vg_param_error_flop_size u_error ();
    end
  endgenerate

  localparam integer SW = $clog2(SLOTS);
  // FLOPS: SLOTS words per bank, which the RAM wrapper maps to flops (at most 4096 bits);
  // otherwise one 128-word macro per bank.
  localparam integer RDEPTH = (FLOPS != 0) ? SLOTS : VG_SST_DEPTH;
  localparam integer RAW = $clog2(RDEPTH);
  localparam integer LAST_I = SLOTS - 1;
  localparam [6:0] LAST_SLOT = LAST_I[6:0];
  localparam [7:0] SLOTS_8 = SLOTS[7:0];

  // ---------------------------------------------------------------------------------------
  // Sweep engines (copy for a snapshot, clear for a counter reset)
  // ---------------------------------------------------------------------------------------
  reg  [SLOTS-1:0] ep_bits_q;
  reg  [SLOTS-1:0] ini_bits_q;
  reg              epoch_q;
  reg              copy_run_q;
  reg              clr_run_q;
  reg              init_q;
  reg  [      6:0] swp_idx_q;
  wire             ep_differs_w;
  wire             swp_need_w;
  wire             swp_take_w;
  wire             swp_step_w;
  wire             sw_take_w;
  wire             upd_take_w;

  assign sw_take_w    = sw_req;
  assign upd_take_w   = upd_valid && !sw_req;
  assign ep_differs_w = ep_bits_q[swp_idx_q[SW-1:0]] != epoch;
  // A copy step needs a slot only for a counter still on the old epoch.
  assign swp_need_w   = clr_run_q || (copy_run_q && ep_differs_w);
  assign swp_take_w   = swp_need_w && !sw_take_w && !upd_take_w;
  assign swp_step_w   = (copy_run_q && !ep_differs_w) || swp_take_w;
  assign copy_busy    = copy_run_q || (epoch != epoch_q);
  assign clr_busy     = clr_run_q || init_q;
  assign init_busy    = init_q;
  assign upd_ready    = !sw_req;

  // init_q: 1 while the datapath reset is asserted and in the first cycle after it (the init
  // bits do the clearing; no sweep runs).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
    end else begin
      init_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q    <= 1'b0;
      copy_run_q <= 1'b0;
      clr_run_q  <= 1'b0;
      swp_idx_q  <= 7'd0;
    end else begin
      epoch_q <= epoch;
      if (epoch != epoch_q) begin
        copy_run_q <= 1'b1;
        swp_idx_q  <= 7'd0;
      end else if (clr_start && !copy_run_q && !clr_run_q && !init_q) begin
        clr_run_q <= 1'b1;
        swp_idx_q <= 7'd0;
      end else if (swp_step_w) begin
        swp_idx_q <= swp_idx_q + 7'd1;
        if (swp_idx_q == LAST_SLOT) begin
          copy_run_q <= 1'b0;
          clr_run_q  <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------------
  reg  [ 2:0] iss_kind_w;
  reg  [ 6:0] iss_idx_w;
  wire        iss_copy_w;
  wire        iss_touch_w;
  wire        iss_ini_w;
  wire        iss_init_w;
  reg  [ 2:0] i_kind_q;
  reg  [ 6:0] i_idx_q;
  reg  [13:0] i_add_q;
  reg  [63:0] i_wdata_q;
  reg         i_cor_q;
  reg         i_copy_q;
  reg         i_ini_q;

  always @* begin
    iss_kind_w = VG_SOP_NONE;
    iss_idx_w  = swp_idx_q;
    if (sw_take_w) begin
      iss_kind_w = sw_kind;
      iss_idx_w  = sw_idx;
    end else if (upd_take_w) begin
      iss_kind_w = VG_SOP_ADD;
      iss_idx_w  = upd_idx;
    end else if (swp_take_w) begin
      iss_kind_w = clr_run_q ? VG_SOP_CLEAR : VG_SOP_COPY;
    end
  end

  // Every live-word operation checks the counter's epoch; a snapshot read does not.
  assign iss_touch_w = iss_kind_w != VG_SOP_NONE && iss_kind_w != VG_SOP_READ_SNAP &&
                       {1'b0, iss_idx_w} < SLOTS_8;
  assign iss_copy_w  = iss_touch_w && (ep_bits_q[iss_idx_w[SW-1:0]] != epoch);
  // An operation on a counter no operation has reached since the reset takes zero; every one
  // but a snapshot read then sets the counter's init bit (snapshot reads only see zero).
  assign iss_ini_w   = iss_kind_w != VG_SOP_NONE && {1'b0, iss_idx_w} < SLOTS_8 &&
                       !ini_bits_q[iss_idx_w[SW-1:0]];
  assign iss_init_w  = iss_touch_w && iss_ini_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_bits_q <= {SLOTS{1'b0}};
    end else if (iss_copy_w) begin
      ep_bits_q[iss_idx_w[SW-1:0]] <= epoch;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_bits_q <= {SLOTS{1'b0}};
    end else if (iss_init_w) begin
      ini_bits_q[iss_idx_w[SW-1:0]] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_kind_q <= VG_SOP_NONE;
      i_copy_q <= 1'b0;
      i_ini_q  <= 1'b0;
    end else begin
      i_kind_q <= iss_kind_w;
      i_copy_q <= iss_copy_w;
      i_ini_q  <= iss_ini_w;
    end
  end

  always @(posedge clk) begin
    if (iss_kind_w != VG_SOP_NONE) begin
      i_idx_q   <= iss_idx_w;
      i_add_q   <= sw_take_w ? 14'd0 : upd_add;
      i_wdata_q <= sw_wdata;
      i_cor_q   <= sw_cor;
    end
  end

  // ---------------------------------------------------------------------------------------
  // RAMs: the I stage reads, the W stage writes
  // ---------------------------------------------------------------------------------------
  wire        live_re_w;
  wire        snap_re_w;
  wire [63:0] live_rdata_w;
  wire [63:0] snap_rdata_w;
  reg         w_live_we_q;
  reg         w_snap_we_q;
  reg  [ 6:0] w_idx_q;
  reg  [63:0] w_live_q;
  reg  [63:0] w_snap_q;

  assign live_re_w = i_kind_q != VG_SOP_NONE && i_kind_q != VG_SOP_READ_SNAP;
  assign snap_re_w = i_kind_q == VG_SOP_READ_SNAP;

  vg_ram_1r1w #(
    .W    (VG_SST_CNT_W),
    .DEPTH(RDEPTH),
    .OREG (0)
  ) u_live (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (w_live_we_q),
    .waddr(w_idx_q[RAW-1:0]),
    .wdata(w_live_q),
    .re   (live_re_w),
    .raddr(i_idx_q[RAW-1:0]),
    .rdata(live_rdata_w)
  );

  vg_ram_1r1w #(
    .W    (VG_SST_CNT_W),
    .DEPTH(RDEPTH),
    .OREG (0)
  ) u_snap (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (w_snap_we_q),
    .waddr(w_idx_q[RAW-1:0]),
    .wdata(w_snap_q),
    .re   (snap_re_w),
    .raddr(i_idx_q[RAW-1:0]),
    .rdata(snap_rdata_w)
  );

  // ---------------------------------------------------------------------------------------
  // A stage: forwarding and the add
  // ---------------------------------------------------------------------------------------
  reg  [ 2:0] a_kind_q;
  reg  [ 6:0] a_idx_q;
  reg  [13:0] a_add_q;
  reg  [63:0] a_wdata_q;
  reg         a_cor_q;
  reg         a_copy_q;
  reg         a_ini_q;
  reg         lw_valid_q;
  reg  [ 6:0] lw_idx_q;
  reg  [63:0] lw_data_q;
  wire        fwd_w_w;
  wire        fwd_lw_w;
  wire        sel_w_w;
  wire        sel_lw_w;
  wire        sel_rm_w;
  wire        a_init_w;
  wire [63:0] base_w;
  reg  [63:0] live_next_w;
  reg         live_we_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_kind_q <= VG_SOP_NONE;
      a_copy_q <= 1'b0;
      a_ini_q  <= 1'b0;
    end else begin
      a_kind_q <= i_kind_q;
      a_copy_q <= i_copy_q;
      a_ini_q  <= i_ini_q;
    end
  end

  always @(posedge clk) begin
    if (i_kind_q != VG_SOP_NONE) begin
      a_idx_q   <= i_idx_q;
      a_add_q   <= i_add_q;
      a_wdata_q <= i_wdata_q;
      a_cor_q   <= i_cor_q;
    end
  end

  // The W stage holds the newest value of its counter (written at the end of this cycle);
  // the previous cycle's write is in the RAM but the read of that cycle returned the old word.
  // A counter that no operation had reached at issue is zero (its RAM word is unknown). The
  // selects come from registers, so the RAM word passes one AND-OR level to the adder.
  assign fwd_w_w  = w_live_we_q && (w_idx_q == a_idx_q);
  assign fwd_lw_w = lw_valid_q && (lw_idx_q == a_idx_q);
  assign sel_w_w  = !a_ini_q && fwd_w_w;
  assign sel_lw_w = !a_ini_q && !fwd_w_w && fwd_lw_w;
  assign sel_rm_w = !a_ini_q && !fwd_w_w && !fwd_lw_w;
  assign base_w   = ({64{sel_w_w}} & w_live_q) | ({64{sel_lw_w}} & lw_data_q) |
      ({64{sel_rm_w}} & live_rdata_w);
  // The first operation on a counter writes both words: its live result, and zero (base_w) as
  // the snapshot word; a snapshot read writes nothing.
  assign a_init_w = a_ini_q && a_kind_q != VG_SOP_NONE && a_kind_q != VG_SOP_READ_SNAP;

  always @* begin
    live_next_w = base_w;
    live_we_w   = 1'b0;
    case (a_kind_q)
      VG_SOP_ADD: begin
        live_next_w = base_w + {50'd0, a_add_q};
        live_we_w   = 1'b1;
      end
      VG_SOP_READ: begin
        live_next_w = 64'd0;
        live_we_w   = a_cor_q;
      end
      VG_SOP_WRITE: begin
        live_next_w = a_wdata_q;
        live_we_w   = 1'b1;
      end
      VG_SOP_CLEAR: begin
        live_next_w = 64'd0;
        live_we_w   = 1'b1;
      end
      default: ;
    endcase
    if (a_init_w) begin
      live_we_w = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // W stage registers and the software answer
  // ---------------------------------------------------------------------------------------
  wire a_sw_w;

  assign a_sw_w = a_kind_q == VG_SOP_READ || a_kind_q == VG_SOP_WRITE ||
                  a_kind_q == VG_SOP_READ_SNAP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_live_we_q <= 1'b0;
      w_snap_we_q <= 1'b0;
      lw_valid_q  <= 1'b0;
      sw_ack      <= 1'b0;
    end else begin
      w_live_we_q <= live_we_w;
      w_snap_we_q <= a_copy_q || a_init_w;
      lw_valid_q  <= w_live_we_q;
      sw_ack      <= a_sw_w;
    end
  end

  always @(posedge clk) begin
    if (a_kind_q != VG_SOP_NONE) begin
      w_idx_q  <= a_idx_q;
      w_live_q <= live_next_w;
      w_snap_q <= base_w;
    end
    if (w_live_we_q) begin
      lw_idx_q  <= w_idx_q;
      lw_data_q <= w_live_q;
    end
    if (a_sw_w) begin
      sw_rdata <= (a_kind_q == VG_SOP_READ_SNAP) ? (a_ini_q ? 64'd0 : snap_rdata_w) : base_w;
    end
  end

  // A flop bank of RDEPTH words uses the low index bits only (the upper ones are zero).
  wire unused_idx_w;
  assign unused_idx_w = &{1'b0, w_idx_q, i_idx_q};

endmodule
