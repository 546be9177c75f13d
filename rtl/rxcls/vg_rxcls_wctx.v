// vg_rxcls_wctx: one RX write context (express or preemptable): line packing, page take,
// frame admission and drop, command FIFO towards the SRAM arbiter and the page manager.
//
// Function: packs the context's 64-bit words into lines of LINE_W bits. A complete line, or
// the line holding eof, is pushed as one command: LINE (data line), EOF (last data line, then
// header and queue link) or RET (return the frame's page chain). The first line of a frame
// goes to line 1 of a new page (line 0 is the header); a line at line index 0 takes a new page.
// A page take needs pg_ok (spare page valid and class below its limit, computed outside);
// without it the whole frame is tail-dropped and its pages are returned. A frame rejected by
// the address filter takes no page, nor does a MAC control frame (dropped at its first line
// unless cfg_fwd_ctl), nor a frame discarded by psfp at its start (res_psf_drop, dropped at
// its first line); psfp's end discard drops a frame at eof, and a yellow frame's header line
// carries the DEI mark. A runt, or a bad frame without FWD_BAD, is dropped at eof; an eof with
// FRAG_ERR (reassembly discarded by the RX MAC) always, as a discard; on the preemptable context
// (PMAC = 1) a sof that ends an open frame is a discard too (the RX MAC's other marker).
// Latency: a command is pushed in the cycle of the word that completes its line and is at the
// FIFO head in the next cycle. At most one push per cycle.
// Handshakes: words have no back-pressure; cmd_pop pops the FIFO head (first word fall through).
// The FIFO never fills: with one RX MAC word per cycle and one command grant per cycle the two
// contexts hold at most three commands together (unit page, "Command FIFO bound").
module vg_rxcls_wctx #(
  parameter PMAC      = 0,
  parameter LINE_W    = 256,
  parameter LINE_AW   = 11,
  parameter PAW       = 8,
  parameter CMD_DEPTH = 4
) (
  // Clock and datapath reset
  input  wire               clk,
  input  wire               rst_n,
  // Words of this context (delayed stream)
  input  wire               in_valid,
  input  wire [       63:0] in_data,
  input  wire [        3:0] in_nbytes,
  input  wire               in_sof,
  input  wire               in_eof,
  input  wire [       15:0] in_status,
  input  wire [       79:0] in_ts,
  input  wire               in_psf_drop,
  input  wire               in_psf_yellow,
  // Classification results of this context
  input  wire               res_accept,
  input  wire [        1:0] res_match,
  input  wire [        2:0] res_class,
  input  wire               res_vlan,
  input  wire               res_ctl,
  input  wire               res_psf_drop,
  // Configuration
  input  wire               cfg_fwd_bad,
  input  wire               cfg_fwd_ctl,
  // Page take (pg_ok: spare page valid and class below limit)
  output wire [        2:0] take_cls,
  input  wire               pg_ok,
  input  wire [    PAW-1:0] spare_pg,
  output wire               take,
  output wire               take_chain,
  output wire [    PAW-1:0] chain_prev,
  // Command FIFO head
  output wire               cmd_valid,
  output wire [        1:0] cmd_type,
  output wire [LINE_AW-1:0] cmd_addr,
  output wire [ LINE_W-1:0] cmd_data,
  output wire [       96:0] cmd_hdr,
  output wire [       13:0] cmd_len,
  output wire [        2:0] cmd_cls,
  output wire [    PAW-1:0] cmd_first,
  output wire [    PAW-1:0] cmd_last,
  output wire [      PAW:0] cmd_npg,
  input  wire               cmd_pop,
  // Frame events for the counters (one-cycle)
  output wire               ev_filtered,
  output wire               ev_tail_drop,
  output wire               ev_bad,
  output wire               ev_disc,
  output wire               ev_ctl,
  output wire               ev_psf,
  output wire [        2:0] ev_cls,
  output wire [       13:0] ev_len,
  // a frame is open or a command waits (idle flag)
  output wire               busy
);

  `include "vg_sideband.vh"
  `include "vg_rxcls_impl.vh"

  localparam integer CLW = $clog2(CMD_DEPTH + 1);  // command FIFO level width

  localparam integer LPW = LINE_W / 64;
  localparam integer WIL_W = (LPW > 2) ? 2 : 1;
  localparam integer LPW_M1 = LPW - 1;
  localparam [WIL_W-1:0] WIL_LAST = LPW_M1[WIL_W-1:0];
  localparam integer LIP_W = VG_RXC_PAGE_LINES_W;
  localparam integer HDR_LINE = VG_RXC_HDR_LINE;
  localparam [LIP_W-1:0] LIP_FIRST_DATA = HDR_LINE[LIP_W-1:0] + 1'b1;
  localparam integer CMD_FW = 2 + LINE_AW + LINE_W + 97 + 14 + 3 + PAW + PAW + PAW + 1;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (LINE_W != VG_RXC_LINE_W_LARGE && LINE_W != VG_RXC_LINE_W_SMALL) begin : g_check_line_w
      vg_param_error_rxcls_line_w u_param_error ();
    end
    if (LINE_AW != PAW + LIP_W) begin : g_check_line_aw
      vg_param_error_rxcls_line_aw u_param_error ();
    end
    if (PAW < 2 || PAW > 8) begin : g_check_paw
      vg_param_error_rxcls_paw u_param_error ();
    end
    if (PMAC != 0 && PMAC != 1) begin : g_check_pmac
      vg_param_error_rxcls_pmac u_param_error ();
    end
    if (CMD_DEPTH < 3) begin : g_check_cmd_depth
      vg_param_error_rxcls_cmd_depth u_param_error ();
    end
  endgenerate

  // Frame state (control, reset).
  reg               in_frame_q;
  reg               discard_q;
  reg               first_line_q;
  reg  [ LIP_W-1:0] lip_q;
  reg  [ WIL_W-1:0] wil_q;
  reg  [     PAW:0] npg_q;
  reg  [       2:0] cls_q;
  reg  [       1:0] match_q;
  reg               vlan_q;
  reg  [   PAW-1:0] first_pg_q;
  reg  [   PAW-1:0] cur_pg_q;
  reg  [      13:0] octets_q;
  // Line register (datapath).
  reg  [LINE_W-1:0] line_q;

  // Values for the word of this cycle.
  wire              st_new;
  wire              active;
  wire              abort_old;
  wire              discard_w;
  wire              first_line_w;
  wire [ LIP_W-1:0] lip_w;
  wire [ WIL_W-1:0] wil_w;
  wire [     PAW:0] npg_w;
  wire [      13:0] octets_w;
  wire [       2:0] cls_w;
  wire              vlan_w;
  wire [       1:0] match_w;
  wire              line_done;
  wire              take_req;
  wire              bad_w;
  wire              frag_w;
  wire              ctl_w;
  wire              psf_w;
  wire              psfe_w;
  wire              drop_w;
  wire              need_pg;
  wire              tail_w;
  wire [   PAW-1:0] line_pg;
  wire [LINE_W-1:0] line_full;
  wire [      15:0] status_w;
  reg               push;
  reg  [       1:0] push_type;
  reg  [   PAW-1:0] push_first;
  reg  [   PAW-1:0] push_last;
  reg  [     PAW:0] push_npg;
  reg  [       2:0] push_cls;
  wire              fifo_full;
  wire              fifo_empty;
  wire [CMD_FW-1:0] fifo_wdata;
  wire [CMD_FW-1:0] fifo_rdata;
  wire [   CLW-1:0] fifo_level;
  wire              keep_line;
  wire              page_en;
  wire              first_pg_en;
  wire              in_frame_d;
  wire              discard_d;
  wire              first_line_d;
  wire [ WIL_W-1:0] wil_d;
  wire [     PAW:0] npg_d;
  wire [ LIP_W-1:0] lip_d;

  // -----------------------------------------------------------------------------------------
  // Word decode
  // -----------------------------------------------------------------------------------------
  // A sof inside an open frame (no eof seen) ends the open frame as a bad drop.
  assign st_new       = in_valid && in_sof;
  assign active       = in_valid && (in_sof || in_frame_q);
  assign abort_old    = st_new && in_frame_q && !discard_q;
  assign discard_w    = st_new ? !res_accept : discard_q;
  assign first_line_w = st_new || first_line_q;
  assign lip_w        = first_line_w ? LIP_FIRST_DATA : lip_q;
  assign wil_w        = st_new ? {WIL_W{1'b0}} : wil_q;
  assign npg_w        = st_new ? {(PAW + 1) {1'b0}} : npg_q;
  assign octets_w     = (st_new ? 14'd0 : octets_q) + {10'd0, in_nbytes};
  // The class and VLAN flag are taken at the first line (word 1 has reached the context).
  assign cls_w        = first_line_w ? res_class : cls_q;
  assign vlan_w       = first_line_w ? res_vlan : vlan_q;
  assign match_w      = st_new ? res_match : match_q;

  assign line_done    = active && !discard_w && ((wil_w == WIL_LAST) || in_eof);
  // FRAG_ERR is the RX MAC's discard marker: the frame never reaches the host.
  assign frag_w       = in_eof && in_status[VG_RXS_FRAG_ERR];
  assign bad_w        = in_eof && (in_status[VG_RXS_RUNT] || frag_w ||
                                   (|(in_status & VG_RXS_BAD_MASK) && !cfg_fwd_bad));
  // A MAC control frame is dropped at its first line (word 1 has reached the context), and so
  // is a frame that psfp discards at its start; psfp's end discard drops at eof.
  assign ctl_w        = first_line_w && res_ctl && !cfg_fwd_ctl;
  assign psf_w        = first_line_w && res_psf_drop;
  assign psfe_w       = in_eof && in_psf_drop;
  assign drop_w       = bad_w || ctl_w || psf_w || psfe_w;
  assign need_pg      = first_line_w || (lip_w == {LIP_W{1'b0}});
  // A one-word frame that starts while an open frame is ended is dropped with it.
  assign take_req     = line_done && !drop_w && need_pg && !abort_old;
  assign take_cls     = cls_w;
  assign take         = take_req && pg_ok;
  assign take_chain   = take && !first_line_w;
  assign chain_prev   = cur_pg_q;
  assign tail_w       = take_req && !pg_ok;
  assign line_pg      = need_pg ? spare_pg : cur_pg_q;

  // Line with the word of this cycle in its slot.
  genvar s;
  generate
    for (s = 0; s < LPW; s = s + 1) begin : g_slot
      assign line_full[s*64+:64] = (wil_w == s) ? in_data : line_q[s*64+:64];
    end
  endgenerate

  assign status_w = {in_status[15:10], match_w, in_status[7], vlan_w, in_status[5:0]};

  // -----------------------------------------------------------------------------------------
  // Command selection
  // -----------------------------------------------------------------------------------------
  always @* begin
    push       = 1'b0;
    push_type  = VG_RXC_CMD_LINE;
    push_first = first_pg_q;
    push_last  = cur_pg_q;
    push_npg   = npg_w;
    push_cls   = cls_w;
    if (abort_old) begin
      push     = npg_q != {(PAW + 1) {1'b0}};
      push_type = VG_RXC_CMD_RET;
      push_npg = npg_q;
      push_cls = cls_q;
    end else if (line_done && (drop_w || tail_w)) begin
      push      = npg_w != {(PAW + 1) {1'b0}};
      push_type = VG_RXC_CMD_RET;
    end else if (line_done) begin
      push       = 1'b1;
      push_type  = in_eof ? VG_RXC_CMD_EOF : VG_RXC_CMD_LINE;
      push_first = first_line_w ? spare_pg : first_pg_q;
    end
  end

  assign fifo_wdata = {
    push_type,
    line_pg,
    lip_w,
    line_full,
    in_psf_yellow && vlan_w,
    in_ts,
    status_w,
    octets_w,
    push_cls,
    push_first,
    push_last,
    push_npg
  };

  vg_sync_fifo #(
    .W            (CMD_FW),
    .DEPTH        (CMD_DEPTH),
    .POP_WHEN_FULL(0)
  ) u_cmd_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (push),
    .wr_data(fifo_wdata),
    .full   (fifo_full),
    .rd_en  (cmd_pop),
    .rd_data(fifo_rdata),
    .empty  (fifo_empty),
    .level  (fifo_level)
  );

  assign cmd_valid = !fifo_empty;
  assign busy      = in_frame_q || !fifo_empty;
  assign {cmd_type, cmd_addr, cmd_data, cmd_hdr, cmd_len, cmd_cls, cmd_first, cmd_last,
          cmd_npg} = fifo_rdata;

  // Full and level are observed only by the checkers: the bound of the unit page ("Command
  // FIFO bound") keeps the FIFO from filling, so no push waits for room.
  wire unused_fifo;
  assign unused_fifo = fifo_full ^ (^fifo_level);

  // -----------------------------------------------------------------------------------------
  // Events
  // -----------------------------------------------------------------------------------------
  assign ev_filtered  = st_new && !res_accept;
  // Each dropped frame counts once: filtered, psfp start, MAC control, tail drop, discard,
  // bad, psfp end (no eof with discard or bad has a psfp end discard: psfp decides only frames
  // with a good status).
  assign ev_tail_drop = line_done && !drop_w && tail_w && !abort_old;
  assign ev_psf       = line_done && !abort_old && (psf_w || (psfe_w && !ctl_w && !bad_w));
  assign ev_ctl       = line_done && ctl_w && !psf_w && !abort_old;
  assign ev_disc      = (abort_old && (PMAC == 1)) ||
                        (line_done && bad_w && frag_w && !ctl_w && !psf_w && !abort_old);
  assign ev_bad       = (abort_old && (PMAC == 0)) ||
                        (line_done && bad_w && !frag_w && !ctl_w && !psf_w && !abort_old);
  assign ev_cls       = abort_old ? cls_q : cls_w;
  assign ev_len       = abort_old ? octets_q : octets_w;

  // -----------------------------------------------------------------------------------------
  // Next state of the frame registers
  // -----------------------------------------------------------------------------------------
  // A line that is kept: written, its page taken if it starts one.
  assign keep_line    = line_done && !drop_w && !tail_w && !abort_old;
  assign page_en      = keep_line && need_pg;
  assign first_pg_en  = page_en && first_line_w;
  assign in_frame_d   = !in_eof;
  assign discard_d    = (line_done && !keep_line) ? 1'b1 : discard_w;
  assign first_line_d = keep_line ? 1'b0 : first_line_w;
  assign wil_d        = line_done ? {WIL_W{1'b0}} : wil_w + 1'b1;
  assign npg_d        = page_en ? npg_w + 1'b1 : npg_w;
  assign lip_d        = lip_w + 1'b1;

  // -----------------------------------------------------------------------------------------
  // State registers
  // -----------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      discard_q    <= 1'b0;
      first_line_q <= 1'b0;
      wil_q        <= {WIL_W{1'b0}};
      npg_q        <= {(PAW + 1) {1'b0}};
      match_q      <= 2'd0;
      octets_q     <= 14'd0;
    end else if (active) begin
      in_frame_q   <= in_frame_d;
      discard_q    <= discard_d;
      first_line_q <= first_line_d;
      wil_q        <= wil_d;
      npg_q        <= npg_d;
      match_q      <= match_w;
      octets_q     <= octets_w;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_q  <= 3'd0;
      vlan_q <= 1'b0;
      lip_q  <= {LIP_W{1'b0}};
    end else if (keep_line) begin
      cls_q  <= cls_w;
      vlan_q <= vlan_w;
      lip_q  <= lip_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_pg_q <= {PAW{1'b0}};
    end else if (page_en) begin
      cur_pg_q <= spare_pg;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pg_q <= {PAW{1'b0}};
    end else if (first_pg_en) begin
      first_pg_q <= spare_pg;
    end
  end

  // Line register (datapath).
  always @(posedge clk) begin
    if (active) begin
      line_q <= line_full;
    end
  end

endmodule
