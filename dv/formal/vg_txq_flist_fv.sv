// Formal harness of the free-page accounting of the TX queue's free list (SymbiYosys,
// vg_txq_flist.sby), written from the TX queue page ("Free list", "Buffer organisation") and
// the module's handshakes (*_req held until *_ack; link_req a one-cycle command).
// The harness is the free list's whole environment, built so that it is legal by construction:
// - the writer takes the spare page (spare_take, only while spare_valid) for the frame it
//   writes; a page that continues a frame is linked to the frame's previous page in the cycle
//   after the take (link_req, NEXT[previous] = new), as the page says;
// - a frame being written either ends (its pages go to the read contexts, which return them one
//   at a time, in any order, by the express or the preemptable return port), or is dropped (its
//   pages return as one chain first .. last of n pages, held until acknowledged; no take while
//   a chain return waits);
// - a read context returns only a page that it holds and that the other context is not
//   returning (assumed on the free choice of the page).
// Every choice (take, end, drop, return start, returned page) is a free input in every cycle.
// The harness counts the pages the environment holds (held by frames being written, by the
// read contexts, or waiting in a return), as a mask and a count. Proved, with reset in the
// first cycle (it may come back at any cycle):
// a_spare_unheld: the spare page offered is never a page that the environment holds (no page
//   is given out twice);
// a_free_count: free_count (registered) equals the total NP less the pages held one cycle
//   before: free pages + pages held by frames + pages in flight in a return = NP, so no page is
//   lost or made twice;
// a_refill: the spare is invalid only in the cycle after a take, or when no page was free in
//   the cycle before (or right after reset): a free page is always offered.
// Each is an immediate assertion of one expression in a clocked block, on values registered
// here; the concurrent twins are in dv/sva/vg_txq_flist_sva.sv (same names), bound by
// dv/sva/txq_bind.sv.
// Lint waivers: harness registers start from declared initial values, which the formal tools
// take as the initial state (PROCASSINIT); rst_n is the design's asynchronous reset and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_txq_flist_fv #(
  parameter int PW     = 3,
  parameter int LEMMAS = 1
) (
  input logic          clk,
  input logic          rst_n,
  // environment choices
  input logic          take_i,       // the writer takes the spare (when valid)
  input logic          end_i,        // the frame being written ends (pages to the readers)
  input logic          drop_i,       // the frame being written is dropped (chain return)
  input logic          exp_start_i,  // the express context starts a return of exp_pg_i
  input logic [PW-1:0] exp_pg_i,
  input logic          pre_start_i,  // the preemptable context starts a return of pre_pg_i
  input logic [PW-1:0] pre_pg_i,
  input logic          exp_re,
  input logic [PW-1:0] exp_raddr,
  input logic          pre_re,
  input logic [PW-1:0] pre_raddr
);

  localparam int NP = 1 << PW;

  logic          spare_valid;
  logic [PW-1:0] spare_page;
  logic          spare_take;
  logic          link_req;
  logic [PW-1:0] link_from;
  logic [PW-1:0] link_to;
  logic          chain_req;
  logic [PW-1:0] chain_first;
  logic [PW-1:0] chain_last;
  logic [  PW:0] chain_n;
  logic          chain_ack;
  logic          exp_free_req;
  logic [PW-1:0] exp_free_page;
  logic          exp_free_ack;
  logic          pre_free_req;
  logic [PW-1:0] pre_free_page;
  logic          pre_free_ack;
  logic [PW-1:0] exp_rdata;
  logic [PW-1:0] pre_rdata;
  logic [  PW:0] free_count;
  logic          idle;

  vg_txq_flist #(
    .NP(NP),
    .PW(PW)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .exp_next_re   (exp_re),
    .exp_next_raddr(exp_raddr),
    .exp_next_rdata(exp_rdata),
    .pre_next_re   (pre_re),
    .pre_next_raddr(pre_raddr),
    .pre_next_rdata(pre_rdata),
    .free_count    (free_count),
    .idle          (idle)
  );

  // ---- environment state ----
  // The frame being written: its pages (mask, count, first and last), a link due this cycle,
  // a chain return waiting for its acknowledge.
  logic [NP-1:0] ch_mask;
  logic [  PW:0] ch_n;
  logic [PW-1:0] ch_first;
  logic [PW-1:0] ch_last;
  logic          lk_q;
  logic [PW-1:0] lk_from_q;
  logic [PW-1:0] lk_to_q;
  logic          cr_q;
  // Pages held by the read contexts (ended frames), and the single returns waiting.
  logic [NP-1:0] rd_mask;
  logic          er_q;
  logic [PW-1:0] er_pg_q;
  logic          pr_q;
  logic [PW-1:0] pr_pg_q;

  assign spare_take    = take_i && spare_valid && !cr_q;
  assign link_req      = lk_q;
  assign link_from     = lk_from_q;
  assign link_to       = lk_to_q;
  assign chain_req     = cr_q;
  assign chain_first   = ch_first;
  assign chain_last    = ch_last;
  assign chain_n       = ch_n;
  assign exp_free_req  = er_q;
  assign exp_free_page = er_pg_q;
  assign pre_free_req  = pr_q;
  assign pre_free_page = pr_pg_q;

  // A frame action (end or drop) only between takes: no link due, no chain return waiting,
  // no take in the cycle.
  wire          quiet = !lk_q && !cr_q && !spare_take && ch_n != '0;
  wire          do_end = quiet && end_i;
  wire          do_drop = quiet && !end_i && drop_i;
  wire          er_go = !er_q && exp_start_i;
  wire          pr_go = !pr_q && pre_start_i;
  wire [NP-1:0] take_bit = spare_take ? (NP'(1) << spare_page) : '0;

  // A return starts only for a page the context holds and the other context is not returning.
  always @* begin
    if (er_go) assume (rd_mask[exp_pg_i] && !(pr_q && pr_pg_q == exp_pg_i));
    if (pr_go) assume (rd_mask[pre_pg_i] && !(er_q && er_pg_q == pre_pg_i));
    if (er_go && pr_go) assume (exp_pg_i != pre_pg_i);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_mask   <= '0;
      ch_n      <= '0;
      ch_first  <= '0;
      ch_last   <= '0;
      lk_q      <= 1'b0;
      lk_from_q <= '0;
      lk_to_q   <= '0;
      cr_q      <= 1'b0;
      rd_mask   <= '0;
      er_q      <= 1'b0;
      er_pg_q   <= '0;
      pr_q      <= 1'b0;
      pr_pg_q   <= '0;
    end else begin
      // writer: a take starts a frame or continues the current one (linked next cycle)
      lk_q <= spare_take && ch_n != '0;
      if (spare_take) begin
        lk_from_q <= ch_last;
        lk_to_q   <= spare_page;
        ch_last   <= spare_page;
        ch_n      <= ch_n + 1'b1;
        ch_mask   <= ch_mask | take_bit;
        if (ch_n == '0) ch_first <= spare_page;
      end
      if (do_end) begin
        ch_mask <= '0;
        ch_n    <= '0;
      end
      if (do_drop) cr_q <= 1'b1;
      if (cr_q && chain_ack) begin
        cr_q    <= 1'b0;
        ch_mask <= '0;
        ch_n    <= '0;
      end
      // read contexts: a page leaves the context's mask when its return is acknowledged
      if (er_go) begin
        er_q    <= 1'b1;
        er_pg_q <= exp_pg_i;
      end else if (exp_free_ack) begin
        er_q <= 1'b0;
      end
      if (pr_go) begin
        pr_q    <= 1'b1;
        pr_pg_q <= pre_pg_i;
      end else if (pre_free_ack) begin
        pr_q <= 1'b0;
      end
      rd_mask <= (rd_mask | (do_end ? ch_mask : '0)) &
          ~((er_q && exp_free_ack) ? (NP'(1) << er_pg_q) : '0) &
          ~((pr_q && pre_free_ack) ? (NP'(1) << pr_pg_q) : '0);
    end
  end

  // ---- pages held by the environment ----
  wire  [NP-1:0] held_mask = ch_mask | rd_mask;
  wire  [  PW:0] held_n = ch_n + ($bits(ch_n))'($countones(rd_mask));
  wire  [  PW:0] np_w = ($bits(ch_n))'(NP);

  logic          init_q = 1'b1;
  logic          rst_seen_q = 1'b0;
  logic [  PW:0] held_n_q;
  logic          take_q;
  logic          none_free_q;

  always @(posedge clk) begin
    init_q      <= 1'b0;
    rst_seen_q  <= rst_n;
    held_n_q    <= held_n;
    take_q      <= spare_take;
    none_free_q <= (held_n == np_w);
  end

  always @* begin
    if (init_q) assume (!rst_n);
  end

  wire live = rst_n && rst_seen_q;

  always @(posedge clk) begin
    if (!init_q && rst_n) begin
      // a_spare_unheld: the spare offered is not held by the environment
      a_spare_unheld : assert (!spare_valid || !held_mask[spare_page]);
    end
    if (!init_q && live) begin
      // a_free_count: free pages (registered count) + pages held one cycle before = NP
      a_free_count : assert (free_count == np_w - held_n_q);
      // a_refill: a free page is always offered, except in the cycle after a take
      a_refill : assert (spare_valid || take_q || none_free_q);
    end
  end

  // ---- lemmas (LEMMAS = 1), proved in the same induction ----
  // They describe where every page is, from the free list's state and the page-link table:
  // never-used (bump .. NP-1), in the linked list (walked from its head, or from the head
  // being loaded, for lcnt pages), the spare, or held by the environment; together every page
  // exactly once. The frame being written is a chain linked through the table (the link due
  // this cycle included) from its first page to its last. They make the properties above
  // inductive and have no concurrent twin (statements about internal state and the
  // harness's environment).
  wire  [     PW:0] bump = u_dut.bump_q;
  wire  [   PW-1:0] head = u_dut.head_q;
  wire  [   PW-1:0] tail = u_dut.tail_q;
  wire  [     PW:0] lcnt = u_dut.lcnt_q;
  wire              load = u_dut.load_q;
  wire              sp_v = u_dut.spare_v_q;
  wire  [   PW-1:0] sp = u_dut.spare_q;
  wire  [   PW-1:0] rdq = u_dut.u_next_list.g_flops.rdata_q;
  logic [NP*PW-1:0] nxt_tbl;
  always @* begin
    for (int k = 0; k < NP; k++) nxt_tbl[PW*k+:PW] = u_dut.u_next_list.g_flops.mem_q[k];
  end

  // walk: the mask of the n pages from p through the table (with the link due this cycle when
  // lk), and the last of them.
  function automatic logic [NP+PW-1:0] walk(input logic [NP*PW-1:0] t, input logic [PW-1:0] p,
                                            input logic [PW:0] n, input logic lk,
                                            input logic [PW-1:0] lf, input logic [PW-1:0] lt);
    logic [NP-1:0] m;
    logic [PW-1:0] c;
    logic [PW-1:0] last;
    m    = '0;
    c    = p;
    last = p;
    for (int i = 0; i < NP; i++) begin
      if (i < int'(n)) begin
        m    = m | (NP'(1) << c);
        last = c;
        c    = (lk && c == lf) ? lt : t[PW*c+:PW];
      end
    end
    return {m, last};
  endfunction

  wire  [NP+PW-1:0] lw = walk(nxt_tbl, load ? rdq : head, lcnt, 1'b0, '0, '0);
  wire  [NP+PW-1:0] cw = walk(nxt_tbl, ch_first, ch_n, lk_q, lk_from_q, lk_to_q);
  wire  [   NP-1:0] list_mask = lw[NP+PW-1:PW];
  wire  [   PW-1:0] list_last = lw[PW-1:0];
  wire  [   NP-1:0] chain_mask = cw[NP+PW-1:PW];
  wire  [   PW-1:0] chain_end = cw[PW-1:0];
  logic [   NP-1:0] bump_mask;
  always @* begin
    for (int k = 0; k < NP; k++) bump_mask[k] = (PW + 1)'(k) >= bump;
  end
  wire [NP-1:0] spare_mask = sp_v ? (NP'(1) << sp) : '0;
  wire [PW+2:0] all_n = (PW + 3)'(np_w - bump) + (PW + 3)'(lcnt) + (PW + 3)'(sp_v) +
      (PW + 3)'(held_n);

  always @(posedge clk) begin
    if (LEMMAS != 0 && !init_q && rst_n) begin
      // l_part: every page is never-used, listed, the spare or held, and the counts add to NP
      l_part :
      assert (bump <= np_w && all_n == (PW + 3)'(NP) &&
              (bump_mask | list_mask | spare_mask | held_mask) == '1);
      // l_list: the list's tail is its last page; a pending head load has a list behind it
      l_list : assert ((lcnt == '0 || tail == list_last) && (!load || lcnt != '0));
      // l_chain: the frame being written is linked from its first page to its last
      l_chain :
      assert (ch_n == ($bits(
          ch_n
      ))'($countones(
          ch_mask
      )) && (ch_n == '0 || (chain_mask == ch_mask && chain_end == ch_last)));
      // l_env: the harness's own state (links and returns refer to held pages)
      l_env :
      assert ((!lk_q || (ch_n >= 2 && lk_to_q == ch_last && ch_mask[lk_from_q])) &&
              (!cr_q || ch_n != '0) && (!er_q || rd_mask[er_pg_q]) &&
              (!pr_q || rd_mask[pr_pg_q]) && !(er_q && pr_q && er_pg_q == pr_pg_q));
    end
  end

endmodule
