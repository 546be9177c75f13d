// vg_tsu_txts: TX timestamp entries, two-step time, completions (doc/uarch/tsu.rst, "TX
// completions").
//
// Function: each MAC has VG_TSU_TX_ENTRIES entries, allocated in order at txfr_ts_req with the
// ID, command and the estimate of that cycle. Requests, marks and phase records are in line
// order across the MACs: two order FIFOs of MAC bits, written at each request, tell the mark
// tracker (the marked word followed through S0 and S1 to its FIFO write) and the record
// pairing which MAC's next entry a mark or record belongs to. A record starts the two-step
// calculation (vg_tsu_txcalc, written back into the entry) and updates the phase prediction.
// txfr_ts_end closes the oldest open entry of its MAC and appends the MAC to the end-order
// FIFO; the head entry of that FIFO, once ended, paired (or given up after the record
// time-out) and with its time, becomes a completion in the asynchronous FIFO to clk_host. A
// full FIFO or full entries drop the completion, counted, with LOST on the next one.
// Latency: two-step result five cycles after its record; completion write one cycle after
// the head entry is ready; the FIFO crossing SYNC_STAGES + 1 clk_host edges.
// Handshakes: m_axis_cpl is AXI4-Stream (tvalid = FIFO not empty, a beat pops on tready).
module vg_tsu_txts (
  // clocks and datapath resets
  input  wire        clk,
  input  wire        rst_n,
  input  wire        clk_host,
  input  wire        rst_host_n,
  // configuration
  input  wire        speed_25g,
  input  wire        fec_en,             // PTX_CTRL.FEC_EN (quasi-static)
  input  wire [23:0] egress_lat,
  // time and estimate
  input  wire [47:0] time_sec,
  input  wire [29:0] time_ns,
  input  wire [15:0] time_fns,
  input  wire [47:0] est_sec,
  input  wire [29:0] est_ns,
  // TX line section
  input  wire        ptx_col_en,
  input  wire        txfr_ts_mark,
  input  wire        push,
  input  wire [ 4:0] push_idx,
  // framer requests and ends
  input  wire        txfr_ts_req,
  input  wire [ 1:0] txfr_ts_cmd,
  input  wire [ 7:0] txfr_ts_id,
  input  wire        txfr_ts_pmac,
  input  wire        txfr_ts_end,
  input  wire [ 1:0] txfr_ts_status,
  // phase return
  input  wire        ptx_ts_valid,
  input  wire [ 6:0] ptx_ts_phase,
  input  wire [ 7:0] ptx_ts_idles,
  input  wire [ 5:0] ptx_ts_depth,
  // phase prediction update
  output wire        rec_upd,
  output wire [ 4:0] rec_k,
  output wire [ 4:0] rec_pidx,
  // completion stream (clk_host)
  output wire        m_axis_cpl_tvalid,
  input  wire        m_axis_cpl_tready,
  output wire [95:0] m_axis_cpl_tdata,
  output wire        m_axis_cpl_tlast,
  // events
  output wire        cpl_drop_ev,
  output wire        no_rec_ev
);

  `include "vg_sideband.vh"
  `include "vg_tsu_impl.vh"

  localparam integer NE = VG_TSU_TX_ENTRIES;
  localparam integer EAW = VG_TSU_TX_EAW;
  localparam integer NT = 2 * NE;  // entries of both MACs, index {mac, slot}
  localparam integer TAW = EAW + 1;
  localparam integer TMW = 10;  // record time-out counter

  generate
    if ((1 << EAW) != NE || VG_TSU_ORD_DEPTH < NT || VG_TSU_REC_TIMEOUT != (1 << TMW) ||
        VG_CPL_W != 96) begin : g_check
      vg_param_error_tsu_txts_sizes u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Entries and per-MAC pointers (EAW + 1 bits: slot and wrap).
  // ---------------------------------------------------------------------------------------
  reg [7:0] e_id_q[0:NT-1];
  reg [1:0] e_cmd_q[0:NT-1];
  reg [47:0] e_sec_q[0:NT-1];
  reg [29:0] e_ns_q[0:NT-1];
  reg [4:0] e_pidx_q[0:NT-1];
  reg [1:0] e_st_q[0:NT-1];
  reg [NT-1:0] e_marked_q;
  reg [NT-1:0] e_rec_q;
  reg [NT-1:0] e_tready_q;
  reg [NT-1:0] e_ended_q;
  reg [NT-1:0] e_norec_q;
  reg [EAW:0] aptr_q[0:1];
  reg [EAW:0] mptr_q[0:1];
  reg [EAW:0] rptr_q[0:1];
  reg [EAW:0] eptr_q[0:1];
  reg [EAW:0] fptr_q[0:1];

  // ---------------------------------------------------------------------------------------
  // Order FIFOs of MAC bits.
  // ---------------------------------------------------------------------------------------
  wire om_empty;
  wire om_head;
  wire or_empty;
  wire or_head;
  wire oe_empty;
  wire oe_head;
  wire om_full;
  wire or_full;
  wire oe_full;
  wire [4:0] om_level;
  wire [4:0] or_level;
  wire [4:0] oe_level;

  // Request: stored when its MAC has a free entry.
  wire req_m = txfr_ts_pmac;
  wire [EAW:0] req_cnt = aptr_q[req_m] - fptr_q[req_m];
  wire req_ok = txfr_ts_req && (req_cnt < NE[EAW:0]);
  wire req_drop = txfr_ts_req && !req_ok;
  wire [TAW-1:0] req_e = {req_m, aptr_q[req_m][EAW-1:0]};

  // Mark tracker: the marked word's S0 and S1 flags, loaded on the column enable.
  reg mk0_q;
  reg mk1_q;
  wire mark_push = push && mk1_q;
  wire mark_take = mark_push && !om_empty;
  wire mark_m = om_head;
  wire [TAW-1:0] mark_e = {mark_m, mptr_q[mark_m][EAW-1:0]};

  // Record pairing and time-out.
  reg [TMW-1:0] tmo_q;
  wire tmo_hit = !or_empty && !ptx_ts_valid && (tmo_q == {TMW{1'b1}});
  wire rec_take = ptx_ts_valid && !or_empty;
  wire rec_m = or_head;
  wire [TAW-1:0] rec_e = {rec_m, rptr_q[rec_m][EAW-1:0]};
  // A timed-out entry that has no mark either gives up its mark too (it is the mark head).
  wire tmo_unmarked = tmo_hit && !e_marked_q[rec_e];
  wire rec_two = e_cmd_q[rec_e] == VG_TSCMD_TWO_STEP;

  // End.
  wire end_m = txfr_ts_pmac;
  wire end_ok = txfr_ts_end && (eptr_q[end_m] != aptr_q[end_m]);
  wire [TAW-1:0] end_e = {end_m, eptr_q[end_m][EAW-1:0]};

  // Completion writer.
  wire cpl_m = oe_head;
  wire [TAW-1:0] cpl_e = {cpl_m, fptr_q[cpl_m][EAW-1:0]};
  wire cpl_ready = !oe_empty && e_ended_q[cpl_e] && e_rec_q[cpl_e] && e_tready_q[cpl_e];

  vg_sync_fifo #(
    .W    (1),
    .DEPTH(VG_TSU_ORD_DEPTH)
  ) u_ord_mark (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (req_ok),
    .wr_data(req_m),
    .full   (om_full),
    .rd_en  (mark_take || tmo_unmarked),
    .rd_data(om_head),
    .empty  (om_empty),
    .level  (om_level)
  );

  vg_sync_fifo #(
    .W    (1),
    .DEPTH(VG_TSU_ORD_DEPTH)
  ) u_ord_rec (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (req_ok),
    .wr_data(req_m),
    .full   (or_full),
    .rd_en  (rec_take || tmo_hit),
    .rd_data(or_head),
    .empty  (or_empty),
    .level  (or_level)
  );

  vg_sync_fifo #(
    .W    (1),
    .DEPTH(VG_TSU_ORD_DEPTH)
  ) u_ord_end (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (end_ok),
    .wr_data(end_m),
    .full   (oe_full),
    .rd_en  (cpl_ready),
    .rd_data(oe_head),
    .empty  (oe_empty),
    .level  (oe_level)
  );

  // The entries bound the order FIFOs (at most NT MAC bits each), so full is never reached.
  wire unused_ord = &{1'b0, om_full, or_full, oe_full, om_level, or_level, oe_level};

  // ---------------------------------------------------------------------------------------
  // Two-step calculation: pcs_tx presents the record a fixed time after the marked block's
  // pop (VG_TSU_TX_REC_CYC), so the departure follows from the time of the record cycle and
  // the block's slot; the depth and idle fields of the record are not needed.
  // ---------------------------------------------------------------------------------------
  localparam integer H_REC_I = VG_TSU_TX_H_REC;
  localparam [7:0] H_REC = H_REC_I[7:0];
  wire           calc_v;
  wire [TAW-1:0] calc_e;
  wire [   47:0] calc_sec;
  wire [   29:0] calc_ns;
  wire [   15:0] calc_fns;

  // Slot of the returned record: its bit position halved through the gearbox, itself with FEC.
  wire [    4:0] rec_slot = fec_en ? ptx_ts_phase[4:0] : ptx_ts_phase[5:1];

  vg_tsu_txcalc #(
    .REC(1),
    .RND(1),
    .TW (TAW)
  ) u_calc (
    .clk       (clk),
    .rst_n     (rst_n),
    .speed_25g (speed_25g),
    .fec       (fec_en),
    .egress_lat(egress_lat),
    .v_in      (rec_take && rec_two),
    .tag_in    (rec_e),
    .sec_in    (time_sec),
    .ns_in     (time_ns),
    .fns_in    (time_fns),
    .n_in      (7'd0),
    .k_in      (rec_slot),
    .h_in      (H_REC),
    .c1        (2'd0),
    .c2r       (1'b0),
    .c2        (1'b0),
    .c3        (1'b0),
    .v_out     (calc_v),
    .tag_out   (calc_e),
    .sec_out   (calc_sec),
    .ns_out    (calc_ns),
    .fns_out   (calc_fns)
  );

  // The result's fraction is dropped (the completion carries whole nanoseconds).
  wire unused_rec = &{1'b0, ptx_ts_depth, ptx_ts_idles, calc_fns};

  // The phase is the bit position of the block's first bit: 2k (0..62) through the gearbox,
  // k (0..31) with FEC; bit 6 is unused.
  wire unused_ph = &{1'b0, ptx_ts_phase[6]};

  assign rec_upd  = rec_take;
  assign rec_k    = rec_slot;
  assign rec_pidx = e_pidx_q[rec_e];

  // ---------------------------------------------------------------------------------------
  // Control state: pointers, mark flags, time-out.
  // ---------------------------------------------------------------------------------------
  wire mptr_m = tmo_unmarked ? rec_m : mark_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mk0_q     <= 1'b0;
      mk1_q     <= 1'b0;
      tmo_q     <= {TMW{1'b0}};
      aptr_q[0] <= {(EAW + 1) {1'b0}};
      aptr_q[1] <= {(EAW + 1) {1'b0}};
      mptr_q[0] <= {(EAW + 1) {1'b0}};
      mptr_q[1] <= {(EAW + 1) {1'b0}};
      rptr_q[0] <= {(EAW + 1) {1'b0}};
      rptr_q[1] <= {(EAW + 1) {1'b0}};
      eptr_q[0] <= {(EAW + 1) {1'b0}};
      eptr_q[1] <= {(EAW + 1) {1'b0}};
      fptr_q[0] <= {(EAW + 1) {1'b0}};
      fptr_q[1] <= {(EAW + 1) {1'b0}};
    end else begin
      if (ptx_col_en) begin
        mk0_q <= txfr_ts_mark;
        mk1_q <= mk0_q;
      end
      if (rec_take || tmo_hit || or_empty) begin
        tmo_q <= {TMW{1'b0}};
      end else begin
        tmo_q <= tmo_q + {{(TMW - 1) {1'b0}}, 1'b1};
      end
      if (req_ok) begin
        aptr_q[req_m] <= aptr_q[req_m] + 1'b1;
      end
      if (mark_take || tmo_unmarked) begin
        mptr_q[mptr_m] <= mptr_q[mptr_m] + 1'b1;
      end
      if (rec_take || tmo_hit) begin
        rptr_q[rec_m] <= rptr_q[rec_m] + 1'b1;
      end
      if (end_ok) begin
        eptr_q[end_m] <= eptr_q[end_m] + 1'b1;
      end
      if (cpl_ready) begin
        fptr_q[cpl_m] <= fptr_q[cpl_m] + 1'b1;
      end
    end
  end

  // Entry flags, one block per entry. A request clears them; the mark, record (or time-out),
  // two-step result and end set them.
  genvar g;
  generate
    for (g = 0; g < NT; g = g + 1) begin : g_flags
      wire hit_req = req_ok && (req_e == g);
      wire hit_mark = (mark_take && (mark_e == g)) || (tmo_unmarked && (rec_e == g));
      wire hit_rec = rec_take && (rec_e == g);
      wire hit_tmo = tmo_hit && (rec_e == g);
      wire hit_calc = calc_v && (calc_e == g);
      wire hit_end = end_ok && (end_e == g);

      reg  marked_q;
      reg  rec_q;
      reg  tready_q;
      reg  ended_q;
      reg  norec_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          marked_q <= 1'b0;
          rec_q    <= 1'b0;
          tready_q <= 1'b0;
          ended_q  <= 1'b0;
          norec_q  <= 1'b0;
        end else begin
          if (hit_req) begin
            marked_q <= 1'b0;
            rec_q    <= 1'b0;
            tready_q <= (txfr_ts_cmd != VG_TSCMD_TWO_STEP);
            ended_q  <= 1'b0;
            norec_q  <= 1'b0;
          end
          if (hit_mark) begin
            marked_q <= 1'b1;
          end
          if (hit_rec) begin
            rec_q <= 1'b1;
            if (!rec_two) begin
              tready_q <= 1'b1;
            end
          end
          if (hit_tmo) begin
            rec_q    <= 1'b1;
            norec_q  <= 1'b1;
            tready_q <= 1'b1;
          end
          if (hit_calc) begin
            tready_q <= 1'b1;
          end
          if (hit_end) begin
            ended_q <= 1'b1;
          end
        end
      end

      assign e_marked_q[g] = marked_q;
      assign e_rec_q[g]    = rec_q;
      assign e_tready_q[g] = tready_q;
      assign e_ended_q[g]  = ended_q;
      assign e_norec_q[g]  = norec_q;
    end
  endgenerate

  integer i;

  // Entry data: request (estimate), mark (push index), two-step result, end status. At most
  // one of them names a given entry in a cycle (a mark comes at least L + 3 column enables
  // after its request, the result after the record).
  always @(posedge clk) begin
    for (i = 0; i < NT; i = i + 1) begin
      if (req_ok && req_e == i[TAW-1:0]) begin
        e_id_q[i]  <= txfr_ts_id;
        e_cmd_q[i] <= txfr_ts_cmd;
        e_sec_q[i] <= est_sec;
        e_ns_q[i]  <= est_ns;
      end
      if (mark_take && mark_e == i[TAW-1:0]) begin
        e_pidx_q[i] <= push_idx;
      end
      if (calc_v && calc_e == i[TAW-1:0]) begin
        e_sec_q[i] <= calc_sec;
        e_ns_q[i]  <= calc_ns;
      end
      if (end_ok && end_e == i[TAW-1:0]) begin
        e_st_q[i] <= txfr_ts_status;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion word and FIFO.
  // ---------------------------------------------------------------------------------------
  reg                    lost_q;
  reg                    wr_q;
  reg  [           95:0] wdata_q;
  reg                    drop_q;
  wire                   fifo_full;
  wire [VG_TSU_CPL_AW:0] wr_level;
  wire [VG_TSU_CPL_AW:0] rd_level;
  wire                   rd_empty;

  wire [            1:0] st_w = e_st_q[cpl_e];
  wire                   aborted = st_w[VG_TXTS_ABORTED];
  wire                   not_ptp = st_w[VG_TXTS_NOT_PTP];
  wire [            1:0] cmd_w = e_cmd_q[cpl_e];
  // Both one-step commands (correctionField update, origin of a Sync) report the estimate.
  wire                   one_step = (cmd_w == VG_TSCMD_ONE_STEP) || (cmd_w == VG_TSCMD_ORIGIN);
  wire                   norec = e_norec_q[cpl_e];
  reg  [            7:0] status_w;

  always @* begin
    status_w = 8'd0;
    status_w[VG_CPL_ST_VALID] = !aborted && !not_ptp && (one_step || !norec);
    status_w[VG_CPL_ST_ONESTEP] = one_step && !not_ptp;
    status_w[VG_CPL_ST_ABORTED] = aborted;
    status_w[VG_CPL_ST_NOT_PTP] = not_ptp;
    status_w[VG_CPL_ST_NO_RECORD] = norec;
  end

  // The word is formed in this cycle and written at the next edge (the FIFO write port is a
  // register stage); the full flag is checked at that write, and LOST is added there, so
  // that a drop of the word just before it is in it.
  wire wr_go = wr_q && !fifo_full;
  wire wr_drop = wr_q && fifo_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
      wr_q   <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      wr_q   <= cpl_ready;
      drop_q <= wr_drop || req_drop;
      // A drop in this cycle marks the next completion; a written word carried the flag.
      if (wr_drop || req_drop) begin
        lost_q <= 1'b1;
      end else if (wr_go) begin
        lost_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_ready) begin
      wdata_q <= {status_w, e_id_q[cpl_e], e_sec_q[cpl_e], 2'b00, e_ns_q[cpl_e]};
    end
  end

  wire [95:0] wdata_w = wdata_q | ({95'd0, lost_q} << (VG_CPL_ST_LSB + VG_CPL_ST_LOST));

  vg_async_fifo #(
    .W (96),
    .AW(VG_TSU_CPL_AW)
  ) u_cpl_fifo (
    .wr_clk     (clk),
    .wr_rst_n   (rst_n),
    .wr_en      (wr_go),
    .wr_data    (wdata_w),
    .wr_full    (fifo_full),
    .wr_level   (wr_level),
    .rd_clk     (clk_host),
    .rd_sync_clk(clk_host),
    .rd_rst_n   (rst_host_n),
    .rd_en      (m_axis_cpl_tready && !rd_empty),
    .rd_data    (m_axis_cpl_tdata),
    .rd_empty   (rd_empty),
    .rd_level   (rd_level)
  );

  wire unused_lvl = &{1'b0, wr_level, rd_level};

  assign m_axis_cpl_tvalid = !rd_empty;
  assign m_axis_cpl_tlast  = 1'b1;
  assign cpl_drop_ev       = drop_q;
  assign no_rec_ev         = tmo_hit;

endmodule
