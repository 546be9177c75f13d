// Bound checker of one gated clock of vg_tsn_mac (power page, "Clock gating"; interfaces page,
// "Power and control"). Bound once per gate in vg_tsn_mac (dv/sva/pwr_bind.sv); clk is the free
// clock the gate takes (clk_core, or clk_host for TXQ_HOST and RXCLS_HOST).
// - run (pwr_run_<u>, the gate enable as applied) is 1 in a cycle exactly when the gated clock
//   has a rising edge at the end of that cycle (from 8 cycles after reset, and not in the two
//   cycles after dft_cg_test_en changes);
// - dft_cg_test_en held high forces the gate open: an edge on every clock edge, run high;
// - the idle flag is registered on the gated clock: it does not change across an edge the
//   unit does not see, except by the unit's asynchronous datapath reset (dp_rst_n), which may
//   change it while the gate is closed: the check skips the falling edges at which dp_rst_n
//   is low or was low at the falling edge before (pwr_rev_mm_rst_25g resets the datapath with
//   every gate enabled).
// The edge check works at the falling edge of clk: gclk_rose records a rising edge of the
// gated clock in the high phase, run_q the run level of the cycle that ended at that edge.
module vg_pwr_gate_sva #(
    parameter string GATE = "gate"
) (
    // free clock of the gate's domain and that domain's reset
    input logic clk,
    input logic rst_n,
    // gate
    input logic gclk,
    input logic run,
    input logic idle,
    input logic test_en,
    // the unit's datapath reset (asynchronous, in the same domain)
    input logic dp_rst_n
);
  localparam int START_CYCLES = 8;  // the unit resets are released a few cycles after rst_n
  logic       gclk_rose = 1'b0;
  logic       run_q = 1'b0;
  logic [3:0] since_rst = '0;
  logic [1:0] te_q = '0;
  wire        run_known = (since_rst == 4'(START_CYCLES));
  // dft_cg_test_en reaches the gate at once and pwr_run through its register: the edge check
  // skips the two cycles after a change of dft_cg_test_en.
  wire        te_stable = (te_q[0] == test_en) && (te_q[1] == test_en);

  always @(posedge gclk) gclk_rose = 1'b1;

  always @(negedge clk) gclk_rose <= 1'b0;

  logic idle_neg_q = 1'b0;
  always @(negedge clk) idle_neg_q <= idle;
  logic dp_neg_q = 1'b0;
  always @(negedge clk) dp_neg_q <= dp_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      since_rst <= '0;
      te_q      <= '0;
    end else begin
      run_q <= run;
      te_q  <= {te_q[0], test_en};
      if (!run_known) since_rst <= since_rst + 4'd1;
    end
  end

  a_run_edge :
  assert property (@(negedge clk) disable iff (!rst_n || !run_known || !te_stable)
      gclk_rose == run_q)
  else
    $error(
        "vg_pwr_gate_sva (%s): pwr_run %0d in the last cycle but the gated clock %s an edge",
        GATE,
        run_q,
        gclk_rose ? "had" : "had no"
    );

  a_dft_edge :
  assert property (@(negedge clk) disable iff (!rst_n || !run_known)
      test_en && $past(test_en) |-> gclk_rose)
  else $error("vg_pwr_gate_sva (%s): gated clock stopped while dft_cg_test_en is high", GATE);

  a_dft_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_en && $past(test_en) && $past(test_en, 2) |-> run)
  else $error("vg_pwr_gate_sva (%s): pwr_run low while dft_cg_test_en is high", GATE);

  // Checked at the falling edge, where neither clock changes the flag: with no gated edge in
  // the high phase just ended, the flag equals its value at the previous falling edge.
  a_idle_held :
  assert property (@(negedge clk) disable iff (!rst_n || !run_known || !dp_rst_n || !dp_neg_q)
      !gclk_rose |-> idle == idle_neg_q)
  else $error("vg_pwr_gate_sva (%s): idle flag changed without an edge of the gated clock", GATE);
endmodule
