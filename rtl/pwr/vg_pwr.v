// Power and control unit, never gated: APB4 slave (clk_host), the request/acknowledge bridge to
// the core register bus (clk_core), the global register window, the interrupt, the clock-gate
// enables of the nine gated units (the vg_clk_gate cells are in the top level) and the quiesce
// sequencer with its host-side handshake. The other units' windows answer on rb_ack/rb_rdata/
// rb_err, which the top level ORs together (each window drives zero when not answering).
// Latency of an APB access: about 20 to 40 clk_host cycles (two handshake crossings), plus 1 to
// 2 core cycles to wake a gated window. Quiesce: request to the sequencer 2 to 3 clk_core
// edges; accept, deny and wake to the host 2 to 3 clk_host edges.
// Reset: the APB slave, both handshakes and the bridge leave reset only when both clk_host and
// clk_core are out of reset (rst_path_n, asserted and released on each domain's clock, at
// once by the domain's own reset), so an access never waits for an answer from a domain that
// was reset under it; an access made while either domain is in reset is held (PREADY low)
// and completes after both domains run.
module vg_pwr #(
  parameter integer        HOST_DW       = 128,
  parameter integer        NUM_CLASSES   = 8,
  parameter integer        TX_BUF_BYTES  = 65536,
  parameter integer        RX_BUF_BYTES  = 65536,
  parameter integer        GCL_ENTRIES   = 256,
  parameter integer        NUM_CBS       = 4,
  parameter integer        HAS_25G       = 1,
  parameter         [15:0] BUILT_WINDOWS = 16'h03ff
) (
  // clocks and register resets
  input  wire                   clk_host,
  input  wire                   rst_host_n,
  input  wire                   clk_core,
  input  wire                   rst_core_n,
  // register-path reset: AND of the external host and core resets (asynchronous)
  input  wire                   rst_path_n,
  // APB4 slave (clk_host)
  input  wire                   apb_psel,
  input  wire                   apb_penable,
  input  wire                   apb_pwrite,
  input  wire [           15:0] apb_paddr,
  input  wire [           31:0] apb_pwdata,
  input  wire [            3:0] apb_pstrb,
  output wire                   apb_pready,
  output wire [           31:0] apb_prdata,
  output wire                   apb_pslverr,
  // interrupt (clk_host level)
  output wire                   irq,
  // core register bus to the unit windows (clk_core)
  output wire [           15:0] rb_req,
  output wire                   rb_wr,
  output wire [           11:0] rb_addr,
  output wire [           31:0] rb_wdata,
  output wire                   rb_lock,
  input  wire                   rb_ack_units,
  input  wire [           31:0] rb_rdata_units,
  input  wire                   rb_err_units,
  // global configuration (clk_core levels)
  output wire                   pwr_tx_en,
  output wire                   pwr_rx_en,
  output wire                   pwr_speed_25g,
  output wire                   pwr_soft_rst,
  output wire [           13:0] pwr_max_len,
  output wire [           13:0] pwr_jabber_len,
  // interrupt sources (clk_core)
  input  wire [           24:0] irq_ev,               // VG_IRQ_W bits
  input  wire                   prx_block_lock,
  input  wire                   prx_hi_ber,
  input  wire                   prx_signal_detect,
  input  wire [            1:0] ra_fault_state,
  // DFT: every clock gate open
  input  wire                   dft_cg_test_en,
  // clock gating: unit idle flags (bit = gate number; bits 0 and 7 in clk_host)
  input  wire [            8:0] unit_idle,
  // clock-gate wake sources (clk_core unless marked)
  input  wire                   s_axis_tx_tvalid,     // clk_host
  input  wire                   tsel_tx_wake,
  input  wire                   ra_rx_sof_wake,
  input  wire                   psf_gate_wake,        // psfp stream gates: wake RXCLS_CORE
  input  wire                   txfr_fc_valid,
  input  wire                   tsel_hold_req,
  input  wire                   txmm_cfg_hold,
  input  wire                   txmm_hold_active,
  input  wire                   txmm_preempt_active,
  input  wire                   txmm_merge_en,
  input  wire                   txq_exp_valid,
  input  wire                   txq_pre_valid,
  input  wire [NUM_CLASSES-1:0] rxc_fc_xoff,
  input  wire                   txfr_fc_auto_en,
  input  wire                   stats_ev_pending,
  // verify / respond events of the RX MAC in, held in the merge-event input register to txmm
  input  wire                   rxm_verify_rx,
  input  wire                   rxm_respond_rx,
  output wire                   pwr_mm_verify_rx,
  output wire                   pwr_mm_respond_rx,
  // link status to txmm (block lock, no hi_ber, RS link-fault state OK) and its change, held in
  // the link-event register until TXMM runs
  output wire                   pwr_link_ok,
  output wire                   pwr_mm_link_chg,
  // gate enables to the top level's vg_clk_gate cells and the gates as applied (pwr_run),
  // bit = gate number, each in its gate's domain
  output wire [            8:0] pwr_gate_en,
  output wire [            8:0] pwr_run,
  // quiesce handshake (clk_host)
  input  wire                   quiesce_req,
  output wire                   quiesce_accept,
  output wire                   quiesce_deny,
  output wire                   wake,
  // quiesce stops and their answers
  output wire                   pwr_q_stop_ingress,   // clk_host
  input  wire                   txq_ingress_stopped,  // clk_host
  output wire                   pwr_q_stop_tx,
  output wire                   pwr_q_stop_egress,
  input  wire                   rxc_egress_stopped,
  // interrupt events of the sequencer: [0] QUIESCE_ACC, [1] QUIESCE_DENY, [2] WAKE
  output wire [            2:0] pwr_irq_ev
);
  `include "vg_regmap.vh"
  `include "vg_sideband.vh"
  localparam integer REQ_W = 49;  // {write, address[15:0], wdata[31:0]}
  localparam integer RSP_W = 33;  // {error, rdata[31:0]}
  // Windows whose units are clock-gated: the bridge wakes them before the access.
  localparam [15:0] GATED_WINDOWS = (16'd1 << VG_WIN_TXQ) | (16'd1 << VG_WIN_TSEL) |
                                    (16'd1 << VG_WIN_TXMM) | (16'd1 << VG_WIN_TXFR) |
                                    (16'd1 << VG_WIN_RXMAC) | (16'd1 << VG_WIN_RXCLS) |
                                    (16'd1 << VG_WIN_STATS) | (16'd1 << VG_WIN_PSFP) |
                                    (16'd1 << VG_WIN_STATS_PSF);

  wire             h_req_valid;
  wire             h_req_ready;
  wire [REQ_W-1:0] h_req_data;
  wire             h_rsp_valid;
  wire             h_rsp_ready;
  wire [RSP_W-1:0] h_rsp_data;
  wire             c_req_valid;
  wire             c_req_ready;
  wire [REQ_W-1:0] c_req_data;
  wire             c_rsp_valid;
  wire             c_rsp_ready;
  wire [RSP_W-1:0] c_rsp_data;
  wire             glb_ack;
  wire [     31:0] glb_rdata;
  wire             glb_err;
  wire             irq_core;
  wire [     15:0] rb_req_all;
  wire             rst_path_host_n;
  wire             rst_path_core_n;
  wire [     15:0] rb_wake_win;
  wire [     15:0] win_run;
  wire [      8:0] rb_wake_gate;
  wire [      8:0] cg_en;
  wire [      7:0] cg_hold;
  wire             wake_wr;
  wire [      8:0] en_core;
  wire [      8:0] run_core;
  wire [      8:0] idle_core;
  wire             q_req_core;
  wire             q_stop;
  wire             q_accept;
  wire             q_deny;
  wire             q_wake;
  wire [      1:0] q_state;
  wire [      2:0] q_reason;
  wire [     19:0] q_bound;
  wire [     19:0] q_time;
  wire             ingress_stopped_core;
  wire             host_new_frame_core;
  reg              host_new_frame_q;
  reg              link_ok_q;

  generate
    // The cause vector port above is written out for VG_IRQ_W causes.
    if (VG_IRQ_W != 25) begin : g_check_irq_w
      vg_param_error_irq_w u_error ();
    end
  endgenerate

  generate
    if (!BUILT_WINDOWS[VG_WIN_GLB]) begin : g_bad_windows
      vg_param_error_glb_window_missing u_error ();
    end
  endgenerate

  assign rb_req = rb_req_all & ~(16'd1 << VG_WIN_GLB);

  // Register-path reset: asserted while either external reset is low, released per domain.
  // The domain's own register reset asserts it at once; the other domain's reset is taken on
  // this domain's clock, so that rb_req and the bridge change only just after a clk_core edge
  // under a host reset, and PREADY only just after a clk_host edge under a core reset: a
  // register write is either taken whole or not at all.

  vg_cdc_rst_sync_sa u_rst_path_host (
    .clk        (clk_host),
    .rst_local_n(rst_host_n),
    .rst_in_n   (rst_path_n),
    .rst_out_n  (rst_path_host_n)
  );

  vg_cdc_rst_sync_sa u_rst_path_core (
    .clk        (clk_core),
    .rst_local_n(rst_core_n),
    .rst_in_n   (rst_path_n),
    .rst_out_n  (rst_path_core_n)
  );

  vg_pwr_apb_slave u_apb (
    .clk        (clk_host),
    .rst_n      (rst_path_host_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pready (apb_pready),
    .apb_prdata (apb_prdata),
    .apb_pslverr(apb_pslverr),
    .req_valid  (h_req_valid),
    .req_ready  (h_req_ready),
    .req_data   (h_req_data),
    .rsp_valid  (h_rsp_valid),
    .rsp_ready  (h_rsp_ready),
    .rsp_data   (h_rsp_data)
  );

  vg_cdc_handshake #(
    .W(REQ_W)
  ) u_req_cdc (
    .src_clk  (clk_host),
    .src_rst_n(rst_path_host_n),
    .src_valid(h_req_valid),
    .src_ready(h_req_ready),
    .src_data (h_req_data),
    .dst_clk  (clk_core),
    .dst_rst_n(rst_path_core_n),
    .dst_valid(c_req_valid),
    .dst_ready(c_req_ready),
    .dst_data (c_req_data)
  );

  vg_cdc_handshake #(
    .W(RSP_W)
  ) u_rsp_cdc (
    .src_clk  (clk_core),
    .src_rst_n(rst_path_core_n),
    .src_valid(c_rsp_valid),
    .src_ready(c_rsp_ready),
    .src_data (c_rsp_data),
    .dst_clk  (clk_host),
    .dst_rst_n(rst_path_host_n),
    .dst_valid(h_rsp_valid),
    .dst_ready(h_rsp_ready),
    .dst_data (h_rsp_data)
  );

  vg_pwr_rb_bridge #(
    .BUILT_WINDOWS(BUILT_WINDOWS),
    .GATED_WINDOWS(GATED_WINDOWS)
  ) u_bridge (
    .clk      (clk_core),
    .rst_n    (rst_path_core_n),
    .req_valid(c_req_valid),
    .req_ready(c_req_ready),
    .req_data (c_req_data),
    .rsp_valid(c_rsp_valid),
    .rsp_ready(c_rsp_ready),
    .rsp_data (c_rsp_data),
    .rb_req   (rb_req_all),
    .rb_wr    (rb_wr),
    .rb_addr  (rb_addr),
    .rb_wdata (rb_wdata),
    .rb_ack   (rb_ack_units | glb_ack),
    .rb_rdata (rb_rdata_units | glb_rdata),
    .rb_err   (rb_err_units | glb_err),
    .rb_wake  (rb_wake_win),
    .win_run  (win_run)
  );

  vg_pwr_glb_regs #(
    .HOST_DW     (HOST_DW),
    .NUM_CLASSES (NUM_CLASSES),
    .TX_BUF_BYTES(TX_BUF_BYTES),
    .RX_BUF_BYTES(RX_BUF_BYTES),
    .GCL_ENTRIES (GCL_ENTRIES),
    .NUM_CBS     (NUM_CBS),
    .HAS_25G     (HAS_25G)
  ) u_glb (
    .clk              (clk_core),
    .rst_n            (rst_core_n),
    .rb_req           (rb_req_all[VG_WIN_GLB]),
    .rb_wr            (rb_wr),
    .rb_addr          (rb_addr),
    .rb_wdata         (rb_wdata),
    .rb_ack           (glb_ack),
    .rb_rdata         (glb_rdata),
    .rb_err           (glb_err),
    .pwr_tx_en        (pwr_tx_en),
    .pwr_rx_en        (pwr_rx_en),
    .pwr_speed_25g    (pwr_speed_25g),
    .pwr_soft_rst     (pwr_soft_rst),
    .pwr_max_len      (pwr_max_len),
    .pwr_jabber_len   (pwr_jabber_len),
    .rb_lock          (rb_lock),
    .irq_ev           (irq_ev),
    .prx_block_lock   (prx_block_lock),
    .prx_hi_ber       (prx_hi_ber),
    .prx_signal_detect(prx_signal_detect),
    .ra_fault_state   (ra_fault_state),
    .irq_core         (irq_core),
    .pwr_cg_en        (cg_en),
    .pwr_cg_hold      (cg_hold),
    .pwr_wake_wr      (wake_wr),
    .cg_run           (run_core),
    .cg_idle          (idle_core),
    .q_state          (q_state),
    .q_wake           (q_wake),
    .q_reason         (q_reason),
    .q_bound          (q_bound),
    .q_time           (q_time)
  );

  vg_cdc_sync2 #(
    .W(1)
  ) u_irq_sync (
    .clk  (clk_host),
    .rst_n(rst_host_n),
    .d    (irq_core),
    .q    (irq)
  );

  // ---------------------------------------------------------------------------------------
  // Clock gating
  // ---------------------------------------------------------------------------------------
  // Register-access wake of each gate from its window, and the window's gates running.
  assign rb_wake_gate[VG_GATE_TXQ_HOST]   = 1'b0;
  assign rb_wake_gate[VG_GATE_TXQ_CORE]   = rb_wake_win[VG_WIN_TXQ];
  assign rb_wake_gate[VG_GATE_TSEL]       = rb_wake_win[VG_WIN_TSEL];
  assign rb_wake_gate[VG_GATE_TXMM]       = rb_wake_win[VG_WIN_TXMM];
  assign rb_wake_gate[VG_GATE_TXFR]       = rb_wake_win[VG_WIN_TXFR];
  assign rb_wake_gate[VG_GATE_RXMAC]      = rb_wake_win[VG_WIN_RXMAC];
  // psfp runs on the RXCLS_CORE clock: its window and its stream-gate wake open that gate.
  assign rb_wake_gate[VG_GATE_RXCLS_CORE] = rb_wake_win[VG_WIN_RXCLS] || rb_wake_win[VG_WIN_PSFP] ||
                                            psf_gate_wake;
  assign rb_wake_gate[VG_GATE_RXCLS_HOST] = 1'b0;
  assign rb_wake_gate[VG_GATE_STATS]      = rb_wake_win[VG_WIN_STATS] ||
                                            rb_wake_win[VG_WIN_STATS_PSF];

  assign win_run = ~GATED_WINDOWS |
                   ({15'd0, run_core[VG_GATE_TXQ_CORE]} << VG_WIN_TXQ) |
                   ({15'd0, run_core[VG_GATE_TSEL]} << VG_WIN_TSEL) |
                   ({15'd0, run_core[VG_GATE_TXMM]} << VG_WIN_TXMM) |
                   ({15'd0, run_core[VG_GATE_TXFR]} << VG_WIN_TXFR) |
                   ({15'd0, run_core[VG_GATE_RXMAC]} << VG_WIN_RXMAC) |
                   ({15'd0, run_core[VG_GATE_RXCLS_CORE]} << VG_WIN_RXCLS) |
                   ({15'd0, run_core[VG_GATE_RXCLS_CORE]} << VG_WIN_PSFP) |
                   ({15'd0, run_core[VG_GATE_STATS]} << VG_WIN_STATS) |
                   ({15'd0, run_core[VG_GATE_STATS]} << VG_WIN_STATS_PSF);

  // Link up for the merge's verification (TX MAC merge page, "Link failure"): the statuses are
  // clk_core levels (pcs_rx synchronizes its own; the rate adapter's fault state is on clk_core).
  // Registered: the statuses come from other units and the merge and the link-event register
  // read the level in their own first stage, so no path runs through this unit combinationally.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      link_ok_q <= 1'b0;
    end else begin
      link_ok_q <= prx_block_lock && !prx_hi_ber && (ra_fault_state == VG_RS_OK);
    end
  end

  assign pwr_link_ok = link_ok_q;

  vg_pwr_cgctl #(
    .NUM_CLASSES(NUM_CLASSES),
    .HAS_25G    (HAS_25G)
  ) u_cgctl (
    .clk_core           (clk_core),
    .rst_core_n         (rst_core_n),
    .clk_host           (clk_host),
    .rst_host_n         (rst_host_n),
    .test_en            (dft_cg_test_en),
    .cg_en              (cg_en),
    .cg_hold            (cg_hold),
    .skip_hold          (q_stop),
    .speed_25g          (pwr_speed_25g),
    .unit_idle          (unit_idle),
    .rb_wake            (rb_wake_gate),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .txq_ingress_stopped(txq_ingress_stopped),
    .tsel_tx_wake       (tsel_tx_wake),
    .ra_rx_sof_wake     (ra_rx_sof_wake),
    .txfr_fc_valid      (txfr_fc_valid),
    .tsel_hold_req      (tsel_hold_req),
    .txmm_cfg_hold      (txmm_cfg_hold),
    .txmm_hold_active   (txmm_hold_active),
    .txmm_preempt_active(txmm_preempt_active),
    .txmm_merge_en      (txmm_merge_en),
    .txq_exp_valid      (txq_exp_valid),
    .txq_pre_valid      (txq_pre_valid),
    .rxc_fc_xoff        (rxc_fc_xoff),
    .txfr_fc_auto_en    (txfr_fc_auto_en),
    .stats_ev_pending   (stats_ev_pending),
    .rxm_verify_rx      (rxm_verify_rx),
    .rxm_respond_rx     (rxm_respond_rx),
    .mm_verify_rx       (pwr_mm_verify_rx),
    .mm_respond_rx      (pwr_mm_respond_rx),
    .link_ok            (pwr_link_ok),
    .mm_link_chg        (pwr_mm_link_chg),
    .gate_en            (pwr_gate_en),
    .gate_run           (pwr_run),
    .en_core            (en_core),
    .run_core           (run_core),
    .idle_core          (idle_core)
  );

  // ---------------------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------------------
  // Host side: request in, stop out; host TVALID after the ingress stopped is a new frame
  // (the frame in progress was taken to TLAST), a wake event of the drain.
  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      host_new_frame_q <= 1'b0;
    end else begin
      host_new_frame_q <= s_axis_tx_tvalid && txq_ingress_stopped && pwr_q_stop_ingress;
    end
  end

  vg_cdc_sync2 #(
    .W(3)
  ) u_sync_q_core (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .d    ({host_new_frame_q, txq_ingress_stopped, quiesce_req}),
    .q    ({host_new_frame_core, ingress_stopped_core, q_req_core})
  );

  vg_cdc_sync2 #(
    .W(4)
  ) u_sync_q_host (
    .clk  (clk_host),
    .rst_n(rst_host_n),
    .d    ({q_stop, q_wake, q_deny, q_accept}),
    .q    ({pwr_q_stop_ingress, wake, quiesce_deny, quiesce_accept})
  );

  vg_pwr_qseq u_qseq (
    .clk            (clk_core),
    .rst_n          (rst_core_n),
    .q_req          (q_req_core),
    .gates_closed   (en_core == 9'd0),
    .ingress_stopped(ingress_stopped_core),
    .egress_stopped (rxc_egress_stopped),
    .rx_sof_wake    (ra_rx_sof_wake),
    .wake_wr        (wake_wr),
    .host_new_frame (host_new_frame_core),
    .fc_active      (txfr_fc_auto_en && (|rxc_fc_xoff)),
    .max_len        (pwr_max_len),
    .speed_25g      (pwr_speed_25g),
    .stop_q         (q_stop),
    .accept_q       (q_accept),
    .deny_q         (q_deny),
    .wake_q         (q_wake),
    .state          (q_state),
    .reason_q       (q_reason),
    .bound_q        (q_bound),
    .time_q         (q_time),
    .ev_accept_q    (pwr_irq_ev[0]),
    .ev_deny_q      (pwr_irq_ev[1]),
    .ev_wake_q      (pwr_irq_ev[2])
  );

  assign pwr_q_stop_tx     = q_stop;
  assign pwr_q_stop_egress = q_stop;
endmodule
