// Binds the command FIFO checker to every RX write context (vg_rxcls_wctx), at its command
// FIFO and its command handshake. Compile with dv/sva/vg_sva_meas_pkg.sv.
bind vg_rxcls_wctx vg_rxcls_cmd_sva #(
  .PMAC     (PMAC),
  .CMD_DEPTH(CMD_DEPTH),
  .LW       ($clog2(CMD_DEPTH + 1))
) u_vg_rxcls_cmd_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .push     (u_cmd_fifo.wr_en),
  .full     (u_cmd_fifo.full),
  .level    (u_cmd_fifo.level),
  .cmd_valid(cmd_valid),
  .cmd_pop  (cmd_pop)
);
