// Bound checker of the TX queue's free list (vg_txq_flist; the TX queue page, "Free list" and
// "Buffer organisation"): free-page accounting. The checker keeps its own record of the pages
// held outside the free list (taken as the spare and not yet returned) and its own copy of the
// writer's page links (NEXT[from] = to of every link command), from which it walks each chain
// return. Checks (twins of the proofs of dv/formal/vg_txq_flist_fv.sv, same names):
// - a_spare_unheld: the spare page offered is never a page that is held (given out twice);
// - a_free_count: free_count equals NP less the pages held in the cycle before (free pages +
//   pages held by frames + pages in a return = NP: none lost, none made twice);
// - a_refill: the spare is invalid only in the cycle after a take, when no page was free in
//   the cycle before, or right after reset.
// Checks on the environment (the writer and the read contexts in the design; assumptions of
// the proof):
// - e_take_valid: the spare is taken only while valid;
// - e_return_held: a page returned by a read context is held, and not the page of the other
//   context's acknowledged return of the same cycle;
// - e_chain_held: a chain return walks, through the recorded links, n held pages from first
//   and ends at last.
// Counts (+TXQ_SVA_STATS): takes, single returns, chain returns, cycles with every page held.
// Bound by dv/sva/txq_bind.sv.
module vg_txq_flist_sva #(
  parameter int NP = 256,
  parameter int PW = 8
) (
  input logic          clk,
  input logic          rst_n,
  input logic          spare_valid,
  input logic [PW-1:0] spare_page,
  input logic          spare_take,
  input logic          link_req,
  input logic [PW-1:0] link_from,
  input logic [PW-1:0] link_to,
  input logic          chain_req,
  input logic [PW-1:0] chain_first,
  input logic [PW-1:0] chain_last,
  input logic [  PW:0] chain_n,
  input logic          chain_ack,
  input logic          exp_free_req,
  input logic [PW-1:0] exp_free_page,
  input logic          exp_free_ack,
  input logic          pre_free_req,
  input logic [PW-1:0] pre_free_page,
  input logic          pre_free_ack,
  input logic [  PW:0] free_count
);

  logic [  NP-1:0] held;
  logic [  PW-1:0] links      [NP];
  int              held_n;
  int              held_n_q;
  logic            rst_seen_q;
  logic            take_q;
  logic            none_free_q;
  logic            chain_bad;  // the chain return of this cycle failed its walk
  logic [  NP-1:0] chain_pages;

  always_comb begin
    held_n = 0;
    for (int p = 0; p < NP; p++) held_n += int'(held[p]);
  end

  // Pages of the chain return presented in this cycle, walked through the recorded links.
  always_comb begin
    logic [PW-1:0] c;
    chain_pages = '0;
    chain_bad   = 1'b0;
    c           = chain_first;
    if (chain_req && chain_ack) begin
      for (int i = 0; i < int'(chain_n); i++) begin
        if (!held[c] || chain_pages[c]) chain_bad = 1'b1;
        chain_pages[c] = 1'b1;
        if (i == int'(chain_n) - 1) begin
          if (c != chain_last) chain_bad = 1'b1;
        end else begin
          c = links[c];
        end
      end
    end
  end

  wire exp_ret = exp_free_req && exp_free_ack;
  wire pre_ret = pre_free_req && pre_free_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= '0;
      held_n_q    <= 0;
      rst_seen_q  <= 1'b0;
      take_q      <= 1'b0;
      none_free_q <= 1'b0;
    end else begin
      logic [NP-1:0] h;
      h = held;
      if (spare_take && spare_valid) h[spare_page] = 1'b1;
      if (exp_ret) h[exp_free_page] = 1'b0;
      if (pre_ret) h[pre_free_page] = 1'b0;
      if (chain_req && chain_ack) h = h & ~chain_pages;
      held        <= h;
      held_n_q    <= held_n;
      rst_seen_q  <= 1'b1;
      take_q      <= spare_take && spare_valid;
      none_free_q <= (held_n == NP);
    end
  end

  always_ff @(posedge clk) begin
    if (link_req) links[link_from] <= link_to;
  end

  a_spare_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> !held[spare_page])
  else $error("vg_txq_flist_sva: spare page %0d offered while it is held", spare_page);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_seen_q |->
                   int'(free_count) == NP - held_n_q)
  else
    $error("vg_txq_flist_sva: free_count %0d, expected %0d (pages held %0d)", free_count,
           NP - held_n_q, held_n_q);

  a_refill :
  assert property (@(posedge clk) disable iff (!rst_n) rst_seen_q |->
                   spare_valid || take_q || none_free_q)
  else $error("vg_txq_flist_sva: no spare page offered with %0d pages free", NP - held_n_q);

  e_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) spare_take |-> spare_valid)
  else $error("vg_txq_flist_sva: spare taken while not valid");

  e_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!exp_ret || held[exp_free_page]) && (!pre_ret || held[pre_free_page]) &&
                   !(exp_ret && pre_ret && exp_free_page == pre_free_page))
  else
    $error("vg_txq_flist_sva: page returned that is not held (exp %0d page %0d, pre %0d page %0d)",
           exp_ret, exp_free_page, pre_ret, pre_free_page);

  e_chain_held :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_bad)
  else
    $error("vg_txq_flist_sva: chain return %0d .. %0d of %0d pages does not walk held pages",
           chain_first, chain_last, chain_n);

  // ---- event counts (simulation statistics: initial values, no reset) ----
  /* verilator lint_off PROCASSINIT */
  longint n_take = 0;
  longint n_single = 0;
  longint n_chain = 0;
  longint n_all_held = 0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk) begin
    if (rst_n) begin
      if (spare_take && spare_valid) n_take++;
      if (exp_ret) n_single++;
      if (pre_ret) n_single++;
      if (chain_req && chain_ack) n_chain++;
      if (held_n == NP) n_all_held++;
    end
  end

  final begin
    if ($test$plusargs("TXQ_SVA_STATS"))
      $display("INFO  vg_txq_flist_sva %m: %0d takes, %0d single returns, %0d chain %s, %0d %s",
               n_take, n_single, n_chain, "returns", n_all_held, "cycles with every page held");
  end

endmodule
