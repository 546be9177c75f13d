// vg_stats: statistics unit: RMON, per-class, merge and drop counters of both directions.
//
// Function: the TX direction counts the event records of txq, txmm, txfr and tsu, the RX
// direction those of rxm (frames), rxm_mm (merge) and rxc (classifier), each in three
// read-modify-write pipes over 1R1W counter RAMs with a snapshot bank (vg_stats_dir); the
// STATS window (vg_stats_regs) reads and writes the counters through the pipes, takes the
// snapshot and clear commands and reports overflow. After every datapath reset each counter
// reads zero until its first operation, which starts from zero (init bits, vg_stats_rmw; no
// sweep). The psfp record is counted per stream filter in the PSF pipes (vg_stats_psf), read
// in the second window 0xD000 with the same controls, snapshot and clear.
// doc/uarch/stats.rst is the specification.
// Latency: an event is counted about 5 cycles after its record (a tsu record that arrives
// while the gate is closed waits in its input register until it opens); see vg_stats_dir.
// Handshakes: event records are one-cycle valids; core register bus as every window.
// Interrupt events: stats_irq_ev[0] snapshot done, [1] an event was lost.
// Power: everything runs on the gated clk_core except the one-entry tsu input register on
// clk_core_aon (stats_tsu_ev_pending while it holds a record); irq events and the register ack
// are ANDed with pwr_run_stats; stats_idle is registered.
module vg_stats #(
  parameter integer NUM_CLASSES  = 8,
  parameter integer PSFP_FILTERS = 32  // stream filters counted, 1 to 32
) (
  // Clocks and resets: clk_core is the gated STATS clock, clk_core_aon the free-running core
  // clock of the tsu input register
  input  wire        clk_core,
  input  wire        clk_core_aon,
  input  wire        dp_rst_core_n,
  input  wire        rst_core_n,
  // Power: the clock has an edge at the end of this cycle; idle flag (registered); the tsu
  // input register holds a record (a wake term)
  input  wire        pwr_run_stats,
  output wire        stats_idle,
  output wire        stats_tsu_ev_pending,
  // TX event records
  input  wire        txq_st_valid,
  input  wire [13:0] txq_st_len,
  input  wire [ 2:0] txq_st_class,
  input  wire [15:0] txq_st_flags,
  input  wire [ 7:0] txq_st_vec,
  input  wire        txmm_st_valid,
  input  wire [13:0] txmm_st_len,
  input  wire [ 2:0] txmm_st_class,
  input  wire [15:0] txmm_st_flags,
  input  wire [ 7:0] txmm_st_vec,
  input  wire        txfr_st_valid,
  input  wire [13:0] txfr_st_len,
  input  wire [ 2:0] txfr_st_class,
  input  wire [15:0] txfr_st_flags,
  input  wire [ 7:0] txfr_st_vec,
  input  wire        tsu_st_valid,
  input  wire [13:0] tsu_st_len,
  input  wire [ 2:0] tsu_st_class,
  input  wire [15:0] tsu_st_flags,
  input  wire [ 7:0] tsu_st_vec,
  // RX event records
  input  wire        rxm_st_valid,
  input  wire [13:0] rxm_st_len,
  input  wire [ 2:0] rxm_st_class,
  input  wire [15:0] rxm_st_flags,
  input  wire [ 7:0] rxm_st_vec,
  input  wire        rxm_mm_st_valid,
  input  wire [13:0] rxm_mm_st_len,
  input  wire [ 2:0] rxm_mm_st_class,
  input  wire [15:0] rxm_mm_st_flags,
  input  wire [ 7:0] rxm_mm_st_vec,
  input  wire        rxc_st_valid,
  input  wire [13:0] rxc_st_len,
  input  wire [ 2:0] rxc_st_class,
  input  wire [15:0] rxc_st_flags,
  input  wire [ 7:0] rxc_st_vec,
  // Stream filter record (psfp)
  input  wire        psf_st_valid,
  input  wire [ 4:0] psf_st_filter,
  input  wire [ 7:0] psf_st_flags,
  // Core register bus
  input  wire        rb_req_stats,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        stats_rb_ack,
  output wire [31:0] stats_rb_rdata,
  output wire        stats_rb_err,
  // Core register bus, per stream filter window (0xD000)
  input  wire        rb_req_stats_psf,
  output wire        stats_psf_rb_ack,
  output wire [31:0] stats_psf_rb_rdata,
  output wire        stats_psf_rb_err,
  // Interrupt events
  output wire [ 1:0] stats_irq_ev
);

  `include "vg_stats_impl.vh"

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_bad_classes
      vg_param_error_num_classes u_error ();
    end
  endgenerate

  wire [  3:0] sw_req_w;
  wire [  2:0] sw_kind_w;
  wire [  6:0] sw_idx_w;
  wire [ 63:0] sw_wdata_w;
  wire         sw_cor_w;
  wire         ack_tx_w;
  wire [ 63:0] rdata_tx_w;
  wire         ack_rx_w;
  wire [ 63:0] rdata_rx_w;
  wire         cmd_snap_w;
  wire         cmd_clear_w;
  wire         snap_busy_tx_w;
  wire         snap_busy_rx_w;
  wire         clr_busy_tx_w;
  wire         clr_busy_rx_w;
  wire         init_busy_tx_w;
  wire         init_busy_rx_w;
  wire [  2:0] lost_tx_w;
  wire [  2:0] lost_rx_w;
  wire [  3:0] lost_w;
  wire         snap_busy_w;
  reg          arr_epoch_q;
  reg          snap_run_q;
  reg          clr_start_q;
  wire         snap_done_w;
  wire [163:0] tx_rec_w;
  wire [122:0] rx_rec_w;
  wire         quiet_tx_w;
  wire         quiet_rx_w;
  wire         regs_busy_w;
  wire         rb_ack_w;
  wire         psf_rb_ack_w;
  wire [  1:0] sw_req_psf_w;
  wire         ack_psf_w;
  wire [ 63:0] rdata_psf_w;
  wire         lost_psf_w;
  wire         snap_busy_psf_w;
  wire         clr_busy_psf_w;
  wire         init_busy_psf_w;
  wire         quiet_psf_w;

  // ---------------------------------------------------------------------------------------
  // tsu input register (clk_core_aon): the time-stamp unit is never gated and its record has
  // no ready. While STATS runs and the register is empty, the record goes straight into its
  // source FIFO in its own cycle (as every other source, so the snapshot rule holds for it);
  // a record that arrives while the gate is closed waits here until the FIFO takes it, in a
  // cycle that ends with a STATS edge (take), which is the first cycle the gate runs again.
  // The wake (stats_tsu_ev_pending) opens the gate within a few cycles; tsu records are at
  // least one frame apart, so a second record does not arrive first. If one did, the waiting
  // record is replaced and one event is counted as lost.
  // ---------------------------------------------------------------------------------------
  reg          tin_v_q;
  reg          tin_ovr_q;
  reg  [ 40:0] tin_rec_q;
  wire         tin_take;
  wire         tin_direct;
  wire         tin_load;
  wire         tsu_src_valid;
  wire [ 40:0] tsu_rec_in;
  wire [ 40:0] tsu_src_rec;

  assign tsu_rec_in    = {tsu_st_len, tsu_st_class, tsu_st_flags, tsu_st_vec};
  assign tin_take      = tin_v_q && pwr_run_stats;
  assign tin_direct    = tsu_st_valid && pwr_run_stats && !tin_v_q;
  assign tin_load      = tsu_st_valid && !tin_direct;
  assign tsu_src_valid = tin_direct || tin_take;
  assign tsu_src_rec   = tin_v_q ? tin_rec_q : tsu_rec_in;

  always @(posedge clk_core_aon or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      tin_v_q   <= 1'b0;
      tin_ovr_q <= 1'b0;
    end else begin
      tin_v_q   <= tin_load || (tin_v_q && !tin_take);
      tin_ovr_q <= (tin_load && tin_v_q && !tin_take) || (tin_ovr_q && !tin_take);
    end
  end

  always @(posedge clk_core_aon) begin
    if (tin_load) begin
      tin_rec_q <= tsu_rec_in;
    end
  end

  assign stats_tsu_ev_pending = tin_v_q;

  assign tx_rec_w = {tsu_src_rec,
                     txfr_st_len, txfr_st_class, txfr_st_flags, txfr_st_vec,
                     txmm_st_len, txmm_st_class, txmm_st_flags, txmm_st_vec,
                     txq_st_len, txq_st_class, txq_st_flags, txq_st_vec};
  assign rx_rec_w = {rxc_st_len, rxc_st_class, rxc_st_flags, rxc_st_vec,
                     rxm_mm_st_len, rxm_mm_st_class, rxm_mm_st_flags, rxm_mm_st_vec,
                     rxm_st_len, rxm_st_class, rxm_st_flags, rxm_st_vec};

  vg_stats_dir #(
    .DIR        (0),
    .NSRC       (4),
    .NUM_CLASSES(NUM_CLASSES)
  ) u_tx (
    .clk      (clk_core),
    .rst_n    (dp_rst_core_n),
    .src_valid({tsu_src_valid, txfr_st_valid, txmm_st_valid, txq_st_valid}),
    .src_rec  (tx_rec_w),
    .lost     (lost_tx_w),
    .arr_epoch(arr_epoch_q),
    .clr_start(clr_start_q),
    .snap_busy(snap_busy_tx_w),
    .clr_busy (clr_busy_tx_w),
    .init_busy(init_busy_tx_w),
    .quiet    (quiet_tx_w),
    .sw_req_a (sw_req_w[0]),
    .sw_req_b (sw_req_w[1]),
    .sw_kind  (sw_kind_w),
    .sw_idx   (sw_idx_w),
    .sw_wdata (sw_wdata_w),
    .sw_cor   (sw_cor_w),
    .sw_ack   (ack_tx_w),
    .sw_rdata (rdata_tx_w)
  );

  vg_stats_dir #(
    .DIR        (1),
    .NSRC       (3),
    .NUM_CLASSES(NUM_CLASSES)
  ) u_rx (
    .clk      (clk_core),
    .rst_n    (dp_rst_core_n),
    .src_valid({rxc_st_valid, rxm_mm_st_valid, rxm_st_valid}),
    .src_rec  (rx_rec_w),
    .lost     (lost_rx_w),
    .arr_epoch(arr_epoch_q),
    .clr_start(clr_start_q),
    .snap_busy(snap_busy_rx_w),
    .clr_busy (clr_busy_rx_w),
    .init_busy(init_busy_rx_w),
    .quiet    (quiet_rx_w),
    .sw_req_a (sw_req_w[2]),
    .sw_req_b (sw_req_w[3]),
    .sw_kind  (sw_kind_w),
    .sw_idx   (sw_idx_w),
    .sw_wdata (sw_wdata_w),
    .sw_cor   (sw_cor_w),
    .sw_ack   (ack_rx_w),
    .sw_rdata (rdata_rx_w)
  );

  vg_stats_psf #(
    .FILTERS(PSFP_FILTERS)
  ) u_psf (
    .clk       (clk_core),
    .rst_n     (dp_rst_core_n),
    .rec_valid (psf_st_valid),
    .rec_filter(psf_st_filter),
    .rec_flags (psf_st_flags),
    .lost      (lost_psf_w),
    .arr_epoch (arr_epoch_q),
    .clr_start (clr_start_q),
    .snap_busy (snap_busy_psf_w),
    .clr_busy  (clr_busy_psf_w),
    .init_busy (init_busy_psf_w),
    .quiet     (quiet_psf_w),
    .sw_req    (sw_req_psf_w),
    .sw_kind   (sw_kind_w),
    .sw_idx    (sw_idx_w),
    .sw_wdata  (sw_wdata_w),
    .sw_cor    (sw_cor_w),
    .sw_ack    (ack_psf_w),
    .sw_rdata  (rdata_psf_w)
  );

  // The arrival epoch toggles in the cycle after the command write: events valid in the cycle
  // of the write or earlier are tagged with the old epoch and so are in the snapshot.
  assign snap_busy_w = snap_busy_tx_w || snap_busy_rx_w || snap_busy_psf_w;
  assign snap_done_w = snap_run_q && !snap_busy_w && !cmd_snap_w;
  assign lost_w      = {1'b0, lost_tx_w} + {1'b0, lost_rx_w} + {3'd0, tin_take && tin_ovr_q} +
      {3'd0, lost_psf_w};

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      arr_epoch_q <= 1'b0;
      snap_run_q  <= 1'b0;
      clr_start_q <= 1'b0;
    end else begin
      clr_start_q <= cmd_clear_w;
      if (cmd_snap_w) begin
        arr_epoch_q <= !arr_epoch_q;
        snap_run_q  <= 1'b1;
      end else if (snap_done_w) begin
        snap_run_q <= 1'b0;
      end
    end
  end

  vg_stats_regs #(
    .NUM_CLASSES(NUM_CLASSES),
    .FILTERS    (PSFP_FILTERS)
  ) u_regs (
    .clk         (clk_core),
    .rst_n       (rst_core_n),
    .rb_req      (rb_req_stats),
    .rb_wr       (rb_wr),
    .rb_addr     (rb_addr),
    .rb_wdata    (rb_wdata),
    .rb_ack      (rb_ack_w),
    .rb_rdata    (stats_rb_rdata),
    .rb_err      (stats_rb_err),
    .rb_req_psf  (rb_req_stats_psf),
    .psf_rb_ack  (psf_rb_ack_w),
    .psf_rb_rdata(stats_psf_rb_rdata),
    .psf_rb_err  (stats_psf_rb_err),
    .sw_req      (sw_req_w),
    .sw_kind     (sw_kind_w),
    .sw_idx      (sw_idx_w),
    .sw_wdata    (sw_wdata_w),
    .sw_cor      (sw_cor_w),
    .sw_ack_tx   (ack_tx_w),
    .sw_rdata_tx (rdata_tx_w),
    .sw_ack_rx   (ack_rx_w),
    .sw_rdata_rx (rdata_rx_w),
    .sw_req_psf  (sw_req_psf_w),
    .sw_ack_psf  (ack_psf_w),
    .sw_rdata_psf(rdata_psf_w),
    .cmd_snapshot(cmd_snap_w),
    .cmd_clear   (cmd_clear_w),
    .snap_busy   (snap_busy_w || snap_run_q),
    .clr_busy    (clr_busy_tx_w || clr_busy_rx_w || clr_busy_psf_w || clr_start_q),
    .init_busy   (init_busy_tx_w || init_busy_rx_w || init_busy_psf_w),
    .snap_done_ev(snap_done_w),
    .lost        (lost_w),
    .busy        (regs_busy_w)
  );

  // A closed unit raises no event and answers no access (pwr sees neither on an edge the
  // unit does not see).
  assign stats_irq_ev[0] = snap_done_w && pwr_run_stats;
  assign stats_irq_ev[1] = (lost_w != 4'd0) && pwr_run_stats;
  assign stats_rb_ack    = rb_ack_w && pwr_run_stats;
  assign stats_psf_rb_ack = psf_rb_ack_w && pwr_run_stats;

  // ---------------------------------------------------------------------------------------
  // Idle flag: no record presented, both directions quiet, no register access or command in
  // progress, for VG_SST_IDLE_CYCLES cycles in a row, the flag input 1 in the last of them
  // (statistics page, "Clock gating"): the last operation issued before them has then passed
  // the three stages of its read-modify-write pipe and the write-forwarding register.
  // quiet_cnt_q counts the quiet cycles before the current one, up to IDLE_PRIOR.
  // ---------------------------------------------------------------------------------------
  localparam [2:0] IDLE_PRIOR = VG_SST_IDLE_CYCLES - 3'd1;

  reg  [2:0] quiet_cnt_q;
  reg        idle_q;
  wire       quiet_w;
  wire       idle_next;

  assign quiet_w   = quiet_tx_w && quiet_rx_w && quiet_psf_w && !regs_busy_w && !rb_req_stats &&
      !rb_ack_w && !rb_req_stats_psf && !psf_rb_ack_w && !psf_st_valid &&
      !snap_run_q && !clr_start_q && !cmd_snap_w && !cmd_clear_w && !txq_st_valid &&
      !txmm_st_valid && !txfr_st_valid && !tsu_st_valid && !tin_v_q && !rxm_st_valid &&
      !rxm_mm_st_valid && !rxc_st_valid;
  assign idle_next = quiet_w && (quiet_cnt_q == IDLE_PRIOR);

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      quiet_cnt_q <= 3'd0;
      idle_q      <= 1'b0;
    end else begin
      idle_q <= idle_next;
      if (!quiet_w) begin
        quiet_cnt_q <= 3'd0;
      end else if (quiet_cnt_q != IDLE_PRIOR) begin
        quiet_cnt_q <= quiet_cnt_q + 3'd1;
      end
    end
  end

  assign stats_idle = idle_q;

  wire unused_w;
  assign unused_w = &{1'b0, rb_lock};
endmodule
