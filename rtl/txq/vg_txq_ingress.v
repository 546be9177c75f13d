// vg_txq_ingress: TX queue manager ingress, from the host TX stream to buffer lines, pages
// and descriptor events.
//
// Function: vg_txq_host is the AXI4-Stream slave (clk_host) with the host FIFO and the tail
// pulse crossing to clk_core, and the TX space synchronizer back to the host; vg_txq_wr pops
// the host FIFO, packs lines, admits pages (the spare of vg_txq_flist and the room flags of
// the queue manager), drops frames and forms the descriptor, occupancy and statistics events;
// vg_txq_flist keeps the free pages, the spare and the page-link table, and takes the page
// returns of the read contexts.
// Latency: host beat to buffer grant about 7 core cycles with two beats per line (TX queue
// page, "Latencies"); a returned page counts in free_count two edges after its ack.
// Handshakes: AXI4-Stream valid/ready on the host side; the packet-buffer write is granted in
// its cycle, always; page returns held until acknowledged; page-link reads answered in the
// next cycle.
module vg_txq_ingress #(
  parameter HOST_DW = 128,
  parameter NC      = 8,
  parameter LINE_W  = 256,
  parameter NP      = 256,
  parameter PW      = 8,
  parameter DESC_W  = 40,
  parameter NL_W    = 11,
  parameter HF_W    = 147,
  parameter HF_AW   = 4
) (
  // Clocks and resets: host side (TXQ_HOST gated clock) and core side (TXQ_CORE gated clock)
  input  wire                 clk_host,
  input  wire                 rst_host_n,
  input  wire                 dp_rst_host_n,
  input  wire                 clk_core,
  input  wire                 dp_rst_core_n,
  // Free-running host clock (TX space status synchronizer) and core clock (host FIFO's
  // write-pointer synchronizer)
  input  wire                 clk_host_aon,
  input  wire                 clk_core_aon,
  // Power (clk_host): run level, quiesce ingress stop, status, idle flag (registered)
  input  wire                 pwr_run_txq_host,
  input  wire                 pwr_q_stop_ingress,
  output wire                 txq_ingress_stopped,
  output wire                 txq_host_idle,
  // Host TX stream (AXI4-Stream slave, clk_host)
  input  wire                 s_axis_tx_tvalid,
  output wire                 s_axis_tx_tready,
  input  wire [  HOST_DW-1:0] s_axis_tx_tdata,
  input  wire [HOST_DW/8-1:0] s_axis_tx_tkeep,
  input  wire                 s_axis_tx_tlast,
  input  wire [          2:0] s_axis_tx_tdest,
  input  wire [         10:0] s_axis_tx_tuser,
  // TX space status: core-side register in, synchronized to clk_host_aon out
  input  wire [       NC-1:0] tx_space,
  output wire [       NC-1:0] txq_tx_space,
  // Configuration and room flags (clk_core levels)
  input  wire [       NC-1:0] ct_en,
  input  wire [       NC-1:0] pmac_map,
  input  wire [         13:0] ct_thresh,
  input  wire [         13:0] max_pay,
  input  wire [    NC*16-1:0] limit,
  input  wire [       NC-1:0] room,
  input  wire [       NC-1:0] room_ct,
  // Page returns and page-link reads of the read contexts, free pages
  input  wire                 exp_free_req,
  input  wire [       PW-1:0] exp_free_page,
  output wire                 exp_free_ack,
  input  wire                 pre_free_req,
  input  wire [       PW-1:0] pre_free_page,
  output wire                 pre_free_ack,
  input  wire                 exp_next_re,
  input  wire [       PW-1:0] exp_next_raddr,
  output wire [       PW-1:0] exp_next_rdata,
  input  wire                 pre_next_re,
  input  wire [       PW-1:0] pre_next_raddr,
  output wire [       PW-1:0] pre_next_rdata,
  output wire [         PW:0] free_count,
  // Occupancy events to the queue manager
  output wire                 take,
  output wire [          2:0] take_q,
  output wire                 drop_valid,
  output wire [          2:0] drop_q,
  output wire [         PW:0] drop_n,
  // Packet-buffer write (always granted in its cycle)
  output wire                 buf_req,
  output wire [       PW+2:0] buf_addr,
  output wire [   LINE_W-1:0] buf_wdata,
  // Descriptor events; nx_ev_q is the queue of the event of the next cycle; open frame
  output wire [          2:0] nx_ev_q,
  output wire                 ev_valid,
  output wire                 ev_link,
  output wire [          2:0] ev_q,
  output wire [       PW-1:0] ev_first,
  output wire [   DESC_W-1:0] ev_desc,
  output wire                 op_valid,
  output wire [       PW-1:0] op_first,
  output wire [     NL_W-1:0] op_lines,
  // Statistics events (one-cycle): the writer's, with the frame's class; a discarded tail
  output wire                 st_abort,
  output wire                 st_oversize,
  output wire                 st_limit,
  output wire                 st_trunc,
  output wire                 st_ct_abort,
  output wire [          2:0] st_class,
  output wire                 tail_ev,
  // Core side idle: no beat in the host FIFO, writer and free list idle (power idle term)
  output wire                 idle
);

  // ------------------------------------------------------------------------------------------
  // Host side, host FIFO and tail pulse crossing
  // ------------------------------------------------------------------------------------------
  wire            hf_empty;
  wire [HF_W-1:0] hf_rdata;
  wire            hf_rd_en;

  vg_txq_host #(
    .HOST_DW(HOST_DW),
    .NC     (NC),
    .HF_W   (HF_W),
    .HF_AW  (HF_AW)
  ) u_host (
    .clk                (clk_host),
    .rst_n              (rst_host_n),
    .dp_rst_n           (dp_rst_host_n),
    .pwr_run            (pwr_run_txq_host),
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
    .clk_core           (clk_core),
    .clk_core_aon       (clk_core_aon),
    .dp_rst_core_n      (dp_rst_core_n),
    .hf_rd_en           (hf_rd_en),
    .hf_rdata           (hf_rdata),
    .hf_empty           (hf_empty),
    .tail_ev_core       (tail_ev),
    .clk_aon            (clk_host_aon),
    .tx_space_core      (tx_space),
    .txq_tx_space       (txq_tx_space)
  );

  // ------------------------------------------------------------------------------------------
  // Writer and free list (clk_core)
  // ------------------------------------------------------------------------------------------
  wire          spare_valid;
  wire [PW-1:0] spare_page;
  wire          spare_take;
  wire          link_req;
  wire [PW-1:0] link_from;
  wire [PW-1:0] link_to;
  wire          chain_req;
  wire [PW-1:0] chain_first;
  wire [PW-1:0] chain_last;
  wire [  PW:0] chain_n;
  wire          chain_ack;
  wire          wr_idle;
  wire          fl_idle;

  vg_txq_wr #(
    .HOST_DW(HOST_DW),
    .LINE_W (LINE_W),
    .NC     (NC),
    .NP     (NP),
    .PW     (PW),
    .DESC_W (DESC_W),
    .NL_W   (NL_W),
    .HF_W   (HF_W)
  ) u_wr (
    .clk        (clk_core),
    .rst_n      (dp_rst_core_n),
    .hf_empty   (hf_empty),
    .hf_data    (hf_rdata),
    .hf_rd_en   (hf_rd_en),
    .ct_en      (ct_en),
    .pmac_map   (pmac_map),
    .ct_thresh  (ct_thresh),
    .max_pay    (max_pay),
    .free_pages (free_count),
    .limit      (limit),
    .room       (room),
    .room_ct    (room_ct),
    .spare_valid(spare_valid),
    .spare_page (spare_page),
    .spare_take (spare_take),
    .link_req   (link_req),
    .link_from  (link_from),
    .link_to    (link_to),
    .chain_req  (chain_req),
    .chain_first(chain_first),
    .chain_last (chain_last),
    .chain_n    (chain_n),
    .chain_ack  (chain_ack),
    .take       (take),
    .take_q     (take_q),
    .drop_valid (drop_valid),
    .drop_q     (drop_q),
    .drop_n     (drop_n),
    .buf_req    (buf_req),
    .buf_addr   (buf_addr),
    .buf_wdata  (buf_wdata),
    .nx_ev_q    (nx_ev_q),
    .ev_valid   (ev_valid),
    .ev_link    (ev_link),
    .ev_q       (ev_q),
    .ev_first   (ev_first),
    .ev_desc    (ev_desc),
    .op_valid   (op_valid),
    .op_first   (op_first),
    .op_lines   (op_lines),
    .st_abort   (st_abort),
    .st_oversize(st_oversize),
    .st_limit   (st_limit),
    .st_trunc   (st_trunc),
    .st_ct_abort(st_ct_abort),
    .st_class   (st_class),
    .idle       (wr_idle)
  );

  vg_txq_flist #(
    .NP(NP),
    .PW(PW)
  ) u_flist (
    .clk           (clk_core),
    .rst_n         (dp_rst_core_n),
    .spare_valid   (spare_valid),
    .spare_page    (spare_page),
    .spare_take    (spare_take),
    .link_req      (link_req),
    .link_from     (link_from),
    .link_to       (link_to),
    .chain_req     (chain_req),
    .chain_first   (chain_first),
    .chain_last    (chain_last),
    .chain_n       (chain_n),
    .chain_ack     (chain_ack),
    .exp_free_req  (exp_free_req),
    .exp_free_page (exp_free_page),
    .exp_free_ack  (exp_free_ack),
    .pre_free_req  (pre_free_req),
    .pre_free_page (pre_free_page),
    .pre_free_ack  (pre_free_ack),
    .exp_next_re   (exp_next_re),
    .exp_next_raddr(exp_next_raddr),
    .exp_next_rdata(exp_next_rdata),
    .pre_next_re   (pre_next_re),
    .pre_next_raddr(pre_next_raddr),
    .pre_next_rdata(pre_next_rdata),
    .free_count    (free_count),
    .idle          (fl_idle)
  );

  // The writer's idle flag includes an empty host FIFO (its read side).
  assign idle = hf_empty && wr_idle && fl_idle;

endmodule
