// Binds the TX queue checkers to every instance of their modules: the free-list checker
// (dv/sva/vg_txq_flist_sva.sv) to vg_txq_flist, on its ports. Compile with
// dv/sva/vg_txq_flist_sva.sv and the RTL (rtl/vg_tsn_mac.f).
bind vg_txq_flist vg_txq_flist_sva #(
  .NP(NP),
  .PW(PW)
) u_vg_txq_flist_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .spare_valid  (spare_valid),
  .spare_page   (spare_page),
  .spare_take   (spare_take),
  .link_req     (link_req),
  .link_from    (link_from),
  .link_to      (link_to),
  .chain_req    (chain_req),
  .chain_first  (chain_first),
  .chain_last   (chain_last),
  .chain_n      (chain_n),
  .chain_ack    (chain_ack),
  .exp_free_req (exp_free_req),
  .exp_free_page(exp_free_page),
  .exp_free_ack (exp_free_ack),
  .pre_free_req (pre_free_req),
  .pre_free_page(pre_free_page),
  .pre_free_ack (pre_free_ack),
  .free_count   (free_count)
);
