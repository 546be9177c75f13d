// vg_rxcls: RX classifier and buffer (microarchitecture page "RX classifier and buffer").
//
// Function: address filter, VLAN class, two write contexts (express, preemptable) packing the
// RX MAC words into lines of a paged single-port packet buffer with per-class queues and tail
// drop of whole frames (and drop of MAC control frames and of reassemblies the RX MAC
// discards), strict-priority egress to the host RX AXI4-Stream master through core-to-host
// FIFOs, flow-control levels, statistics records and the rxcls register window. This module
// checks the parameters and runs the SRAM arbitration (one command of a context, served round
// robin, else an egress read); vg_rxcls_buf holds the RAM with registered inputs and output.
// Latency: RX MAC word to its context 10 cycles (six of them for the psfp decisions);
// arbitration to registered RAM output 3 cycles; see the unit page for the frame latencies.
// Handshakes: rxm_* has no back-pressure; m_axis_rx_* is AXI4-Stream; register bus answers in
// two cycles. Power: clk_core is the RXCLS_CORE gated clock, clk_host the RXCLS_HOST gated
// clock; idle flags, run masks and the egress stop as the unit page, "Power", gives.
module vg_rxcls #(
  parameter HOST_DW      = 128,
  parameter NUM_CLASSES  = 8,
  parameter RX_BUF_BYTES = 65536,
  parameter HAS_25G      = 1
) (
  // Clocks and resets
  input  wire                   clk_core,
  input  wire                   dp_rst_core_n,
  input  wire                   rst_core_n,
  input  wire                   clk_host,
  input  wire                   dp_rst_host_n,
  // Power: gate run levels, idle flags (registered), egress stop (clk_core)
  input  wire                   pwr_run_rxcls_core,
  input  wire                   pwr_run_rxcls_host,
  output wire                   rxcls_core_idle,
  output wire                   rxcls_host_idle,
  input  wire                   pwr_q_stop_egress,
  output wire                   rxc_egress_stopped,
  // RX MAC word stream (clk_core)
  input  wire                   rxm_valid,
  input  wire [           63:0] rxm_data,
  input  wire [            3:0] rxm_nbytes,
  input  wire                   rxm_sof,
  input  wire                   rxm_eof,
  input  wire                   rxm_pmac,
  input  wire [           15:0] rxm_status,
  input  wire [           13:0] rxm_len,
  input  wire [           79:0] rxm_ts,
  // psfp results per context (clk_core, registered in psfp; unit page psfp, "Classifier
  // interface")
  input  wire [            1:0] psf_hdr_drop,
  input  wire [            1:0] psf_hdr_ipv_valid,
  input  wire [            5:0] psf_hdr_ipv,
  input  wire [            1:0] psf_eof_drop,
  input  wire [            1:0] psf_eof_yellow,
  // Host RX AXI4-Stream master (clk_host)
  output wire                   m_axis_rx_tvalid,
  input  wire                   m_axis_rx_tready,
  output wire [    HOST_DW-1:0] m_axis_rx_tdata,
  output wire [  HOST_DW/8-1:0] m_axis_rx_tkeep,
  output wire                   m_axis_rx_tlast,
  output wire [            2:0] m_axis_rx_tdest,
  output wire [           95:0] m_axis_rx_tuser,
  // Core register bus (clk_core)
  input  wire                   rb_req_rxcls,
  input  wire                   rb_wr,
  input  wire [           11:0] rb_addr,
  input  wire [           31:0] rb_wdata,
  input  wire                   rb_lock,
  output wire                   rxc_rb_ack,
  output wire [           31:0] rxc_rb_rdata,
  output wire                   rxc_rb_err,
  // Interrupt events (clk_core): [0] RX_DROP
  output wire [            0:0] rxc_irq_ev,
  // Flow-control levels (clk_core)
  output wire [NUM_CLASSES-1:0] rxc_fc_xoff,
  // Statistics record (clk_core)
  output wire                   rxc_st_valid,
  output wire [           13:0] rxc_st_len,
  output wire [            2:0] rxc_st_class,
  output wire [           15:0] rxc_st_flags,
  output wire [            7:0] rxc_st_vec
);

  `include "vg_rxcls_impl.vh"
  `include "vg_cfg_gateway.vh"
  `include "vg_cfg_sensor.vh"

  localparam integer LINE_W = (RX_BUF_BYTES == VG_RXC_BUF_LARGE) ? VG_RXC_LINE_W_LARGE :
                              VG_RXC_LINE_W_SMALL;
  localparam integer LINES = RX_BUF_BYTES * 8 / LINE_W;
  localparam integer LINE_AW = $clog2(LINES);
  localparam integer PAW = LINE_AW - VG_RXC_PAGE_LINES_W;
  localparam integer PAGE_BYTES = VG_RXC_PAGE_LINES * LINE_W / 8;
  localparam integer NC = NUM_CLASSES;
  localparam integer FW = PAW + 1;
  localparam [VG_RXC_PAGE_LINES_W-1:0] HDR_LINE = VG_RXC_HDR_LINE[VG_RXC_PAGE_LINES_W-1:0];
  // FIFO sizes from the latency budget of the unit page ("FIFO sizing"): the command FIFOs
  // follow the line rate (one RX MAC word per cycle at 25G, two per five at 10G), the
  // core-to-host FIFOs the host width.
  localparam integer CMD_DEPTH = (HAS_25G != 0) ? VG_GW_RXC_CMD_DEPTH : VG_SP_RXC_CMD_DEPTH;
  localparam integer BF_AW = (HOST_DW == VG_SP_HOST_DW) ? VG_SP_RXC_BEAT_FIFO_AW :
                             VG_GW_RXC_BEAT_FIFO_AW;
  localparam integer IF_AW = (HOST_DW == VG_SP_HOST_DW) ? VG_SP_RXC_INFO_FIFO_AW :
                             VG_GW_RXC_INFO_FIFO_AW;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (HOST_DW != 64 && HOST_DW != 128) begin : g_check_host_dw
      vg_param_error_host_dw u_param_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_num_classes
      vg_param_error_num_classes u_param_error ();
    end
    if (RX_BUF_BYTES != VG_RXC_BUF_LARGE && RX_BUF_BYTES != VG_RXC_BUF_SMALL) begin : g_check_buf
      vg_param_error_rx_buf_bytes u_param_error ();
    end
    if (HAS_25G != 0 && HAS_25G != 1) begin : g_check_has_25g
      vg_param_error_has_25g u_param_error ();
    end
  endgenerate

  // rxm_len counts octets before truncation; the stored length is counted from rxm_nbytes.
  wire unused_rxm_len;
  assign unused_rxm_len = ^rxm_len;

  // -----------------------------------------------------------------------------------------
  // Register window
  // -----------------------------------------------------------------------------------------
  wire             cfg_promisc;
  wire             cfg_fwd_bad;
  wire             cfg_fwd_ctl;
  wire             cfg_bcast_en;
  wire             cfg_mcast_all;
  wire [      2:0] cfg_def_class;
  wire [     23:0] cfg_pcp_map;
  wire [NC*16-1:0] cfg_limit;
  wire [NC*16-1:0] cfg_xoff;
  wire [NC*16-1:0] cfg_xon;
  wire [    767:0] cfg_uc_da;
  wire [     15:0] cfg_uc_valid;
  wire [    255:0] cfg_mc_hash;
  wire [NC*FW-1:0] fill;
  wire [    PAW:0] free_cnt;
  wire [      1:0] ev_filtered;
  wire [      1:0] ev_bad;
  wire [      1:0] ev_tail;
  wire             regs_busy;
  wire             regs_ack;
  wire             cls_busy;
  wire [      1:0] ctx_busy;
  wire             ev_busy;
  wire             st_valid;
  wire             egr_core_idle;
  wire [      1:0] ev_disc;
  wire [      1:0] ev_ctl;
  wire [      1:0] ev_psf;
  wire [      5:0] ev_cls;
  wire [     27:0] ev_len;

  vg_rxcls_regs #(
    .NUM_CLASSES(NUM_CLASSES),
    .PAW        (PAW),
    .PAGE_BYTES (PAGE_BYTES)
  ) u_regs (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .rb_req_rxcls (rb_req_rxcls),
    .rb_wr        (rb_wr),
    .rb_addr      (rb_addr),
    .rb_wdata     (rb_wdata),
    .rb_lock      (rb_lock),
    .rxc_rb_ack   (regs_ack),
    .rxc_rb_rdata (rxc_rb_rdata),
    .rxc_rb_err   (rxc_rb_err),
    .cfg_promisc  (cfg_promisc),
    .cfg_fwd_bad  (cfg_fwd_bad),
    .cfg_fwd_ctl  (cfg_fwd_ctl),
    .cfg_bcast_en (cfg_bcast_en),
    .cfg_mcast_all(cfg_mcast_all),
    .cfg_def_class(cfg_def_class),
    .cfg_pcp_map  (cfg_pcp_map),
    .cfg_limit    (cfg_limit),
    .cfg_xoff     (cfg_xoff),
    .cfg_xon      (cfg_xon),
    .cfg_uc_da    (cfg_uc_da),
    .cfg_uc_valid (cfg_uc_valid),
    .cfg_mc_hash  (cfg_mc_hash),
    .fill         (fill),
    .free_cnt     (free_cnt),
    .fc_xoff      (rxc_fc_xoff),
    .busy         (regs_busy)
  );

  // Tail-drop event, registered.
  reg  irq_drop_q;
  wire irq_drop_d;

  assign irq_drop_d = |ev_tail;

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      irq_drop_q <= 1'b0;
    end else begin
      irq_drop_q <= irq_drop_d;
    end
  end

  assign rxc_irq_ev[0] = irq_drop_q && pwr_run_rxcls_core;

  // -----------------------------------------------------------------------------------------
  // Classifier front end
  // -----------------------------------------------------------------------------------------
  wire        dl_valid;
  wire        dl_pmac;
  wire        dl_sof;
  wire        dl_eof;
  wire [63:0] dl_data;
  wire [ 3:0] dl_nbytes;
  wire [15:0] dl_status;
  wire [79:0] dl_ts;
  wire [ 1:0] res_accept;
  wire [ 3:0] res_match;
  wire [ 5:0] res_class;
  wire [ 1:0] res_vlan;
  wire [ 1:0] res_ctl;
  wire [ 1:0] res_psf_drop;
  wire        dl_psf_drop;
  wire        dl_psf_yellow;

  vg_rxcls_cls #(
    .NUM_CLASSES(NUM_CLASSES)
  ) u_cls (
    .clk              (clk_core),
    .rst_n            (dp_rst_core_n),
    .rxm_valid        (rxm_valid),
    .rxm_data         (rxm_data),
    .rxm_nbytes       (rxm_nbytes),
    .rxm_sof          (rxm_sof),
    .rxm_eof          (rxm_eof),
    .rxm_pmac         (rxm_pmac),
    .rxm_status       (rxm_status),
    .rxm_ts           (rxm_ts),
    .cfg_promisc      (cfg_promisc),
    .cfg_bcast_en     (cfg_bcast_en),
    .cfg_mcast_all    (cfg_mcast_all),
    .cfg_def_class    (cfg_def_class),
    .cfg_pcp_map      (cfg_pcp_map),
    .cfg_uc_da        (cfg_uc_da),
    .cfg_uc_valid     (cfg_uc_valid),
    .cfg_mc_hash      (cfg_mc_hash),
    .psf_hdr_drop     (psf_hdr_drop),
    .psf_hdr_ipv_valid(psf_hdr_ipv_valid),
    .psf_hdr_ipv      (psf_hdr_ipv),
    .psf_eof_drop     (psf_eof_drop),
    .psf_eof_yellow   (psf_eof_yellow),
    .dl_valid         (dl_valid),
    .dl_pmac          (dl_pmac),
    .dl_sof           (dl_sof),
    .dl_eof           (dl_eof),
    .dl_data          (dl_data),
    .dl_nbytes        (dl_nbytes),
    .dl_status        (dl_status),
    .dl_ts            (dl_ts),
    .res_accept       (res_accept),
    .res_match        (res_match),
    .res_class        (res_class),
    .res_vlan         (res_vlan),
    .res_ctl          (res_ctl),
    .res_psf_drop     (res_psf_drop),
    .dl_psf_drop      (dl_psf_drop),
    .dl_psf_yellow    (dl_psf_yellow),
    .busy             (cls_busy)
  );

  // -----------------------------------------------------------------------------------------
  // Write contexts and page admission
  // -----------------------------------------------------------------------------------------
  wire [          1:0] spare_valid;
  wire [    2*PAW-1:0] spare_pg;
  wire [          5:0] take_cls;
  wire [          1:0] pg_ok;
  wire [          1:0] take;
  wire [          1:0] take_chain;
  wire [    2*PAW-1:0] chain_prev;
  wire [          1:0] cmd_valid;
  wire [          3:0] cmd_type;
  wire [2*LINE_AW-1:0] cmd_addr;
  wire [ 2*LINE_W-1:0] cmd_data;
  wire [        193:0] cmd_hdr;
  wire [         27:0] cmd_len;
  wire [          5:0] cmd_cls;
  wire [    2*PAW-1:0] cmd_first;
  wire [    2*PAW-1:0] cmd_last;
  wire [     2*FW-1:0] cmd_npg;
  wire [          1:0] cmd_pop;
  wire [       FW-1:0] fill_sel      [0:1];
  wire [         15:0] limit_sel     [0:1];
  wire                 same_cls_take;

  genvar x;
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_ctx
      vg_rxcls_wctx #(
        .PMAC     (x),
        .LINE_W   (LINE_W),
        .LINE_AW  (LINE_AW),
        .PAW      (PAW),
        .CMD_DEPTH(CMD_DEPTH)
      ) u_wctx (
        .clk          (clk_core),
        .rst_n        (dp_rst_core_n),
        .in_valid     (dl_valid && (dl_pmac == x)),
        .in_data      (dl_data),
        .in_nbytes    (dl_nbytes),
        .in_sof       (dl_sof),
        .in_eof       (dl_eof),
        .in_status    (dl_status),
        .in_ts        (dl_ts),
        .in_psf_drop  (dl_psf_drop),
        .in_psf_yellow(dl_psf_yellow),
        .res_accept   (res_accept[x]),
        .res_match    (res_match[x*2+:2]),
        .res_class    (res_class[x*3+:3]),
        .res_vlan     (res_vlan[x]),
        .res_ctl      (res_ctl[x]),
        .res_psf_drop (res_psf_drop[x]),
        .cfg_fwd_bad  (cfg_fwd_bad),
        .cfg_fwd_ctl  (cfg_fwd_ctl),
        .take_cls     (take_cls[x*3+:3]),
        .pg_ok        (pg_ok[x]),
        .spare_pg     (spare_pg[x*PAW+:PAW]),
        .take         (take[x]),
        .take_chain   (take_chain[x]),
        .chain_prev   (chain_prev[x*PAW+:PAW]),
        .cmd_valid    (cmd_valid[x]),
        .cmd_type     (cmd_type[x*2+:2]),
        .cmd_addr     (cmd_addr[x*LINE_AW+:LINE_AW]),
        .cmd_data     (cmd_data[x*LINE_W+:LINE_W]),
        .cmd_hdr      (cmd_hdr[x*97+:97]),
        .cmd_len      (cmd_len[x*14+:14]),
        .cmd_cls      (cmd_cls[x*3+:3]),
        .cmd_first    (cmd_first[x*PAW+:PAW]),
        .cmd_last     (cmd_last[x*PAW+:PAW]),
        .cmd_npg      (cmd_npg[x*FW+:FW]),
        .cmd_pop      (cmd_pop[x]),
        .ev_filtered  (ev_filtered[x]),
        .ev_tail_drop (ev_tail[x]),
        .ev_bad       (ev_bad[x]),
        .ev_disc      (ev_disc[x]),
        .ev_ctl       (ev_ctl[x]),
        .ev_psf       (ev_psf[x]),
        .ev_cls       (ev_cls[x*3+:3]),
        .ev_len       (ev_len[x*14+:14]),
        .busy         (ctx_busy[x])
      );

      assign fill_sel[x]  = fill[take_cls[x*3+:3]*FW+:FW];
      assign limit_sel[x] = cfg_limit[take_cls[x*3+:3]*16+:16];
    end
  endgenerate

  // The express context decides first; the preemptable context counts a page the express
  // context takes for the same class in this cycle. No path runs back to the express side.
  assign same_cls_take = take[0] && (take_cls[2:0] == take_cls[5:3]);
  assign pg_ok[0] = spare_valid[0] && ({{(16 - FW) {1'b0}}, fill_sel[0]} < limit_sel[0]);
  assign pg_ok[1] = spare_valid[1] &&
                    (({{(16 - FW) {1'b0}}, fill_sel[1]} + {15'd0, same_cls_take}) < limit_sel[1]);

  // -----------------------------------------------------------------------------------------
  // Command arbitration: one context command per cycle, round robin
  // -----------------------------------------------------------------------------------------
  reg  [        1:0] eof_ph_q;
  reg                rr_last_q;
  wire               gnt_ctx;
  wire               gnt_any;
  wire [        1:0] g_type;
  wire               g_eof_ph;
  wire               g_write;
  wire               g_ret;
  wire               g_link;
  wire [LINE_AW-1:0] g_addr;
  wire [ LINE_W-1:0] g_data;
  wire [    PAW-1:0] g_first;

  // The context not served last wins when both have a command.
  assign gnt_any  = |cmd_valid;
  assign gnt_ctx  = (cmd_valid == 2'b11) ? !rr_last_q : cmd_valid[1];
  assign g_type   = cmd_type[gnt_ctx*2+:2];
  assign g_eof_ph = eof_ph_q[gnt_ctx];
  assign g_write  = gnt_any && (g_type != VG_RXC_CMD_RET);
  assign g_ret    = gnt_any && (g_type == VG_RXC_CMD_RET);
  assign g_link   = g_write && (g_type == VG_RXC_CMD_EOF) && g_eof_ph;
  assign g_first  = cmd_first[gnt_ctx*PAW+:PAW];
  assign g_addr   = g_link ? {g_first, HDR_LINE} : cmd_addr[gnt_ctx*LINE_AW+:LINE_AW];
  assign g_data   = g_link ? {{(LINE_W - VG_RXC_HDR_W - 1) {1'b0}}, cmd_hdr[gnt_ctx*97+:97]} :
                    cmd_data[gnt_ctx*LINE_W+:LINE_W];
  assign cmd_pop  = {2{gnt_any && (g_ret || (g_type == VG_RXC_CMD_LINE) || g_link)}} &
                    {gnt_ctx, !gnt_ctx};

  // EOF phase per context: set by the first grant of an EOF command, cleared by its second.
  wire [1:0] eof_ph_en;
  wire [1:0] eof_ph_d;

  assign eof_ph_en = {2{g_write && (g_type == VG_RXC_CMD_EOF)}} & {gnt_ctx, !gnt_ctx};
  assign eof_ph_d  = ~eof_ph_q;

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      rr_last_q <= 1'b0;
    end else if (gnt_any) begin
      rr_last_q <= gnt_ctx;
    end
  end

  generate
    for (x = 0; x < 2; x = x + 1) begin : g_eof_phase
      always @(posedge clk_core or negedge dp_rst_core_n) begin
        if (!dp_rst_core_n) begin
          eof_ph_q[x] <= 1'b0;
        end else if (eof_ph_en[x]) begin
          eof_ph_q[x] <= eof_ph_d[x];
        end
      end
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Page manager and queues
  // -----------------------------------------------------------------------------------------
  wire           ret_valid;
  wire [PAW-1:0] ret_first;
  wire [PAW-1:0] ret_last;
  wire [  PAW:0] ret_npg;
  wire [    2:0] ret_cls;
  wire           egr_ret_req;
  wire [PAW-1:0] egr_ret_first;
  wire [PAW-1:0] egr_ret_last;
  wire [  PAW:0] egr_ret_npg;
  wire [    2:0] egr_ret_cls;
  wire           egr_ret_ack;
  wire [PAW-1:0] walk_pg;
  wire [PAW-1:0] walk_next;
  wire           pop_valid;
  wire [    2:0] pop_cls;
  wire           pop_done;
  wire [PAW-1:0] pop_head;
  wire [   13:0] pop_len;
  wire [ NC-1:0] q_nonempty;

  // A context's RET goes first; the egress return waits in its pending register.
  assign ret_valid   = g_ret || egr_ret_req;
  assign ret_first   = g_ret ? cmd_first[gnt_ctx*PAW+:PAW] : egr_ret_first;
  assign ret_last    = g_ret ? cmd_last[gnt_ctx*PAW+:PAW] : egr_ret_last;
  assign ret_npg     = g_ret ? cmd_npg[gnt_ctx*FW+:FW] : egr_ret_npg;
  assign ret_cls     = g_ret ? cmd_cls[gnt_ctx*3+:3] : egr_ret_cls;
  assign egr_ret_ack = egr_ret_req && !g_ret;

  vg_rxcls_pgmgr #(
    .PAW        (PAW),
    .NUM_CLASSES(NUM_CLASSES)
  ) u_pgmgr (
    .clk        (clk_core),
    .rst_n      (dp_rst_core_n),
    .spare_valid(spare_valid),
    .spare_pg   (spare_pg),
    .take       (take),
    .take_cls   (take_cls),
    .take_chain (take_chain),
    .chain_prev (chain_prev),
    .ret_valid  (ret_valid),
    .ret_first  (ret_first),
    .ret_last   (ret_last),
    .ret_npg    (ret_npg),
    .ret_cls    (ret_cls),
    .rd_pg      (walk_pg),
    .rd_next    (walk_next),
    .fill       (fill),
    .free_cnt   (free_cnt)
  );

  vg_rxcls_qmgr #(
    .PAW        (PAW),
    .NUM_CLASSES(NUM_CLASSES)
  ) u_qmgr (
    .clk       (clk_core),
    .rst_n     (dp_rst_core_n),
    .link_valid(g_link),
    .link_cls  (cmd_cls[gnt_ctx*3+:3]),
    .link_first(g_first),
    .link_len  (cmd_len[gnt_ctx*14+:14]),
    .pop_valid (pop_valid),
    .pop_cls   (pop_cls),
    .pop_done  (pop_done),
    .pop_head  (pop_head),
    .pop_len   (pop_len),
    .q_nonempty(q_nonempty)
  );

  // -----------------------------------------------------------------------------------------
  // Flow-control levels and statistics records
  // -----------------------------------------------------------------------------------------
  vg_rxcls_ev #(
    .NUM_CLASSES(NUM_CLASSES),
    .PAW        (PAW)
  ) u_ev (
    .clk        (clk_core),
    .rst_n      (dp_rst_core_n),
    .fill       (fill),
    .cfg_xoff   (cfg_xoff),
    .cfg_xon    (cfg_xon),
    .fc_xoff    (rxc_fc_xoff),
    .ev_filtered(ev_filtered),
    .ev_tail    (ev_tail),
    .ev_bad     (ev_bad),
    .ev_disc    (ev_disc),
    .ev_ctl     (ev_ctl),
    .ev_psf     (ev_psf),
    .ev_cls     (ev_cls),
    .ev_len     (ev_len),
    .link_valid (g_link),
    .link_cls   (cmd_cls[gnt_ctx*3+:3]),
    .link_len   (cmd_len[gnt_ctx*14+:14]),
    .st_valid   (st_valid),
    .st_len     (rxc_st_len),
    .st_class   (rxc_st_class),
    .st_flags   (rxc_st_flags),
    .st_vec     (rxc_st_vec),
    .busy       (ev_busy)
  );

  // -----------------------------------------------------------------------------------------
  // Packet buffer: registered inputs, registered output
  // -----------------------------------------------------------------------------------------
  wire               rd_req;
  wire [LINE_AW-1:0] rd_addr;
  wire               rd_gnt;
  wire [ LINE_W-1:0] ram_rdata;
  wire               buf_busy;

  vg_rxcls_buf #(
    .LINE_W (LINE_W),
    .LINE_AW(LINE_AW),
    .LINES  (LINES)
  ) u_pbuf (
    .clk    (clk_core),
    .rst_n  (dp_rst_core_n),
    .wr_en  (g_write),
    .wr_addr(g_addr),
    .wr_data(g_data),
    .rd_req (rd_req),
    .rd_addr(rd_addr),
    .rd_gnt (rd_gnt),
    .rdata  (ram_rdata),
    .busy   (buf_busy)
  );

  // -----------------------------------------------------------------------------------------
  // Egress
  // -----------------------------------------------------------------------------------------
  vg_rxcls_egr #(
    .HOST_DW    (HOST_DW),
    .LINE_W     (LINE_W),
    .LINE_AW    (LINE_AW),
    .PAW        (PAW),
    .NUM_CLASSES(NUM_CLASSES),
    .BF_AW      (BF_AW),
    .IF_AW      (IF_AW)
  ) u_egr (
    .clk_core        (clk_core),
    .rst_core_n      (dp_rst_core_n),
    .clk_host        (clk_host),
    .rst_host_n      (dp_rst_host_n),
    .q_nonempty      (q_nonempty),
    .pop_valid       (pop_valid),
    .pop_cls         (pop_cls),
    .pop_done        (pop_done),
    .pop_head        (pop_head),
    .pop_len         (pop_len),
    .rd_req          (rd_req),
    .rd_addr         (rd_addr),
    .rd_gnt          (rd_gnt),
    .ram_rdata       (ram_rdata),
    .walk_pg         (walk_pg),
    .walk_next       (walk_next),
    .ret_req         (egr_ret_req),
    .ret_first       (egr_ret_first),
    .ret_last        (egr_ret_last),
    .ret_npg         (egr_ret_npg),
    .ret_cls         (egr_ret_cls),
    .ret_ack         (egr_ret_ack),
    .stop_egress     (pwr_q_stop_egress),
    .core_idle       (egr_core_idle),
    .run_host        (pwr_run_rxcls_host),
    .host_idle       (rxcls_host_idle),
    .m_axis_rx_tvalid(m_axis_rx_tvalid),
    .m_axis_rx_tready(m_axis_rx_tready),
    .m_axis_rx_tdata (m_axis_rx_tdata),
    .m_axis_rx_tkeep (m_axis_rx_tkeep),
    .m_axis_rx_tlast (m_axis_rx_tlast),
    .m_axis_rx_tdest (m_axis_rx_tdest),
    .m_axis_rx_tuser (m_axis_rx_tuser)
  );

  // -----------------------------------------------------------------------------------------
  // Power: idle flag of RXCLS_CORE, masks, egress stopped
  // -----------------------------------------------------------------------------------------
  // Busy: an RX MAC word presented or in the classifier stages, an open frame or a command of a
  // write context, a spare page to refill, a record or a settling flow-control level, a RAM
  // access, an egress frame, a register access, or a pulse still to be seen. Frames stored in
  // the queues are work only while the egress may start them: under pwr_q_stop_egress the unit
  // may stop with frames held for the host. The flag is registered on the gated clock, so a
  // stop released while the gate is closed is seen only after the gate reopens (unit page,
  // "Power").
  wire core_busy;
  reg  core_idle_q;

  assign core_busy = rxm_valid || cls_busy || (|ctx_busy) || (|cmd_valid) || (|eof_ph_q) ||
                     (({1'b0, free_cnt} != {(PAW + 2) {1'b0}}) && !(&spare_valid)) || ev_busy ||
                     buf_busy || !egr_core_idle || rb_req_rxcls || regs_busy || irq_drop_q ||
                     ((|q_nonempty) && !pwr_q_stop_egress);

  always @(posedge clk_core or negedge dp_rst_core_n) begin
    if (!dp_rst_core_n) begin
      core_idle_q <= 1'b0;
    end else begin
      core_idle_q <= !core_busy;
    end
  end

  assign rxcls_core_idle    = core_idle_q;
  assign rxc_egress_stopped = egr_core_idle;
  assign rxc_st_valid       = st_valid && pwr_run_rxcls_core;
  assign rxc_rb_ack         = regs_ack && pwr_run_rxcls_core;

endmodule
