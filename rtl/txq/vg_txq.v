// vg_txq: TX queue manager. Host TX AXI4-Stream in, per-class descriptor lists over a shared
// single-port SRAM packet buffer, two read contexts (express, preemptable) to the merge.
//
// Function: vg_txq_ingress takes host beats (vg_txq_host, clk_host, with the host FIFO to
// clk_core), packs them into lines, takes pages from the free list and forms the descriptor
// events (vg_txq_wr, vg_txq_flist); vg_txq_qmgr keeps the per-class lists; vg_txq_buf shares
// the buffer port between the writer and the two vg_txq_rdctx contexts; vg_txq_ctl holds the
// register window, interrupt events, statistics record, core idle flag and the TX space status
// (txq_tx_space: registered, synchronized to clk_host_aon, 2 to 3 host edges after the core).
// Latency: host beat to buffer grant about 7 core cycles with two beats per line; buffer grant
// to txq_q_nonempty 1 edge; tsel grant to first word 3 cycles for an open cut-through frame
// and a valid head (+1 if the writer takes that cycle), later by the held lines for
// store-and-forward (doc/uarch/txq.rst).
// Handshakes: s_axis_tx_tready low during the datapath reset, while the host FIFO is full,
// while TXQ_HOST is closed and after an ingress stop at a frame boundary; word streams
// valid/ready; tsel grants one cycle. Power: clk_host and clk_core are the TXQ_HOST and
// TXQ_CORE gated clocks; the context valids, irq events and the register ack are ANDed with
// pwr_run_txq_core; txq_host_idle and txq_core_idle are registered (doc/uarch/txq.rst,
// "Clock gating").
module vg_txq #(
  parameter HOST_DW      = 128,
  parameter NUM_CLASSES  = 8,
  parameter TX_BUF_BYTES = 65536
) (
  // Clocks and resets
  input  wire                      clk_host,
  input  wire                      rst_host_n,
  input  wire                      dp_rst_host_n,
  input  wire                      clk_core,
  input  wire                      dp_rst_core_n,
  input  wire                      rst_core_n,
  // Free-running host clock (the TX space status synchronizer runs while TXQ_HOST is closed)
  // and core clock (the host FIFO's write-pointer synchronizer runs while TXQ_CORE is closed)
  input  wire                      clk_host_aon,
  input  wire                      clk_core_aon,
  // Power: run levels (clk_host, clk_core), ingress stop (clk_host), idle flags, status
  input  wire                      pwr_run_txq_host,
  input  wire                      pwr_run_txq_core,
  input  wire                      pwr_q_stop_ingress,
  output wire                      txq_ingress_stopped,
  output wire                      txq_host_idle,
  output wire                      txq_core_idle,
  // Host TX stream (AXI4-Stream slave, clk_host)
  input  wire                      s_axis_tx_tvalid,
  output wire                      s_axis_tx_tready,
  input  wire [       HOST_DW-1:0] s_axis_tx_tdata,
  input  wire [     HOST_DW/8-1:0] s_axis_tx_tkeep,
  input  wire                      s_axis_tx_tlast,
  input  wire [               2:0] s_axis_tx_tdest,
  input  wire [              10:0] s_axis_tx_tuser,
  // Host TX space status (clk_host_aon, registered): queue c can take one more frame of the
  // maximum length
  output wire [   NUM_CLASSES-1:0] txq_tx_space,
  // Core register bus
  input  wire                      rb_req_txq,
  input  wire                      rb_wr,
  input  wire [              11:0] rb_addr,
  input  wire [              31:0] rb_wdata,
  input  wire                      rb_lock,
  output wire                      txq_rb_ack,
  output wire [              31:0] txq_rb_rdata,
  output wire                      txq_rb_err,
  // Interrupt events: [0] TX_CT_UNDERRUN, [1] TX_DROP
  output wire [               1:0] txq_irq_ev,
  // Configuration from other units
  input  wire [              13:0] pwr_max_len,
  input  wire [   NUM_CLASSES-1:0] tsel_pmac_map,
  // Queue state to tsel (registered)
  output wire [   NUM_CLASSES-1:0] txq_q_nonempty,
  output wire [NUM_CLASSES*14-1:0] txq_q_head_len,
  // Express context: grant and word stream
  input  wire                      tsel_exp_grant,
  input  wire [               2:0] tsel_exp_class,
  output wire                      txq_exp_busy,
  output wire                      txq_exp_valid,
  input  wire                      txmm_exp_ready,
  output wire [              63:0] txq_exp_data,
  output wire [               3:0] txq_exp_nbytes,
  output wire                      txq_exp_sof,
  output wire                      txq_exp_eof,
  output wire                      txq_exp_err,
  output wire [               2:0] txq_exp_class,
  output wire [               1:0] txq_exp_tscmd,
  output wire [               7:0] txq_exp_tsid,
  output wire [              13:0] txq_exp_len,
  input  wire                      txmm_exp_drop,
  // Merge: frame started, return of the frames not started; one pulse per returned frame
  input  wire                      txmm_exp_start,
  input  wire                      txmm_exp_ret,
  output wire                      txq_exp_requeue,
  // Preemptable context: grant and word stream
  input  wire                      tsel_pre_grant,
  input  wire [               2:0] tsel_pre_class,
  output wire                      txq_pre_busy,
  output wire                      txq_pre_valid,
  input  wire                      txmm_pre_ready,
  output wire [              63:0] txq_pre_data,
  output wire [               3:0] txq_pre_nbytes,
  output wire                      txq_pre_sof,
  output wire                      txq_pre_eof,
  output wire                      txq_pre_err,
  output wire [               2:0] txq_pre_class,
  output wire [               1:0] txq_pre_tscmd,
  output wire [               7:0] txq_pre_tsid,
  output wire [              13:0] txq_pre_len,
  input  wire                      txmm_pre_drop,
  // Link-failure end of the frame presented (one cycle): discarded as after a drop, not counted
  input  wire                      txmm_pre_abort,
  input  wire                      txmm_pre_start,
  input  wire                      txmm_pre_ret,
  output wire                      txq_pre_requeue,
  // Statistics event record (frames dropped or cut before the line)
  output wire                      txq_st_valid,
  output wire [              13:0] txq_st_len,
  output wire [               2:0] txq_st_class,
  output wire [              15:0] txq_st_flags,
  output wire [               7:0] txq_st_vec
);

  `include "vg_txq_impl.vh"
  `include "vg_cfg_gateway.vh"
  `include "vg_cfg_sensor.vh"

  localparam integer NC = NUM_CLASSES;
  // The line follows the buffer size (256 bits for 65536 octets, 128 bits for 4096), so that
  // either buffer maps onto the RAM wrapper's macros with either host width.
  localparam integer LW = (TX_BUF_BYTES == VG_TXQ_BUF_LARGE) ? VG_TXQ_LINE_W_LARGE :
      VG_TXQ_LINE_W_SMALL;
  localparam integer LB = LW / 8;
  localparam integer NLINES = TX_BUF_BYTES / LB;
  localparam integer NP = NLINES / VG_TXQ_LPP;
  localparam integer PW = $clog2(NP);
  localparam integer LAW = PW + VG_TXQ_LPP_W;
  localparam integer NBW = $clog2(HOST_DW / 8);
  localparam integer HF_W = HOST_DW + NBW + 15;
  // Host FIFO depth from the latency budget of the configuration (doc/uarch/txq.rst, "Host
  // FIFO depth"): a 64-bit host bus is the 10G sensor port's, which needs the host at the line
  // rate only; the 128-bit bus of the gateway runs the host at its full rate.
  localparam integer HFIFO_AW = (HOST_DW == VG_SP_HOST_DW) ? VG_SP_TXQ_HFIFO_AW :
      VG_GW_TXQ_HFIFO_AW;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (HOST_DW != 64 && HOST_DW != 128) begin : g_check_host_dw
      vg_param_error_txq_host_dw u_param_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_num_classes
      vg_param_error_txq_num_classes u_param_error ();
    end
    if (TX_BUF_BYTES != VG_TXQ_BUF_LARGE && TX_BUF_BYTES != VG_TXQ_BUF_SMALL) begin : g_check_buf
      vg_param_error_txq_tx_buf_bytes u_param_error ();
    end
  endgenerate

  // Configuration and status from the register window, the ingress and the queue manager.
  wire [           13:0] max_pay;
  wire [         NC-1:0] ct_en;
  wire [           13:0] ct_thresh;
  wire [      NC*16-1:0] limit;
  wire [           PW:0] free_count;
  wire [  NC*(PW+1)-1:0] fill;
  wire [         NC-1:0] room;
  wire [         NC-1:0] room_ct;

  // Page returns and page-link reads of the contexts.
  wire                   exp_ret_req;
  wire [         PW-1:0] exp_ret_page;
  wire [            2:0] exp_ret_q;
  wire                   exp_ret_ack;
  wire                   pre_ret_req;
  wire [         PW-1:0] pre_ret_page;
  wire [            2:0] pre_ret_q;
  wire                   pre_ret_ack;
  wire                   exp_nx_re;
  wire [         PW-1:0] exp_nx_raddr;
  wire [         PW-1:0] exp_nx_rdata;
  wire                   pre_nx_re;
  wire [         PW-1:0] pre_nx_raddr;
  wire [         PW-1:0] pre_nx_rdata;

  // Writer.
  wire                   take;
  wire [            2:0] take_q;
  wire                   drop_valid;
  wire [            2:0] drop_q;
  wire [           PW:0] drop_n;
  wire                   wr_req;
  wire                   wr_gnt;
  wire [        LAW-1:0] wr_addr;
  wire [         LW-1:0] wr_wdata;
  wire [            2:0] nx_ev_q;
  wire                   ev_valid;
  wire                   ev_link;
  wire [            2:0] ev_q;
  wire [         PW-1:0] ev_first;
  wire [ VG_TXQ_D_W-1:0] ev_desc;
  wire                   op_valid;
  wire [         PW-1:0] op_first;
  wire [VG_TXQ_NL_W-1:0] op_lines;
  wire                   st_abort;
  wire                   st_oversize;
  wire                   st_limit;
  wire                   st_trunc;
  wire                   st_ct_abort;
  wire [            2:0] st_class;
  wire                   tail_ev_core;
  wire [         NC-1:0] tx_space;

  // Contexts.
  wire                   exp_valid_w;
  wire                   pre_valid_w;
  wire                   in_idle;
  wire                   exp_idle;
  wire                   pre_idle;
  wire                   qm_idle;
  wire                   exp_hd_valid;
  wire                   pre_hd_valid;
  wire                   exp_take;
  wire                   pre_take;
  wire [         PW-1:0] exp_hd_first;
  wire [ VG_TXQ_D_W-1:0] exp_hd_desc;
  wire [         PW-1:0] pre_hd_first;
  wire [ VG_TXQ_D_W-1:0] pre_hd_desc;
  wire                   exp_req;
  wire [            2:0] exp_lvl;
  wire [            2:0] pre_lvl;
  wire                   exp_strm;
  wire                   pre_strm;
  wire                   exp_gnt;
  wire [        LAW-1:0] exp_addr;
  wire                   pre_req;
  wire                   pre_gnt;
  wire [        LAW-1:0] pre_addr;
  wire [         LW-1:0] buf_rdata;

  // ------------------------------------------------------------------------------------------
  // Ingress: host side, host FIFO, writer and free list
  // ------------------------------------------------------------------------------------------
  vg_txq_ingress #(
    .HOST_DW(HOST_DW),
    .NC     (NC),
    .LINE_W (LW),
    .NP     (NP),
    .PW     (PW),
    .DESC_W (VG_TXQ_D_W),
    .NL_W   (VG_TXQ_NL_W),
    .HF_W   (HF_W),
    .HF_AW  (HFIFO_AW)
  ) u_in (
    .clk_host           (clk_host),
    .rst_host_n         (rst_host_n),
    .dp_rst_host_n      (dp_rst_host_n),
    .clk_core           (clk_core),
    .dp_rst_core_n      (dp_rst_core_n),
    .clk_host_aon       (clk_host_aon),
    .clk_core_aon       (clk_core_aon),
    .pwr_run_txq_host   (pwr_run_txq_host),
    .pwr_q_stop_ingress (pwr_q_stop_ingress),
    .txq_ingress_stopped(txq_ingress_stopped),
    .txq_host_idle      (txq_host_idle),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .s_axis_tx_tready   (s_axis_tx_tready),
    .s_axis_tx_tdata    (s_axis_tx_tdata),
    .s_axis_tx_tkeep    (s_axis_tx_tkeep),
    .s_axis_tx_tlast    (s_axis_tx_tlast),
    .s_axis_tx_tdest    (s_axis_tx_tdest),
    .s_axis_tx_tuser    (s_axis_tx_tuser),
    .tx_space           (tx_space),
    .txq_tx_space       (txq_tx_space),
    .ct_en              (ct_en),
    .pmac_map           (tsel_pmac_map),
    .ct_thresh          (ct_thresh),
    .max_pay            (max_pay),
    .limit              (limit),
    .room               (room),
    .room_ct            (room_ct),
    .exp_free_req       (exp_ret_req),
    .exp_free_page      (exp_ret_page),
    .exp_free_ack       (exp_ret_ack),
    .pre_free_req       (pre_ret_req),
    .pre_free_page      (pre_ret_page),
    .pre_free_ack       (pre_ret_ack),
    .exp_next_re        (exp_nx_re),
    .exp_next_raddr     (exp_nx_raddr),
    .exp_next_rdata     (exp_nx_rdata),
    .pre_next_re        (pre_nx_re),
    .pre_next_raddr     (pre_nx_raddr),
    .pre_next_rdata     (pre_nx_rdata),
    .free_count         (free_count),
    .take               (take),
    .take_q             (take_q),
    .drop_valid         (drop_valid),
    .drop_q             (drop_q),
    .drop_n             (drop_n),
    .buf_req            (wr_req),
    .buf_addr           (wr_addr),
    .buf_wdata          (wr_wdata),
    .nx_ev_q            (nx_ev_q),
    .ev_valid           (ev_valid),
    .ev_link            (ev_link),
    .ev_q               (ev_q),
    .ev_first           (ev_first),
    .ev_desc            (ev_desc),
    .op_valid           (op_valid),
    .op_first           (op_first),
    .op_lines           (op_lines),
    .st_abort           (st_abort),
    .st_oversize        (st_oversize),
    .st_limit           (st_limit),
    .st_trunc           (st_trunc),
    .st_ct_abort        (st_ct_abort),
    .st_class           (st_class),
    .tail_ev            (tail_ev_core),
    .idle               (in_idle)
  );

  // ------------------------------------------------------------------------------------------
  // Queue manager and read contexts
  // ------------------------------------------------------------------------------------------
  // Returns of frames not started, from each read context to the queue manager.
  wire                  exp_rq_valid;
  wire [           2:0] exp_rq_q;
  wire [        PW-1:0] exp_rq_first;
  wire [VG_TXQ_D_W-1:0] exp_rq_desc;
  wire                  exp_rq_ack;
  wire                  pre_rq_valid;
  wire [           2:0] pre_rq_q;
  wire [        PW-1:0] pre_rq_first;
  wire [VG_TXQ_D_W-1:0] pre_rq_desc;
  wire                  pre_rq_ack;
  wire                  exp_requeue;
  wire                  pre_requeue;

  // One-cycle pulses to tsel (another gate) are shown only in a cycle this gate has an edge.
  assign txq_exp_requeue = exp_requeue && pwr_run_txq_core;
  assign txq_pre_requeue = pre_requeue && pwr_run_txq_core;

  vg_txq_qmgr #(
    .NC    (NC),
    .NP    (NP),
    .PW    (PW),
    .DESC_W(VG_TXQ_D_W),
    .NL_W  (VG_TXQ_NL_W)
  ) u_qmgr (
    .clk         (clk_core),
    .rst_n       (dp_rst_core_n),
    .nx_ev_q     (nx_ev_q),
    .ev_valid    (ev_valid),
    .ev_link     (ev_link),
    .ev_q        (ev_q),
    .ev_first    (ev_first),
    .ev_desc     (ev_desc),
    .exp_grant   (tsel_exp_grant),
    .exp_take    (exp_take),
    .exp_q       (tsel_exp_class),
    .pre_grant   (tsel_pre_grant),
    .pre_take    (pre_take),
    .pre_q       (tsel_pre_class),
    .exp_hd_valid(exp_hd_valid),
    .exp_hd_first(exp_hd_first),
    .exp_hd_desc (exp_hd_desc),
    .exp_rq_valid(exp_rq_valid),
    .exp_rq_q    (exp_rq_q),
    .exp_rq_first(exp_rq_first),
    .exp_rq_desc (exp_rq_desc),
    .exp_rq_ack  (exp_rq_ack),
    .pre_rq_valid(pre_rq_valid),
    .pre_rq_q    (pre_rq_q),
    .pre_rq_first(pre_rq_first),
    .pre_rq_desc (pre_rq_desc),
    .pre_rq_ack  (pre_rq_ack),
    .pre_hd_valid(pre_hd_valid),
    .pre_hd_first(pre_hd_first),
    .pre_hd_desc (pre_hd_desc),
    .q_nonempty  (txq_q_nonempty),
    .q_head_len  (txq_q_head_len),
    .wr_take     (take),
    .wr_take_q   (take_q),
    .exp_ret     (exp_ret_ack),
    .exp_ret_q   (exp_ret_q),
    .pre_ret     (pre_ret_ack),
    .pre_ret_q   (pre_ret_q),
    .drop_valid  (drop_valid),
    .drop_q      (drop_q),
    .drop_n      (drop_n),
    .limit       (limit),
    .fill        (fill),
    .room        (room),
    .room_ct     (room_ct),
    .idle        (qm_idle)
  );

  vg_txq_rdctx #(
    .LINE_W(LW),
    .PW    (PW),
    .DESC_W(VG_TXQ_D_W),
    .NL_W  (VG_TXQ_NL_W)
  ) u_exp (
    .clk      (clk_core),
    .rst_n    (dp_rst_core_n),
    .grant    (tsel_exp_grant),
    .hd_valid (exp_hd_valid),
    .hd_first (exp_hd_first),
    .hd_desc  (exp_hd_desc),
    .take     (exp_take),
    .busy     (txq_exp_busy),
    .op_valid (op_valid),
    .op_first (op_first),
    .op_lines (op_lines),
    .ev_valid (ev_valid),
    .ev_link  (ev_link),
    .ev_first (ev_first),
    .ev_desc  (ev_desc),
    .buf_req  (exp_req),
    .buf_lvl  (exp_lvl),
    .buf_strm (exp_strm),
    .buf_gnt  (exp_gnt),
    .buf_addr (exp_addr),
    .buf_rdata(buf_rdata),
    .nx_re    (exp_nx_re),
    .nx_raddr (exp_nx_raddr),
    .nx_rdata (exp_nx_rdata),
    .ret_req  (exp_ret_req),
    .ret_page (exp_ret_page),
    .ret_q    (exp_ret_q),
    .ret_ack  (exp_ret_ack),
    .idle     (exp_idle),
    .o_valid  (exp_valid_w),
    .o_ready  (txmm_exp_ready),
    .o_data   (txq_exp_data),
    .o_nbytes (txq_exp_nbytes),
    .o_sof    (txq_exp_sof),
    .o_eof    (txq_exp_eof),
    .o_err    (txq_exp_err),
    .o_class  (txq_exp_class),
    .o_tscmd  (txq_exp_tscmd),
    .o_tsid   (txq_exp_tsid),
    .o_len    (txq_exp_len),
    .o_drop   (txmm_exp_drop),
    .i_start  (txmm_exp_start),
    .i_ret    (txmm_exp_ret),
    .rq_valid (exp_rq_valid),
    .rq_q     (exp_rq_q),
    .rq_first (exp_rq_first),
    .rq_desc  (exp_rq_desc),
    .rq_ack   (exp_rq_ack),
    .requeue  (exp_requeue)
  );

  // The preemptable frame presented is ended early by an underrun or a link-failure end: the
  // context discards it the same way either way; only the underrun is counted (u_ctl).
  wire pre_end = txmm_pre_drop || txmm_pre_abort;
  // A merge pulse that keeps the core side from being quiet (not counted).
  wire mm_ev = txmm_exp_start || txmm_pre_start || txmm_exp_ret || txmm_pre_ret || txmm_pre_abort;

  vg_txq_rdctx #(
    .LINE_W(LW),
    .PW    (PW),
    .DESC_W(VG_TXQ_D_W),
    .NL_W  (VG_TXQ_NL_W)
  ) u_pre (
    .clk      (clk_core),
    .rst_n    (dp_rst_core_n),
    .grant    (tsel_pre_grant),
    .hd_valid (pre_hd_valid),
    .hd_first (pre_hd_first),
    .hd_desc  (pre_hd_desc),
    .take     (pre_take),
    .busy     (txq_pre_busy),
    .op_valid (op_valid),
    .op_first (op_first),
    .op_lines (op_lines),
    .ev_valid (ev_valid),
    .ev_link  (ev_link),
    .ev_first (ev_first),
    .ev_desc  (ev_desc),
    .buf_req  (pre_req),
    .buf_lvl  (pre_lvl),
    .buf_strm (pre_strm),
    .buf_gnt  (pre_gnt),
    .buf_addr (pre_addr),
    .buf_rdata(buf_rdata),
    .nx_re    (pre_nx_re),
    .nx_raddr (pre_nx_raddr),
    .nx_rdata (pre_nx_rdata),
    .ret_req  (pre_ret_req),
    .ret_page (pre_ret_page),
    .ret_q    (pre_ret_q),
    .ret_ack  (pre_ret_ack),
    .idle     (pre_idle),
    .o_valid  (pre_valid_w),
    .o_ready  (txmm_pre_ready),
    .o_data   (txq_pre_data),
    .o_nbytes (txq_pre_nbytes),
    .o_sof    (txq_pre_sof),
    .o_eof    (txq_pre_eof),
    .o_err    (txq_pre_err),
    .o_class  (txq_pre_class),
    .o_tscmd  (txq_pre_tscmd),
    .o_tsid   (txq_pre_tsid),
    .o_len    (txq_pre_len),
    .o_drop   (pre_end),
    .i_start  (txmm_pre_start),
    .i_ret    (txmm_pre_ret),
    .rq_valid (pre_rq_valid),
    .rq_q     (pre_rq_q),
    .rq_first (pre_rq_first),
    .rq_desc  (pre_rq_desc),
    .rq_ack   (pre_rq_ack),
    .requeue  (pre_requeue)
  );

  // ------------------------------------------------------------------------------------------
  // Packet buffer, its port arbiter and the buffer input register
  // ------------------------------------------------------------------------------------------
  vg_txq_buf #(
    .LINE_W(LW),
    .NLINES(NLINES),
    .LAW   (LAW)
  ) u_buf (
    .clk     (clk_core),
    .rst_n   (dp_rst_core_n),
    .wr_req  (wr_req),
    .wr_addr (wr_addr),
    .wr_wdata(wr_wdata),
    .wr_gnt  (wr_gnt),
    .exp_req (exp_req),
    .exp_lvl (exp_lvl),
    .exp_strm(exp_strm),
    .exp_addr(exp_addr),
    .exp_gnt (exp_gnt),
    .pre_req (pre_req),
    .pre_lvl (pre_lvl),
    .pre_strm(pre_strm),
    .pre_addr(pre_addr),
    .pre_gnt (pre_gnt),
    .rdata   (buf_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Control and status: maximum length, register window, interrupt events, statistics record,
  // run masks and the core idle flag
  // ------------------------------------------------------------------------------------------
  vg_txq_ctl #(
    .NC        (NC),
    .NP        (NP),
    .PW        (PW),
    .PAGE_BYTES(LB * VG_TXQ_LPP)
  ) u_ctl (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .dp_rst_n     (dp_rst_core_n),
    .pwr_run      (pwr_run_txq_core),
    .txq_core_idle(txq_core_idle),
    .rb_req       (rb_req_txq),
    .rb_wr        (rb_wr),
    .rb_addr      (rb_addr),
    .rb_wdata     (rb_wdata),
    .rb_lock      (rb_lock),
    .rb_ack       (txq_rb_ack),
    .rb_rdata     (txq_rb_rdata),
    .rb_err       (txq_rb_err),
    .pwr_max_len  (pwr_max_len),
    .max_pay      (max_pay),
    .ct_en        (ct_en),
    .ct_thresh    (ct_thresh),
    .limit        (limit),
    .free_count   (free_count),
    .fill         (fill),
    .tx_space     (tx_space),
    .st_abort     (st_abort),
    .st_oversize  (st_oversize),
    .st_limit     (st_limit),
    .st_trunc     (st_trunc),
    .st_ct_abort  (st_ct_abort),
    .st_class     (st_class),
    .tail_ev      (tail_ev_core),
    .exp_drop     (txmm_exp_drop),
    .pre_drop     (txmm_pre_drop),
    .mm_ev        (mm_ev),
    .txq_irq_ev   (txq_irq_ev),
    .txq_st_valid (txq_st_valid),
    .txq_st_len   (txq_st_len),
    .txq_st_class (txq_st_class),
    .txq_st_flags (txq_st_flags),
    .txq_st_vec   (txq_st_vec),
    .in_idle      (in_idle),
    .qm_idle      (qm_idle),
    .exp_idle     (exp_idle),
    .pre_idle     (pre_idle),
    .exp_grant    (tsel_exp_grant),
    .pre_grant    (tsel_pre_grant),
    .exp_valid    (exp_valid_w),
    .pre_valid    (pre_valid_w),
    .txq_exp_valid(txq_exp_valid),
    .txq_pre_valid(txq_pre_valid)
  );

  // The writer's request is granted in its cycle, always (its grant is not used).
  wire unused_wr_gnt;
  assign unused_wr_gnt = wr_gnt;

endmodule
