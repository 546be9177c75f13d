// Binds the checkers of the power control cells into every instance of them: vg_pwr_cg_sva
// (dv/sva/vg_pwr_cg_sva.sv) into vg_pwr_cg and vg_pwr_qseq_sva (dv/sva/vg_pwr_qseq_sva.sv) into
// vg_pwr_qseq, on the cells' own ports. Compiled in the power control unit benches
// (dv/tests/pwrunit).
bind vg_pwr_cg vg_pwr_cg_sva #(
  .HOLD_W(HOLD_W)
) u_pwr_cg_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .cg_en    (cg_en),
  .hold     (hold),
  .skip_hold(skip_hold),
  .test_en  (test_en),
  .idle     (idle),
  .wake     (wake),
  .follow   (follow),
  .en_q     (en_q),
  .run      (run)
);
bind vg_pwr_qseq vg_pwr_qseq_sva u_pwr_qseq_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .q_req          (q_req),
  .gates_closed   (gates_closed),
  .ingress_stopped(ingress_stopped),
  .egress_stopped (egress_stopped),
  .rx_sof_wake    (rx_sof_wake),
  .wake_wr        (wake_wr),
  .host_new_frame (host_new_frame),
  .fc_active      (fc_active),
  .max_len        (max_len),
  .speed_25g      (speed_25g),
  .stop_q         (stop_q),
  .accept_q       (accept_q),
  .deny_q         (deny_q),
  .wake_q         (wake_q),
  .state          (state),
  .reason_q       (reason_q),
  .bound_q        (bound_q),
  .time_q         (time_q),
  .ev_accept_q    (ev_accept_q),
  .ev_deny_q      (ev_deny_q),
  .ev_wake_q      (ev_wake_q)
);
