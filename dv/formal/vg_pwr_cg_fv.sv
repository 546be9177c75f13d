// Formal harness for vg_pwr_cg, the enable register of one clock gate (SymbiYosys,
// vg_pwr_cg.sby), written from the power page, "Clock gating". Every input is free, the hold
// setting too: it may change in any cycle. Every assertion is an immediate assertion of one
// expression, clocked, on values registered here where a property looks one cycle back. Each
// one has a concurrent twin in dv/sva/vg_pwr_cg_sva.sv (named after the "a_" label).
// busy is formed here from the page: !PWR_CG_EN outside DRAIN/QUIESCED (skip_hold), !idle, or a
// wake term; follow terms keep the gate open without restarting the hold. Counted here:
// - idle_run: consecutive cycles with busy 0 since the last busy cycle or reset;
// - hold_run: consecutive cycles with busy 0 and skip_hold 0, and hold_min the smallest hold
//   seen in those cycles. A hold written smaller while the gate counts closes it at once, so
//   the gate must close once hold_run and hold_min both reach the hold of this cycle.
// LEMMAS = 1 adds two assertions on the design's hold counter (cnt_q) that make the properties
// inductive for k-induction at the shipped hold width, where PDR does not converge in time.
// Lint waivers: the harness registers start from declared initial values, which the formal
// tools take as the initial state (PROCASSINIT); rst_n is the cell's asynchronous reset and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_pwr_cg_fv #(
  parameter int HOLD_W = 8,
  parameter int LEMMAS = 0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              cg_en,
  input logic [HOLD_W-1:0] hold,
  input logic              skip_hold,
  input logic              test_en,
  input logic              idle,
  input logic              wake,
  input logic              follow
);

  localparam int RW = HOLD_W + 1;  // run counters saturate above every hold value
  localparam logic [RW-1:0] RUN_MAX = '1;

  logic en_q;
  logic run;

  vg_pwr_cg #(
    .HOLD_W(HOLD_W)
  ) u_dut (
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

  wire               busy = (!cg_en && !skip_hold) || !idle || wake;

  // ---- values of the previous cycle ----
  logic              init_q = 1'b1;
  logic              past_valid_q = 1'b0;
  logic              rst_n_q;
  logic              busy_q;
  logic              follow_q;
  logic              skip_q;
  logic [HOLD_W-1:0] hold_q;
  logic              en_q_q;
  logic [    RW-1:0] idle_run_q;  // idle_run of the previous cycle
  logic [    RW-1:0] hold_run_q;
  logic [HOLD_W-1:0] hold_min_q;

  // counters of this cycle (cycles before it)
  logic [    RW-1:0] idle_run;
  logic [    RW-1:0] hold_run;
  logic [HOLD_W-1:0] hold_min;

  always @(posedge clk) begin
    init_q       <= 1'b0;
    past_valid_q <= 1'b1;
    rst_n_q      <= rst_n;
    busy_q       <= busy;
    follow_q     <= follow;
    skip_q       <= skip_hold;
    hold_q       <= hold;
    en_q_q       <= en_q;
    idle_run_q   <= idle_run;
    hold_run_q   <= hold_run;
    hold_min_q   <= hold_min;
  end

  always @(posedge clk) begin
    if (!rst_n || busy) begin
      idle_run <= '0;
    end else if (idle_run != RUN_MAX) begin
      idle_run <= idle_run + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || busy || skip_hold) begin
      hold_run <= '0;
      hold_min <= '1;
    end else begin
      if (hold_run != RUN_MAX) hold_run <= hold_run + 1'b1;
      if (hold < hold_min) hold_min <= hold;
    end
  end

  wire past_ok = past_valid_q && rst_n_q && rst_n;

  // ---- environment ----
  always @* begin
    if (init_q) assume (!rst_n);
  end

  // ---- properties ----
  always @(posedge clk) begin
    // a_reset_value: open in reset and in the first cycle after it
    assert (!past_valid_q || (rst_n && rst_n_q) || en_q);
    // a_run: the gate as applied
    assert (run == (en_q || test_en));
    // a_open_next: busy or follow opens the gate for the next cycle
    assert (!past_ok || !(busy_q || follow_q) || en_q);
    // a_open_cause: a closed gate opens only on busy or follow
    assert (!past_ok || en_q_q || !en_q || busy_q || follow_q);
    // a_close_cause: the gate falls only after busy has been 0 for hold + 1 cycles, or on the
    // first idle cycle with skip_hold, and never while follow is high
    assert (!past_ok || !en_q_q || en_q ||
            (!busy_q && !follow_q && (skip_q || idle_run_q >= RW'(hold_q))));
    // a_close_skip: with skip_hold the gate closes on the first idle cycle
    assert (!past_ok || !skip_q || busy_q || follow_q || !en_q);
    // a_close_hold: without skip_hold the gate closes once busy has been 0 for hold + 1 cycles
    assert (!past_ok || skip_q || busy_q || follow_q || hold_run_q < RW'(hold_q) ||
            hold_min_q < hold_q || !en_q);
  end

  // ---- lemmas on the hold counter (k-induction tasks only; no twin) ----
  wire [RW-1:0] cnt_w = RW'(u_dut.cnt_q);
  wire [RW-1:0] run_floor = (hold_run < RW'(hold_min)) ? hold_run : RW'(hold_min);

  always @(posedge clk) begin
    if (LEMMAS != 0) begin
      // l_cnt_le: the counter never exceeds the idle cycles counted here
      assert (!past_valid_q || !rst_n || cnt_w <= idle_run);
      // l_cnt_ge: the counter is at least min(hold_run, hold_min)
      assert (!past_valid_q || !rst_n || cnt_w >= run_floor);
    end
  end

endmodule
