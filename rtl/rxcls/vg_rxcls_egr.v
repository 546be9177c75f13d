// vg_rxcls_egr: RX egress: strict-priority frame selection, buffer fetch, line to beat split,
// core-to-host FIFOs and the host RX AXI4-Stream master.
//
// Function: e0 picks the highest class with a complete frame (parallel priority encoder) when
// e1, e2 and the next-frame register are empty; e1 asks the queue manager to pop that class,
// and in e2 its first page and length arrive and load the next-frame register. The fetch reads
// the header line (line 0 of the first page) and the data lines, walking next_page at each page
// end; after the last read it returns the page chain and loads the next frame in the same
// cycle. A tag shift register follows each read to the registered RAM output; lines enter a
// line FIFO (reads are issued only while fewer than its depth are outstanding). The splitter
// turns a header line into the frame information (TDEST, TUSER) and a data line into beats.
// Latency: read arbitration to line FIFO VG_RXC_RAM_LAT + 1 edges; line FIFO head to beat FIFO
// one edge per beat; beat FIFO to TVALID SYNC_STAGES + 1 host edges or one more.
// Handshakes: rd_req/rd_gnt (a read is issued in a cycle with both); ret_req held until
// ret_ack; AXI4-Stream on m_axis_rx_* (TVALID does not depend on TREADY). Reset: TVALID is low
// while rst_host_n is asserted; a frame cut by the datapath reset is not completed, and the
// first beat after the reset is the first beat of a whole frame (unit page, "Reset").
// Power: stop_egress holds e0 (no new frame); core_idle and host_idle for the idle flags of
// RXCLS_CORE and RXCLS_HOST; TVALID is masked with run_host (unit page, "Power").
module vg_rxcls_egr #(
  parameter HOST_DW     = 128,
  parameter LINE_W      = 256,
  parameter LINE_AW     = 11,
  parameter PAW         = 8,
  parameter NUM_CLASSES = 8,
  parameter BF_AW       = 4,
  parameter IF_AW       = 3
) (
  // Core clock and datapath reset
  input  wire                   clk_core,
  input  wire                   rst_core_n,
  // Host clock and datapath reset
  input  wire                   clk_host,
  input  wire                   rst_host_n,
  // Class queues
  input  wire [NUM_CLASSES-1:0] q_nonempty,
  output wire                   pop_valid,
  output wire [            2:0] pop_cls,
  input  wire                   pop_done,
  input  wire [        PAW-1:0] pop_head,
  input  wire [           13:0] pop_len,
  // Buffer reads
  output wire                   rd_req,
  output wire [    LINE_AW-1:0] rd_addr,
  input  wire                   rd_gnt,
  input  wire [     LINE_W-1:0] ram_rdata,
  // Page walk
  output wire [        PAW-1:0] walk_pg,
  input  wire [        PAW-1:0] walk_next,
  // Page chain return
  output wire                   ret_req,
  output wire [        PAW-1:0] ret_first,
  output wire [        PAW-1:0] ret_last,
  output wire [          PAW:0] ret_npg,
  output wire [            2:0] ret_cls,
  input  wire                   ret_ack,
  // Power: egress stop (clk_core), egress engine idle (clk_core, combinational from
  // registers), host gate run level and host idle flag (clk_host)
  input  wire                   stop_egress,
  output wire                   core_idle,
  input  wire                   run_host,
  output wire                   host_idle,
  // Host RX AXI4-Stream master (clk_host)
  output wire                   m_axis_rx_tvalid,
  input  wire                   m_axis_rx_tready,
  output wire [    HOST_DW-1:0] m_axis_rx_tdata,
  output wire [  HOST_DW/8-1:0] m_axis_rx_tkeep,
  output wire                   m_axis_rx_tlast,
  output wire [            2:0] m_axis_rx_tdest,
  output wire [           95:0] m_axis_rx_tuser
);

  `include "vg_rxcls_impl.vh"

  localparam integer LB = LINE_W / 8;  // octets per line
  localparam integer LBW = $clog2(LB);
  localparam integer HB = HOST_DW / 8;  // octets per beat
  localparam integer HBW = $clog2(HB);
  localparam integer BPL = LINE_W / HOST_DW;  // beats per line
  localparam integer BIW = (BPL > 2) ? 2 : 1;
  localparam integer BPL_M1 = BPL - 1;
  localparam [LBW-1:0] BPL_M1_L = BPL_M1[LBW-1:0];
  localparam integer LIP_W = VG_RXC_PAGE_LINES_W;
  localparam integer REM_W = 15 - LBW;  // lines of a frame plus the header
  localparam integer LFW = 1 + 1 + 3 + LBW + LINE_W;  // line FIFO word
  localparam integer LF_CW = $clog2(VG_RXC_LF_DEPTH + 1);
  localparam [LF_CW-1:0] LF_DEPTH_C = VG_RXC_LF_DEPTH[LF_CW-1:0];
  localparam integer BFW = HOST_DW + HB + 1;  // beat FIFO word: data, keep, last
  localparam integer IFW = 3 + 96;  // frame information: dest, user
  localparam integer NCW = 3;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (HOST_DW != 64 && HOST_DW != 128) begin : g_check_host_dw
      vg_param_error_rxcls_egr_host_dw u_param_error ();
    end
    if (LINE_W != VG_RXC_LINE_W_LARGE && LINE_W != VG_RXC_LINE_W_SMALL) begin : g_check_line_w
      vg_param_error_rxcls_egr_line_w u_param_error ();
    end
    if (BPL < 1 || BPL > 4) begin : g_check_bpl
      vg_param_error_rxcls_egr_bpl u_param_error ();
    end
    if (LINE_AW != PAW + LIP_W) begin : g_check_line_aw
      vg_param_error_rxcls_egr_line_aw u_param_error ();
    end
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_num_classes
      vg_param_error_rxcls_egr_num_classes u_param_error ();
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // e0: parallel priority encoder, highest class first
  // -----------------------------------------------------------------------------------------
  reg                    e1_valid_q;
  reg  [        NCW-1:0] e1_cls_q;
  reg                    e2_valid_q;
  reg                    nxt_valid_q;
  wire                   nxt_valid_d;
  reg  [        NCW-1:0] nxt_cls_q;
  reg  [        PAW-1:0] nxt_first_q;
  reg  [           13:0] nxt_len_q;
  wire [NUM_CLASSES-1:0] sel_oh;
  reg  [        NCW-1:0] sel_cls;
  wire                   sel_go;
  wire                   nxt_take;

  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_pe
      if (c == NUM_CLASSES - 1) begin : g_top
        assign sel_oh[c] = q_nonempty[c];
      end else begin : g_low
        assign sel_oh[c] = q_nonempty[c] && !(|q_nonempty[NUM_CLASSES-1:c+1]);
      end
    end
  endgenerate

  // One-hot to binary by OR of the set indices.
  always @* begin : p_sel_enc
    integer i;
    sel_cls = {NCW{1'b0}};
    for (i = 0; i < NUM_CLASSES; i = i + 1) begin
      sel_cls = sel_cls | ({NCW{sel_oh[i]}} & i[NCW-1:0]);
    end
  end

  // While stop_egress no new frame is selected; a frame already selected finishes.
  assign sel_go      = !e1_valid_q && !e2_valid_q && !nxt_valid_q && (|q_nonempty) &&
                       !stop_egress;
  assign pop_valid   = e1_valid_q;
  assign pop_cls     = e1_cls_q;
  assign nxt_valid_d = pop_done || (nxt_valid_q && !nxt_take);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      e1_valid_q  <= 1'b0;
      e2_valid_q  <= 1'b0;
      nxt_valid_q <= 1'b0;
    end else begin
      e1_valid_q  <= sel_go;
      e2_valid_q  <= e1_valid_q;
      nxt_valid_q <= nxt_valid_d;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      e1_cls_q <= {NCW{1'b0}};
    end else if (sel_go) begin
      e1_cls_q <= sel_cls;
    end
  end

  // e1_cls_q holds until the next selection, which waits for the next-frame register to empty.
  always @(posedge clk_core) begin
    if (pop_done) begin
      nxt_cls_q   <= e1_cls_q;
      nxt_first_q <= pop_head;
      nxt_len_q   <= pop_len;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Fetch
  // -----------------------------------------------------------------------------------------
  reg              act_q;
  reg              hdr_q;
  reg  [  NCW-1:0] f_cls_q;
  reg  [  PAW-1:0] f_first_q;
  reg  [  PAW-1:0] f_cur_q;
  reg  [LIP_W-1:0] f_lip_q;
  reg  [REM_W-1:0] f_rem_q;
  reg  [    PAW:0] f_npg_q;
  reg  [  LBW-1:0] f_lastb_q;
  reg              ret_pend_q;
  reg  [  PAW-1:0] ret_first_q;
  reg  [  PAW-1:0] ret_last_q;
  reg  [    PAW:0] ret_npg_q;
  reg  [  NCW-1:0] ret_cls_q;
  reg  [LF_CW-1:0] lf_resv_q;
  wire             f_last;
  wire             credit_ok;
  wire             issue;
  wire             lf_pop;
  wire [     13:0] nxt_len_m1;
  wire [REM_W-1:0] nxt_rem;
  wire             last_issue;
  wire             wrap;
  wire             fetch_en;
  wire             act_d;
  wire             hdr_d;
  wire [REM_W-1:0] rem_d;
  wire [LIP_W-1:0] lip_d;
  wire [    PAW:0] npg_d;
  wire             cur_en;
  wire [  PAW-1:0] cur_d;
  wire             ret_pend_d;
  wire [LF_CW-1:0] lf_resv_d;

  assign f_last     = f_rem_q == {{(REM_W - 1) {1'b0}}, 1'b1};
  assign credit_ok  = lf_resv_q != LF_DEPTH_C;
  // The last read waits while the previous frame's chain return is still pending.
  assign rd_req     = act_q && credit_ok && !(f_last && ret_pend_q);
  assign rd_addr    = {f_cur_q, f_lip_q};
  assign issue      = rd_req && rd_gnt;
  assign nxt_take   = nxt_valid_q && (!act_q || (issue && f_last));
  // Reads of a frame: its data lines, ceil(len / LB), plus the header line.
  assign nxt_len_m1 = nxt_len_q - 14'd1;
  assign nxt_rem    = {1'b0, nxt_len_m1[13:LBW]} + {{(REM_W - 2) {1'b0}}, 2'd2};
  assign walk_pg    = f_cur_q;

  // Next state of the fetch: a new frame is loaded, or a read moves on by one line.
  assign last_issue = issue && f_last;
  assign wrap       = issue && (f_lip_q == {LIP_W{1'b1}});
  assign fetch_en   = nxt_take || issue;
  assign act_d      = nxt_take || (act_q && !last_issue);
  assign hdr_d      = nxt_take;
  assign rem_d      = nxt_take ? nxt_rem : f_rem_q - 1'b1;
  assign lip_d      = nxt_take ? VG_RXC_HDR_LINE[LIP_W-1:0] : f_lip_q + 1'b1;
  assign npg_d      = nxt_take ? {{PAW{1'b0}}, 1'b1} : f_npg_q + {{PAW{1'b0}}, wrap};
  assign cur_en     = nxt_take || wrap;
  assign cur_d      = nxt_take ? nxt_first_q : walk_next;
  assign ret_pend_d = last_issue || (ret_pend_q && !ret_ack);
  assign lf_resv_d  = lf_resv_q + {{(LF_CW - 1) {1'b0}}, issue} -
                      {{(LF_CW - 1) {1'b0}}, lf_pop};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      act_q      <= 1'b0;
      ret_pend_q <= 1'b0;
      lf_resv_q  <= {LF_CW{1'b0}};
    end else begin
      act_q      <= act_d;
      ret_pend_q <= ret_pend_d;
      lf_resv_q  <= lf_resv_d;
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      hdr_q   <= 1'b0;
      f_rem_q <= {REM_W{1'b0}};
      f_lip_q <= {LIP_W{1'b0}};
      f_npg_q <= {(PAW + 1) {1'b0}};
    end else if (fetch_en) begin
      hdr_q   <= hdr_d;
      f_rem_q <= rem_d;
      f_lip_q <= lip_d;
      f_npg_q <= npg_d;
    end
  end

  // Frame fields and the page address (datapath).
  always @(posedge clk_core) begin
    if (nxt_take) begin
      f_cls_q   <= nxt_cls_q;
      f_first_q <= nxt_first_q;
      f_lastb_q <= nxt_len_m1[LBW-1:0];
    end
  end

  always @(posedge clk_core) begin
    if (cur_en) begin
      f_cur_q <= cur_d;
    end
  end

  // Page chain return of the frame whose last read was issued.
  always @(posedge clk_core) begin
    if (last_issue) begin
      ret_first_q <= f_first_q;
      ret_last_q  <= f_cur_q;
      ret_npg_q   <= f_npg_q;
      ret_cls_q   <= f_cls_q;
    end
  end

  assign ret_req   = ret_pend_q;
  assign ret_first = ret_first_q;
  assign ret_last  = ret_last_q;
  assign ret_npg   = ret_npg_q;
  assign ret_cls   = ret_cls_q;

  // -----------------------------------------------------------------------------------------
  // Read tags, following the RAM latency
  // -----------------------------------------------------------------------------------------
  localparam integer TW = 1 + 1 + 3 + LBW;
  reg     [VG_RXC_RAM_LAT-1:0] tag_v_q;
  reg     [            TW-1:0] tag_q   [0:VG_RXC_RAM_LAT-1];
  wire    [            TW-1:0] tag_in;
  wire    [VG_RXC_RAM_LAT-1:0] tag_v_d;
  integer                      k;

  assign tag_in = {hdr_q, f_last, f_cls_q, f_lastb_q};

  assign tag_v_d = {tag_v_q[VG_RXC_RAM_LAT-2:0], issue};

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tag_v_q <= {VG_RXC_RAM_LAT{1'b0}};
    end else begin
      tag_v_q <= tag_v_d;
    end
  end

  always @(posedge clk_core) begin
    if (issue) begin
      tag_q[0] <= tag_in;
    end
    for (k = 1; k < VG_RXC_RAM_LAT; k = k + 1) begin
      if (tag_v_q[k-1]) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Line FIFO and splitter
  // -----------------------------------------------------------------------------------------
  wire [    LFW-1:0] lf_rdata;
  wire               lf_empty;
  wire               lf_full;
  wire [  LF_CW-1:0] lf_level;
  wire               lf_hdr;
  wire               lf_lastl;
  wire [    NCW-1:0] lf_cls;
  wire [    LBW-1:0] lf_lastb;
  wire [ LINE_W-1:0] lf_line;
  reg  [    BIW-1:0] bi_q;
  wire [    BIW-1:0] bi_d;
  wire [    LBW-1:0] nb_m1;
  wire               beat_end;
  wire               beat_last;
  wire [    HBW-1:0] keep_m1;
  reg  [HOST_DW-1:0] beat_data;
  wire [     HB-1:0] beat_keep;
  wire               bf_full;
  wire               if_full;
  wire               bf_push;
  wire               if_push;

  vg_sync_fifo #(
    .W            (LFW),
    .DEPTH        (VG_RXC_LF_DEPTH),
    .POP_WHEN_FULL(0)
  ) u_line_fifo (
    .clk    (clk_core),
    .rst_n  (rst_core_n),
    .wr_en  (tag_v_q[VG_RXC_RAM_LAT-1]),
    .wr_data({tag_q[VG_RXC_RAM_LAT-1], ram_rdata}),
    .full   (lf_full),
    .rd_en  (lf_pop),
    .rd_data(lf_rdata),
    .empty  (lf_empty),
    .level  (lf_level)
  );

  // The reservation count keeps the line FIFO from filling; full and level are for checkers.
  wire unused_lf;
  assign unused_lf = lf_full ^ (^lf_level);

  assign {lf_hdr, lf_lastl, lf_cls, lf_lastb, lf_line} = lf_rdata;

  // Beats of this line less one, and TKEEP of the last beat.
  assign nb_m1     = lf_lastl ? (lf_lastb >> HBW) : BPL_M1_L;
  assign beat_end  = {{(LBW - BIW) {1'b0}}, bi_q} == nb_m1;
  assign beat_last = lf_lastl && beat_end;
  assign keep_m1   = lf_lastb[HBW-1:0];

  // DEI mark of a yellow frame (psfp): the header line's mark bit sets the TCI's DEI bit in
  // the frame's first data line on its way to the beats.
  reg               dei_mark_q;
  reg               first_dl_q;
  wire [LINE_W-1:0] line_m;
  wire [LINE_W-1:0] dei_one;

  assign dei_one = {{(LINE_W - 1) {1'b0}}, 1'b1} << VG_RXC_DEI_BIT;
  assign line_m  = (dei_mark_q && first_dl_q) ? (lf_line | dei_one) : lf_line;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      dei_mark_q <= 1'b0;
      first_dl_q <= 1'b0;
    end else if (if_push) begin
      dei_mark_q <= lf_line[VG_RXC_HDR_DEI];
      first_dl_q <= 1'b1;
    end else if (bf_push && beat_end) begin
      first_dl_q <= 1'b0;
    end
  end

  always @* begin : p_beat_mux
    integer b;
    beat_data = line_m[HOST_DW-1:0];
    for (b = 1; b < BPL; b = b + 1) begin
      if (bi_q == b[BIW-1:0]) begin
        beat_data = line_m[b*HOST_DW+:HOST_DW];
      end
    end
  end

  genvar kb;
  generate
    for (kb = 0; kb < HB; kb = kb + 1) begin : g_keep
      if (kb == 0) begin : g_first
        // The last beat holds at least one octet.
        assign beat_keep[kb] = 1'b1;
      end else begin : g_next
        assign beat_keep[kb] = !beat_last || (keep_m1 >= kb);
      end
    end
  endgenerate

  assign if_push = !lf_empty && lf_hdr && !if_full;
  assign bf_push = !lf_empty && !lf_hdr && !bf_full;
  assign lf_pop  = if_push || (bf_push && beat_end);

  assign bi_d = beat_end ? {BIW{1'b0}} : bi_q + 1'b1;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      bi_q <= {BIW{1'b0}};
    end else if (bf_push) begin
      bi_q <= bi_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Core-to-host FIFOs and the AXI4-Stream master
  // -----------------------------------------------------------------------------------------
  wire [BFW-1:0] bf_rdata;
  wire           bf_empty;
  wire [IFW-1:0] if_rdata;
  wire           if_empty;
  wire           host_xfer;
  wire [BF_AW:0] bf_wlevel;
  wire [BF_AW:0] bf_rlevel;
  wire [IF_AW:0] if_wlevel;
  wire [IF_AW:0] if_rlevel;

  vg_async_fifo #(
    .W          (BFW),
    .AW         (BF_AW),
    .SYNC_STAGES(2)
  ) u_beat_fifo (
    .wr_clk     (clk_core),
    .wr_rst_n   (rst_core_n),
    .wr_en      (bf_push),
    .wr_data    ({beat_data, beat_keep, beat_last}),
    .wr_full    (bf_full),
    .wr_level   (bf_wlevel),
    .rd_clk     (clk_host),
    .rd_sync_clk(clk_host),
    .rd_rst_n   (rst_host_n),
    .rd_en      (host_xfer),
    .rd_data    (bf_rdata),
    .rd_empty   (bf_empty),
    .rd_level   (bf_rlevel)
  );

  vg_async_fifo #(
    .W          (IFW),
    .AW         (IF_AW),
    .SYNC_STAGES(2)
  ) u_info_fifo (
    .wr_clk     (clk_core),
    .wr_rst_n   (rst_core_n),
    .wr_en      (if_push),
    .wr_data    ({lf_cls, lf_line[VG_RXC_HDR_W-1:0]}),
    .wr_full    (if_full),
    .wr_level   (if_wlevel),
    .rd_clk     (clk_host),
    .rd_sync_clk(clk_host),
    .rd_rst_n   (rst_host_n),
    .rd_en      (host_xfer && m_axis_rx_tlast),
    .rd_data    (if_rdata),
    .rd_empty   (if_empty),
    .rd_level   (if_rlevel)
  );

  wire unused_levels;
  assign unused_levels = ^{bf_wlevel, bf_rlevel, if_wlevel, if_rlevel};

  // A frame's information is pushed before its first beat and popped with its last beat, so
  // TDEST and TUSER are stable through the frame.
  // TVALID only in cycles with an edge of the host gate's clock. The gate closes only when the
  // FIFOs are empty (host_idle), so the mask never takes back an asserted TVALID.
  assign m_axis_rx_tvalid = !bf_empty && !if_empty && run_host;
  assign host_xfer        = m_axis_rx_tvalid && m_axis_rx_tready;
  assign m_axis_rx_tdata  = bf_rdata[BFW-1-:HOST_DW];
  assign m_axis_rx_tkeep  = bf_rdata[HB:1];
  assign m_axis_rx_tlast  = bf_rdata[0];
  assign m_axis_rx_tdest  = if_rdata[IFW-1-:3];
  assign m_axis_rx_tuser  = if_rdata[95:0];

  // -----------------------------------------------------------------------------------------
  // Idle flags
  // -----------------------------------------------------------------------------------------
  // Core: no frame selected, popped, waiting, fetched, returned, in the RAM pipeline or in the
  // line FIFO.
  assign core_idle = !(sel_go || e1_valid_q || e2_valid_q || nxt_valid_q || act_q || ret_pend_q ||
                       (|tag_v_q) || !lf_empty);

  // Host: both FIFOs empty as the read side sees them, and the core side quiet. The write
  // pointers reach the read side through two flops, like the quiet level; the quiet level
  // rises at least one core cycle after the last push, and is taken only after it has been
  // seen in two host cycles in a row, so that an empty read side is not a pointer still in
  // its synchronizer. A host gate closed on a stale empty would hold the last words of a frame.
  reg  core_quiet_q;
  wire quiet_h;
  reg  quiet_h_q;
  reg  host_idle_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_quiet_q <= 1'b0;
    end else begin
      core_quiet_q <= core_idle;
    end
  end

  vg_cdc_sync2 #(
    .W(1)
  ) u_quiet_sync (
    .clk  (clk_host),
    .rst_n(rst_host_n),
    .d    (core_quiet_q),
    .q    (quiet_h)
  );

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      quiet_h_q   <= 1'b0;
      host_idle_q <= 1'b0;
    end else begin
      quiet_h_q   <= quiet_h;
      host_idle_q <= bf_empty && if_empty && quiet_h && quiet_h_q;
    end
  end

  assign host_idle = host_idle_q;

endmodule
