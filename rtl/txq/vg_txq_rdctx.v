// vg_txq_rdctx: one read context of the TX queue manager (express or preemptable).
// Function: a grant names a queue; the context takes its head descriptor in the grant cycle,
// or, while that head is being reloaded, in the first cycle it is valid (busy meanwhile). It
// walks the frame's pages: one buffer line per granted request while it holds a prefetch
// credit and the line exists (line < nlines, or the writer's line count while open); the first
// request is made in the take cycle. It reads NEXT[page] ahead, moves on after line 7 of a
// page and returns the old page, and returns the last page after the last line, or, for a
// frame not yet started at the merge (i_start), parks the frame with that page until it starts
// (at most two frames not started). Lines land in a prefetch FIFO of PF lines with sideband;
// the output presents one 64-bit word at a time (first word fall through); a store-and-forward
// frame is held back until min(nlines, HOLD) lines are stored (not one taken while linked open,
// even if its done comes before its first read). o_drop (the merge ended the frame presented:
// underrun, link-failure end) drops its lines and walks its rest without reads. i_ret returns the
// frames not started, newest first, to their queues (rq_*), then pulses requeue once per frame.
// Latency: take to first buffer request 0 cycles; a request granted in cycle n gives the word
// at the output in cycle n + 3 (bypass), n + 4 through the FIFO. busy from the cycle after the
// grant until the last read is issued and the last page queued or the frame parked, and during
// a return.
// Handshakes: buf_req held until buf_gnt; ret_req held until ret_ack; rq_valid held until
// rq_ack; stream valid/ready.
module vg_txq_rdctx #(
  parameter LINE_W = 256,
  parameter PW     = 8,
  parameter DESC_W = 40,
  parameter NL_W   = 11
) (
  // Clock and reset
  input  wire              clk,
  input  wire              rst_n,
  // Grant, head descriptor of the granted queue (same cycle) and the take of that head
  input  wire              grant,
  input  wire              hd_valid,
  input  wire [    PW-1:0] hd_first,
  input  wire [DESC_W-1:0] hd_desc,
  output wire              take,
  output wire              busy,
  // Open cut-through frame and writer events (done broadcast)
  input  wire              op_valid,
  input  wire [    PW-1:0] op_first,
  input  wire [  NL_W-1:0] op_lines,
  input  wire              ev_valid,
  input  wire              ev_link,
  input  wire [    PW-1:0] ev_first,
  input  wire [DESC_W-1:0] ev_desc,
  // Packet-buffer read
  output wire              buf_req,
  output wire [       2:0] buf_lvl,
  output wire              buf_strm,
  input  wire              buf_gnt,
  output wire [    PW+2:0] buf_addr,
  input  wire [LINE_W-1:0] buf_rdata,
  // Page-link table read (data in the cycle after nx_re)
  output wire              nx_re,
  output wire [    PW-1:0] nx_raddr,
  input  wire [    PW-1:0] nx_rdata,
  // Page return to the free list
  output wire              ret_req,
  output wire [    PW-1:0] ret_page,
  output wire [       2:0] ret_q,
  input  wire              ret_ack,
  // No frame, no line stored or in flight, no page return pending (power idle term)
  output wire              idle,
  // Word stream to the merge
  output wire              o_valid,
  input  wire              o_ready,
  output wire [      63:0] o_data,
  output wire [       3:0] o_nbytes,
  output wire              o_sof,
  output wire              o_eof,
  output wire              o_err,
  output wire [       2:0] o_class,
  output wire [       1:0] o_tscmd,
  output wire [       7:0] o_tsid,
  output wire [      13:0] o_len,
  input  wire              o_drop,
  // Merge: frame started (oldest not started), return of the frames not started
  input  wire              i_start,
  input  wire              i_ret,
  // Return of a frame to the front of its queue (queue manager), and one pulse per frame
  // returned after the last of them (tsel's context tracking)
  output wire              rq_valid,
  output wire [       2:0] rq_q,
  output wire [    PW-1:0] rq_first,
  output wire [DESC_W-1:0] rq_desc,
  input  wire              rq_ack,
  output reg               requeue
);

  `include "vg_txq_impl.vh"

  localparam integer LW = LINE_W;
  localparam integer LBW = $clog2(LW / 8);
  localparam integer WPL = LW / 64;
  localparam integer WPLW = $clog2(WPL);
  localparam integer PF = VG_TXQ_PF_LINES;
  localparam integer CW = $clog2(PF + 1);
  localparam integer PF_INT = PF;
  localparam [CW-1:0] CRED_FULL = PF_INT[CW-1:0];
  localparam integer WPL_M1 = WPL - 1;
  localparam [WPLW-1:0] NW_FULL = WPL_M1[WPLW-1:0];
  localparam integer CPW = NL_W - VG_TXQ_LPP_W;
  localparam [1:0] NX_NONE = 2'd0;
  localparam [1:0] NX_PEND = 2'd1;
  localparam [1:0] NX_VALID = 2'd2;
  // Sideband of a prefetch line.
  localparam integer SB_TAG = 0;
  localparam integer SB_LEN_LSB = 1;
  localparam integer SB_TSID_LSB = 15;
  localparam integer SB_TSCMD_LSB = 23;
  localparam integer SB_CLASS_LSB = 25;
  localparam integer SB_ERR = 28;
  localparam integer SB_NB_LSB = 29;
  localparam integer SB_EOF = 33;
  localparam integer SB_SOF = 34;
  localparam integer SB_NW_LSB = 35;
  // A store-and-forward frame is presented once min(nlines, HOLD) lines are stored: at least
  // six words, which cover the read latency and the cycles lost before the frame is pulled.
  localparam integer HOLD = (WPL == 2) ? 3 : 2;
  localparam [NL_W-1:0] HOLD_NL = HOLD[NL_W-1:0];
  localparam integer SB_HOLD_LSB = 35 + WPLW;  // [+1:+0] lines to hold for
  localparam integer SB_W = 37 + WPLW;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (DESC_W != VG_TXQ_D_W || NL_W != VG_TXQ_NL_W) begin : g_check_desc
      vg_param_error_txq_rdctx_desc u_param_error ();
    end
    if (LINE_W != VG_TXQ_LINE_W_LARGE && LINE_W != VG_TXQ_LINE_W_SMALL) begin : g_check_line_w
      vg_param_error_txq_rdctx_line_w u_param_error ();
    end
    if (PF < 2 || PF > 7 || CW > 3) begin : g_check_pf
      vg_param_error_txq_rdctx_pf u_param_error ();
    end
  endgenerate

  // Frame being walked.
  reg             act_q;
  reg             wt_q;
  reg             busy_q;
  reg             disc_q;
  reg             tag_q;
  reg  [  PW-1:0] d_first_q;
  reg  [    13:0] d_len_q;
  reg  [NL_W-1:0] d_nl_q;
  reg             d_open_q;
  reg             d_ct_q;  // taken while linked open: presented as a cut-through frame
  reg             d_err_q;
  reg  [     1:0] d_tscmd_q;
  reg  [     7:0] d_tsid_q;
  reg  [     2:0] d_class_q;
  reg  [NL_W-1:0] lidx_q;
  reg  [ CPW-1:0] cpi_q;
  reg  [  PW-1:0] cur_q;
  reg             pgd_q;
  reg  [     1:0] nx_st_q;
  reg  [  PW-1:0] nx_page_q;
  reg             rt_v_q;
  reg  [  PW-1:0] rt_page_q;
  reg  [     2:0] rt_q_q;
  reg  [  CW-1:0] cred_q;
  // Started flag of the frame being walked; the parked frame (walk done, not started or its
  // last page not yet returned); the return to the queues (i_ret).
  reg             wst_q;
  reg             pv_q;
  reg             pst_q;
  reg  [  PW-1:0] p_first_q;
  reg  [    13:0] p_len_q;
  reg  [NL_W-1:0] p_nl_q;
  reg             p_err_q;
  reg  [     1:0] p_tscmd_q;
  reg  [     7:0] p_tsid_q;
  reg  [     2:0] p_class_q;
  reg             rtn_q;
  reg  [     1:0] rtn_age_q;
  reg  [     1:0] rpop_q;
  wire            ret_on;
  wire            ret_next;
  wire            w_st_eff;
  wire            p_to_rt;
  wire            rq_w;

  // Done broadcast for the descriptor being taken or held.
  wire            dn_v;
  wire [    13:0] dn_len;
  wire [NL_W-1:0] dn_nl;
  wire            dn_err;
  wire            ld_dn;
  wire            act_dn;

  assign dn_v   = ev_valid && !ev_link;
  assign dn_len = ev_desc[VG_TXQ_D_LEN_LSB+:14];
  assign dn_nl  = ev_desc[VG_TXQ_D_NL_LSB+:NL_W];
  assign dn_err = ev_desc[VG_TXQ_D_ERR_BIT];
  assign ld_dn  = dn_v && hd_desc[VG_TXQ_D_OPEN_BIT] && (hd_first == ev_first);
  assign act_dn = dn_v && act_q && d_open_q && (d_first_q == ev_first);

  // ------------------------------------------------------------------------------------------
  // Take of the head descriptor and the walk state of this cycle (the taken descriptor in the
  // take cycle, the registers otherwise): the first line is requested in the take cycle.
  // ------------------------------------------------------------------------------------------
  wire            wt_next;
  wire            c_act;
  wire [  PW-1:0] c_first;
  wire            c_open;
  wire            c_ct;
  wire [NL_W-1:0] c_nl;
  wire [    13:0] c_len;
  wire            c_err;
  wire [     1:0] c_tscmd;
  wire [     7:0] c_tsid;
  wire [     2:0] c_class;
  wire [NL_W-1:0] c_lidx;
  wire [ CPW-1:0] c_cpi;
  wire [  PW-1:0] c_cur;
  wire            c_pgd;
  wire [     1:0] c_nx_st;
  wire            c_disc;
  wire            c_tag;

  // A grant while the head is being reloaded waits for it (busy is high meanwhile).
  assign take    = (grant || wt_q) && hd_valid;
  assign wt_next = (grant || wt_q) && !hd_valid;

  assign c_act   = act_q || take;
  assign c_first = take ? hd_first : d_first_q;
  assign c_open  = take ? (hd_desc[VG_TXQ_D_OPEN_BIT] && !ld_dn) : d_open_q;
  assign c_ct    = take ? hd_desc[VG_TXQ_D_OPEN_BIT] : d_ct_q;
  assign c_nl    = take ? (ld_dn ? dn_nl : hd_desc[VG_TXQ_D_NL_LSB+:NL_W]) : d_nl_q;
  assign c_len   = take ? (ld_dn ? dn_len : hd_desc[VG_TXQ_D_LEN_LSB+:14]) : d_len_q;
  assign c_err   = take ? (ld_dn ? dn_err : hd_desc[VG_TXQ_D_ERR_BIT]) : d_err_q;
  assign c_tscmd = take ? hd_desc[VG_TXQ_D_TSCMD_LSB+:2] : d_tscmd_q;
  assign c_tsid  = take ? hd_desc[VG_TXQ_D_TSID_LSB+:8] : d_tsid_q;
  assign c_class = take ? hd_desc[VG_TXQ_D_Q_LSB+:3] : d_class_q;
  assign c_lidx  = take ? {NL_W{1'b0}} : lidx_q;
  assign c_cpi   = take ? {CPW{1'b0}} : cpi_q;
  assign c_cur   = take ? hd_first : cur_q;
  assign c_pgd   = take ? 1'b0 : pgd_q;
  assign c_nx_st = take ? NX_NONE : nx_st_q;
  assign c_disc  = take ? 1'b0 : disc_q;
  assign c_tag   = take ? !tag_q : tag_q;

  // ------------------------------------------------------------------------------------------
  // Walk and issue
  // ------------------------------------------------------------------------------------------
  wire [NL_W-1:0] avail;
  wire            more;
  wire            nx_cond;
  wire            issue_ok;
  wire            issue;
  wire            rt_busy;
  wire            pg_cross;
  wire            fin;
  wire            fin_all;
  wire            fin_ret;
  wire            fin_park;
  wire [NL_W-1:0] next_pg_start;
  wire            out_drop_mine;

  // While open, only lines the writer has written and marked non-final may be read.
  assign avail         = c_open ? ((op_valid && op_first == c_first) ? op_lines :
      {NL_W{1'b0}}) : c_nl;
  assign more          = c_lidx < avail;
  assign next_pg_start = {c_cpi + {{(CPW - 1) {1'b0}}, 1'b1}, {VG_TXQ_LPP_W{1'b0}}};
  assign nx_cond       = c_act && (c_nx_st == NX_NONE) && (avail > next_pg_start);
  assign issue_ok      = c_act && !c_pgd && more && (c_disc || cred_q != {CW{1'b0}}) && !ret_on;
  assign buf_req       = issue_ok && !c_disc;
  assign issue         = issue_ok && (c_disc || buf_gnt);
  assign rt_busy       = rt_v_q && !ret_ack;
  assign pg_cross      = c_act && c_pgd && (c_nx_st == NX_VALID) && !rt_busy;
  // End of the walk: a started frame returns its last page now; one not started is parked
  // with it (the page is returned when the frame starts).
  assign fin_all       = c_act && !c_open && (c_lidx == c_nl);
  assign fin_ret       = fin_all && w_st_eff && !rt_busy;
  assign fin_park      = fin_all && !w_st_eff && !pv_q && !ret_on;
  assign fin           = fin_ret || fin_park;
  assign buf_addr      = {c_cur, c_lidx[VG_TXQ_LPP_W-1:0]};
  assign nx_re         = nx_cond;
  assign nx_raddr      = c_cur;
  assign busy          = busy_q;
  // Lines stored in the prefetch FIFO or in flight towards it, for the buffer arbiter.
  assign buf_lvl       = {{(3 - CW) {1'b0}}, CRED_FULL - cred_q};

  // Walk state next values.
  reg            act_next;
  reg            disc_next;
  reg            d_open_next;
  reg [NL_W-1:0] lidx_next;
  reg [ CPW-1:0] cpi_next;
  reg            pgd_next;
  reg [     1:0] nx_st_next;
  reg            rt_v_next;

  always @* begin
    act_next    = c_act && !fin && !(rq_ack && rq_w);
    disc_next   = c_disc || out_drop_mine;
    d_open_next = c_open && !act_dn;
    lidx_next   = c_lidx + {{(NL_W - 1) {1'b0}}, issue};
    cpi_next    = c_cpi + {{(CPW - 1) {1'b0}}, pg_cross};
    pgd_next    = c_pgd;
    if (pg_cross) begin
      pgd_next = 1'b0;
    end else if (issue && (c_lidx[VG_TXQ_LPP_W-1:0] == {VG_TXQ_LPP_W{1'b1}})) begin
      pgd_next = 1'b1;
    end
    nx_st_next = c_nx_st;
    if (pg_cross) begin
      nx_st_next = NX_NONE;
    end else if (nx_cond) begin
      nx_st_next = NX_PEND;
    end else if (c_nx_st == NX_PEND) begin
      nx_st_next = NX_VALID;
    end
    rt_v_next = rt_v_q;
    if (pg_cross || fin_ret || p_to_rt) begin
      rt_v_next = 1'b1;
    end else if (ret_ack) begin
      rt_v_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q    <= 1'b0;
      wt_q     <= 1'b0;
      busy_q   <= 1'b0;
      disc_q   <= 1'b0;
      tag_q    <= 1'b0;
      d_open_q <= 1'b0;
      d_ct_q   <= 1'b0;
      lidx_q   <= {NL_W{1'b0}};
      cpi_q    <= {CPW{1'b0}};
      pgd_q    <= 1'b0;
      nx_st_q  <= NX_NONE;
      rt_v_q   <= 1'b0;
    end else begin
      act_q    <= act_next;
      wt_q     <= wt_next;
      busy_q   <= act_next || wt_next || ret_next;
      disc_q   <= disc_next;
      tag_q    <= c_tag;
      d_open_q <= d_open_next;
      d_ct_q   <= c_ct;
      lidx_q   <= lidx_next;
      cpi_q    <= cpi_next;
      pgd_q    <= pgd_next;
      nx_st_q  <= nx_st_next;
      rt_v_q   <= rt_v_next;
    end
  end

  // Descriptor fields of the frame being walked; a done broadcast completes an open one.
  always @(posedge clk) begin
    if (take) begin
      d_len_q <= c_len;
      d_nl_q  <= c_nl;
      d_err_q <= c_err;
    end else if (act_dn) begin
      d_len_q <= dn_len;
      d_nl_q  <= dn_nl;
      d_err_q <= dn_err;
    end
    if (take) begin
      d_first_q <= hd_first;
      d_tscmd_q <= c_tscmd;
      d_tsid_q  <= c_tsid;
      d_class_q <= c_class;
    end
    if (take || pg_cross) begin
      cur_q <= pg_cross ? nx_page_q : hd_first;
    end
    if (c_nx_st == NX_PEND) begin
      nx_page_q <= nx_rdata;
    end
    if (pg_cross || fin_ret) begin
      rt_page_q <= c_cur;
      rt_q_q    <= c_class;
    end else if (p_to_rt) begin
      rt_page_q <= p_first_q;
      rt_q_q    <= p_class_q;
    end
  end

  assign ret_req  = rt_v_q;
  assign ret_page = rt_page_q;
  assign ret_q    = rt_q_q;

  // ------------------------------------------------------------------------------------------
  // Read pipeline: issue, buffer input register, SRAM macro, output register; push into the
  // prefetch FIFO
  // ------------------------------------------------------------------------------------------
  wire [ LBW-1:0] lm1;
  wire            is_eof;
  reg  [SB_W-1:0] iss_sb;
  reg             s1_v_q;
  reg  [SB_W-1:0] s1_sb_q;
  reg             s2_v_q;
  reg  [SB_W-1:0] s2_sb_q;
  reg             s3_v_q;
  reg  [SB_W-1:0] s3_sb_q;

  // Last line: octets - 1 within the line give its word count and last-word octets.
  assign lm1    = c_len[LBW-1:0] - {{(LBW - 1) {1'b0}}, 1'b1};
  assign is_eof = !c_open && (c_lidx + {{(NL_W - 1) {1'b0}}, 1'b1} == c_nl);

  always @* begin
    iss_sb                  = {SB_W{1'b0}};
    iss_sb[SB_TAG]          = c_tag;
    iss_sb[SB_LEN_LSB+:14]  = c_open ? VG_TXQ_LEN_UNKNOWN : c_len;
    iss_sb[SB_TSID_LSB+:8]  = c_tsid;
    iss_sb[SB_TSCMD_LSB+:2] = c_tscmd;
    iss_sb[SB_CLASS_LSB+:3] = c_class;
    iss_sb[SB_ERR]          = is_eof && c_err;
    iss_sb[SB_NB_LSB+:4]    = is_eof ? {1'b0, lm1[2:0]} + 4'd1 : 4'd8;
    iss_sb[SB_EOF]          = is_eof;
    iss_sb[SB_SOF]          = c_lidx == {NL_W{1'b0}};
    // The first line of a store-and-forward frame carries the number of lines to hold for. A
    // frame taken while linked open is a cut-through frame even when its done came with the
    // take or before its first read: all its lines are written then, so its words follow at
    // least as early as those of a frame still open, and it is presented at once.
    iss_sb[SB_HOLD_LSB+:2]  = ((c_lidx == {NL_W{1'b0}}) && !c_ct) ?
        ((c_nl < HOLD_NL) ? c_nl[1:0] : HOLD_NL[1:0]) : 2'd0;
    iss_sb[SB_NW_LSB+:WPLW] = is_eof ? lm1[LBW-1:3] : NW_FULL;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
      s3_v_q <= 1'b0;
    end else begin
      s1_v_q <= issue && !c_disc;
      s2_v_q <= s1_v_q;
      s3_v_q <= s2_v_q;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_sb_q <= iss_sb;
    end
    if (s1_v_q) begin
      s2_sb_q <= s1_sb_q;
    end
    if (s2_v_q) begin
      s3_sb_q <= s2_sb_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Prefetch FIFO and word output. The head line is the FIFO's oldest line or, while the FIFO
  // is empty, the line arriving from the buffer this cycle (bypass): it is presented at once
  // and pushed unless it is used up (or discarded) in this cycle. A line with a hold count is
  // never presented from the bypass (its count needs lines stored).
  // ------------------------------------------------------------------------------------------
  wire [SB_W+LW-1:0] pf_rdata;
  wire               pf_empty;
  wire               unused_pf_full;
  wire               byp;
  wire               hd_v;
  wire [   SB_W-1:0] h_sb;
  wire [     LW-1:0] h_line;
  reg  [   WPLW-1:0] wp_q;
  reg                odisc_q;
  reg                odisc_tag_q;
  reg                out_tag_q;
  reg                out_mid_q;
  reg  [   WPLW-1:0] wp_next;
  reg                odisc_next;
  reg                out_mid_next;
  wire [     CW-1:0] cred_next;
  wire               h_disc;
  wire               last_w;
  wire               xfer;
  wire               pf_pop;
  wire               pf_push;
  wire [     CW-1:0] pf_level;

  assign byp     = pf_empty && s3_v_q;
  assign hd_v    = !pf_empty || s3_v_q;
  assign pf_push = s3_v_q && !(byp && pf_pop);

  vg_sync_fifo #(
    .W    (SB_W + LW),
    .DEPTH(PF)
  ) u_pf (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (pf_push),
    .wr_data({s3_sb_q, buf_rdata}),
    .full   (unused_pf_full),
    .rd_en  (pf_pop && !pf_empty),
    .rd_data(pf_rdata),
    .empty  (pf_empty),
    .level  (pf_level)
  );

  assign h_sb          = byp ? s3_sb_q : pf_rdata[SB_W+LW-1:LW];
  assign h_line        = byp ? buf_rdata : pf_rdata[LW-1:0];
  // Lines of a frame the merge has ended early are dropped without being presented.
  assign h_disc        = (odisc_q && hd_v && (h_sb[SB_TAG] == odisc_tag_q)) || (ret_on && hd_v);
  assign last_w        = wp_q == h_sb[SB_NW_LSB+:WPLW];
  assign xfer          = o_valid && o_ready;
  assign pf_pop        = (xfer && last_w) || h_disc;
  // The frame the merge ended is the one presented (out_tag_q). It is the frame being walked only
  // if that has started: frames before it have been taken whole, so their walks have ended, and
  // frames walked behind it (parked or in the walk registers) have not started. The one-bit tag
  // alone would also match the frame two takes later, walked while this one is still presented.
  assign out_drop_mine = o_drop && act_q && wst_q && (tag_q == out_tag_q);
  // Credits: one per line stored in or in flight towards the prefetch FIFO (or presented from
  // the bypass and not yet used up).
  assign cred_next     = cred_q - {{(CW - 1) {1'b0}}, (issue && !c_disc)} +
      {{(CW - 1) {1'b0}}, pf_pop};

  always @* begin
    wp_next = wp_q;
    if (pf_pop) begin
      wp_next = {WPLW{1'b0}};
    end else if (xfer) begin
      wp_next = wp_q + {{(WPLW - 1) {1'b0}}, 1'b1};
    end
    // Discard of the ended frame's lines: it ends at the first line of another frame, or when no
    // line is stored or in flight (its walk reads no more lines after the o_drop cycle), so that
    // the context is idle after the last frame.
    odisc_next = odisc_q;
    if (o_drop) begin
      odisc_next = 1'b1;
    end else if (odisc_q && hd_v && (h_sb[SB_TAG] != odisc_tag_q)) begin
      odisc_next = 1'b0;
    end else if (odisc_q && pf_empty && !s1_v_q && !s2_v_q && !s3_v_q) begin
      odisc_next = 1'b0;
    end
    // Output inside a frame: from a word that is not the last to the last word or a drop.
    out_mid_next = out_mid_q;
    if (o_drop || (xfer && o_eof) || ret_on) begin
      out_mid_next = 1'b0;
    end else if (xfer) begin
      out_mid_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q        <= {WPLW{1'b0}};
      odisc_q     <= 1'b0;
      odisc_tag_q <= 1'b0;
      out_tag_q   <= 1'b0;
      out_mid_q   <= 1'b0;
      cred_q      <= CRED_FULL;
    end else begin
      wp_q        <= wp_next;
      odisc_q     <= odisc_next;
      odisc_tag_q <= o_drop ? out_tag_q : odisc_tag_q;
      out_tag_q   <= xfer ? h_sb[SB_TAG] : out_tag_q;
      out_mid_q   <= out_mid_next;
      cred_q      <= cred_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Frames not started at the merge. i_start names the oldest: the parked frame if it has not
  // started, else the frame being walked (a start in the cycle the walk parks a frame is that
  // frame's). The parked frame's page goes to the return register once it has started, after
  // a walk return of the same cycle.
  // ------------------------------------------------------------------------------------------
  wire st_p = i_start && pv_q && !pst_q;
  wire st_w = i_start && !(pv_q && !pst_q);

  assign w_st_eff = wst_q || st_w;
  assign p_to_rt  = pv_q && pst_q && !rt_busy && !(pg_cross || fin_ret);

  // Return (i_ret): no reads and no words from the pulse on; a grant decided before busy rose
  // arrives within two cycles and is taken, not walked. Then the frame being walked, then the
  // parked frame, newest first, each to the front of its queue; then one requeue pulse per
  // frame; the return ends once the read pipeline and the prefetch FIFO are empty.
  wire ret_settled = rtn_q && (rtn_age_q != 2'd0) && !grant && !wt_q;
  wire cand_w = act_q && !wst_q;
  wire cand_p = pv_q && !pst_q;
  wire pop_now = ret_settled && !cand_w && !cand_p && (rpop_q != 2'd0);
  wire ret_end = ret_settled && (rtn_age_q == 2'd3) && !cand_w && !cand_p &&
      (rpop_q == 2'd0) && !s1_v_q && !s2_v_q && !s3_v_q && pf_empty;

  assign ret_on   = i_ret || rtn_q;
  assign ret_next = ret_on && !ret_end;
  assign rq_w     = cand_w;
  assign rq_valid = ret_settled && (cand_w || cand_p);
  assign rq_q     = cand_w ? d_class_q : p_class_q;
  assign rq_first = cand_w ? d_first_q : p_first_q;

  reg [DESC_W-1:0] rq_desc_w;

  always @* begin
    rq_desc_w                            = {DESC_W{1'b0}};
    rq_desc_w[VG_TXQ_D_LEN_LSB+:14]      = cand_w ? d_len_q : p_len_q;
    rq_desc_w[VG_TXQ_D_NL_LSB+:NL_W]     = cand_w ? d_nl_q : p_nl_q;
    rq_desc_w[VG_TXQ_D_TSCMD_LSB+:2]     = cand_w ? d_tscmd_q : p_tscmd_q;
    rq_desc_w[VG_TXQ_D_TSID_LSB+:8]      = cand_w ? d_tsid_q : p_tsid_q;
    rq_desc_w[VG_TXQ_D_Q_LSB+:3]         = rq_q;
    rq_desc_w[VG_TXQ_D_OPEN_BIT]         = cand_w && d_open_q;
    rq_desc_w[VG_TXQ_D_ERR_BIT]          = cand_w ? d_err_q : p_err_q;
  end

  assign rq_desc = rq_desc_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_q     <= 1'b0;
      pv_q      <= 1'b0;
      pst_q     <= 1'b0;
      rtn_q     <= 1'b0;
      rtn_age_q <= 2'd0;
      rpop_q    <= 2'd0;
      requeue   <= 1'b0;
    end else begin
      if (take) begin
        wst_q <= 1'b0;
      end else if (st_w) begin
        wst_q <= 1'b1;
      end
      if (fin_park) begin
        pv_q  <= 1'b1;
        pst_q <= st_w;
      end else if (p_to_rt || (rq_ack && !rq_w)) begin
        pv_q <= 1'b0;
      end else if (st_p) begin
        pst_q <= 1'b1;
      end
      rtn_q     <= ret_next;
      rtn_age_q <= !rtn_q ? 2'd0 : ((rtn_age_q == 2'd3) ? rtn_age_q : rtn_age_q + 2'd1);
      rpop_q    <= rpop_q + {1'b0, rq_ack} - {1'b0, pop_now};
      requeue   <= pop_now;
    end
  end

  // Parked frame's fields (datapath): the walk registers when its walk ends.
  always @(posedge clk) begin
    if (fin_park) begin
      p_first_q <= c_first;
      p_len_q   <= c_len;
      p_nl_q    <= c_nl;
      p_err_q   <= c_err;
      p_tscmd_q <= c_tscmd;
      p_tsid_q  <= c_tsid;
      p_class_q <= c_class;
    end
  end

  assign idle     = !busy_q && !rt_v_q && (cred_q == CRED_FULL) && pf_empty && !s1_v_q &&
      !s2_v_q && !s3_v_q && !odisc_q && !pv_q && !rtn_q && !requeue;
  assign o_valid  = hd_v && !h_disc && (pf_level >= {{(CW - 2) {1'b0}}, h_sb[SB_HOLD_LSB+:2]});
  assign buf_strm = out_mid_q;
  assign o_data   = h_line[wp_q*64+:64];
  assign o_sof    = h_sb[SB_SOF] && (wp_q == {WPLW{1'b0}});
  assign o_eof    = h_sb[SB_EOF] && last_w;
  assign o_nbytes = o_eof ? h_sb[SB_NB_LSB+:4] : 4'd8;
  assign o_err    = h_sb[SB_ERR] && last_w;
  assign o_class  = h_sb[SB_CLASS_LSB+:3];
  assign o_tscmd  = h_sb[SB_TSCMD_LSB+:2];
  assign o_tsid   = h_sb[SB_TSID_LSB+:8];
  assign o_len    = h_sb[SB_LEN_LSB+:14];

endmodule
