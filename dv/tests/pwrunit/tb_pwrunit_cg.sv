// Unit bench of vg_pwr_cg, the enable register of one clock gate (power page, "Clock gating"),
// at the shipped hold width (8 bits). Random stimulus in episodes, each with its own hold,
// burst and gap lengths, follow rate, skip_hold level, test_en level and hold changes; reset
// comes back in some episodes. The checks are the concurrent properties of the bound checker
// vg_pwr_cg_sva (dv/sva/pwr_ctl_bind.sv), the twins of the formal proof: a firing one stops the
// run with $error. The bench counts, from the cell's ports, the cases those properties speak of
// (closes after the hold, closes on the first idle cycle with skip_hold, close at once after a
// hold written smaller, opens by busy and by follow alone, test_en, reset while open or closed)
// and fails if one was never reached, so a run whose stimulus missed a property does not pass.
// Inputs change on the falling edge; the counts are taken at the rising edge.
// Prints TEST PASSED or TEST FAILED: <reason>.
// Lint waivers for this bench: monitors count with blocking assignments at clock edges
// (BLKSEQ); reset drives the asynchronous reset of the cell and is sampled here (SYNCASYNCNET).
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module tb_pwrunit_cg;
  timeunit 1ps; timeprecision 1fs;

  localparam int HOLD_W = 8;
  localparam real HALF_PS = 1280.0;  // 390.625 MHz
  localparam int EPISODES = 400;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MIN_CASES = 5;  // each counted case must occur at least this often

  logic              clk;
  logic              rst_n;
  logic              cg_en;
  logic [HOLD_W-1:0] hold;
  logic              skip_hold;
  logic              test_en;
  logic              idle;
  logic              wake;
  logic              follow;
  logic              en_q;
  logic              run;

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

  initial begin
    clk = 1'b0;
    forever #(HALF_PS) clk = ~clk;
  end

  // ---- cases counted at the rising edge, from the ports ----
  int                  n_close_hold;  // fell without skip_hold
  int                  n_close_skip;  // fell with skip_hold
  int                  n_close_shrunk;  // fell right after the hold was written smaller
  int                  n_open_busy;
  int                  n_open_follow;  // rose with follow and no busy
  int                  n_test_en_closed;  // test_en high with en_q low
  int                  n_reset_closed;  // reset while en_q low
  int                  n_hold_zero_close;
  longint              cycles;
  logic                en_prev;
  logic                skip_prev;
  logic                busy_prev;
  logic                follow_prev;
  logic                rst_prev;
  logic   [HOLD_W-1:0] hold_prev;
  logic   [HOLD_W-1:0] hold_prev2;

  wire                 busy = (!cg_en && !skip_hold) || !idle || wake;

  always @(posedge clk) begin
    cycles++;
    if (rst_n && rst_prev) begin
      if (en_prev && !en_q && !skip_prev) n_close_hold++;
      if (en_prev && !en_q && skip_prev) n_close_skip++;
      if (en_prev && !en_q && !skip_prev && hold_prev < hold_prev2) n_close_shrunk++;
      if (en_prev && !en_q && !skip_prev && hold_prev == '0) n_hold_zero_close++;
      if (!en_prev && en_q && busy_prev) n_open_busy++;
      if (!en_prev && en_q && !busy_prev && follow_prev) n_open_follow++;
      if (test_en && !en_q) n_test_en_closed++;
    end
    if (!rst_n && rst_prev && !en_prev) n_reset_closed++;
    en_prev     = en_q;
    skip_prev   = skip_hold;
    busy_prev   = busy;
    follow_prev = follow;
    rst_prev    = rst_n;
    hold_prev2  = hold_prev;
    hold_prev   = hold;
  end

  // ---- stimulus ----
  int ep_hold_max;
  int ep_follow_pct;
  int ep_skip_pct;  // chance in percent per cycle that skip_hold toggles
  int ep_hold_change_pm;  // per mille per cycle

  task automatic drive_cycle(bit busy_now, bit follow_now);
    @(negedge clk);
    // one busy term at a time, or several
    if (busy_now) begin
      case ($urandom_range(
          0, 3
      ))
        0: begin
          cg_en = 1'b0;
          idle  = 1'b1;
          wake  = 1'b0;
        end
        1: begin
          cg_en = 1'b1;
          idle  = 1'b0;
          wake  = 1'b0;
        end
        2: begin
          cg_en = 1'b1;
          idle  = 1'b1;
          wake  = 1'b1;
        end
        default: begin
          cg_en = 1'($urandom());
          idle  = 1'($urandom());
          wake  = 1'b1;
        end
      endcase
    end else begin
      // idle cycle; with skip_hold a cleared PWR_CG_EN bit does not count
      cg_en = skip_hold ? 1'($urandom()) : 1'b1;
      idle  = 1'b1;
      wake  = 1'b0;
    end
    follow = follow_now;
    if ($urandom_range(0, 999) < ep_hold_change_pm) hold = HOLD_W'($urandom_range(0, ep_hold_max));
    if ($urandom_range(0, 99) < ep_skip_pct) skip_hold = !skip_hold;
  endtask

  task automatic do_reset(int ncycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (ncycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_episode();
    int bursts;
    int hold_sel;
    hold_sel          = $urandom_range(0, 9);
    ep_hold_max       = (hold_sel < 2) ? 0 : (hold_sel < 5) ? 4 : (hold_sel < 8) ? 20 : 255;
    hold              = HOLD_W'($urandom_range(0, ep_hold_max));
    ep_follow_pct     = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 15);
    ep_skip_pct       = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 5);
    ep_hold_change_pm = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 30);
    test_en           = ($urandom_range(0, 9) == 0);
    bursts            = $urandom_range(2, 12);
    repeat (bursts) begin
      int blen;
      int glen;
      blen = $urandom_range(1, 8);
      glen = $urandom_range(0, 2 * ep_hold_max + 6);
      repeat (blen) drive_cycle(1'b1, $urandom_range(0, 99) < ep_follow_pct);
      repeat (glen) drive_cycle(1'b0, $urandom_range(0, 99) < ep_follow_pct);
      if ($urandom_range(0, 49) == 0) do_reset($urandom_range(1, 3));
    end
  endtask

  initial begin
    n_close_hold      = 0;
    n_close_skip      = 0;
    n_close_shrunk    = 0;
    n_open_busy       = 0;
    n_open_follow     = 0;
    n_test_en_closed  = 0;
    n_reset_closed    = 0;
    n_hold_zero_close = 0;
    cycles            = 0;
    en_prev           = 1'b1;
    skip_prev         = 1'b0;
    busy_prev         = 1'b0;
    follow_prev       = 1'b0;
    rst_prev          = 1'b0;
    hold_prev         = '0;
    hold_prev2        = '0;
    cg_en             = 1'b1;
    hold              = HOLD_W'(16);
    skip_hold         = 1'b0;
    test_en           = 1'b0;
    idle              = 1'b0;
    wake              = 1'b0;
    follow            = 1'b0;
    // a falling reset edge after time 0 resets the random initial state before the first edge
    rst_n             = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (EPISODES) run_episode();
    repeat (4) @(posedge clk);
    $display("cases: close_hold %0d close_skip %0d close_shrunk %0d hold0_close %0d", n_close_hold,
             n_close_skip, n_close_shrunk, n_hold_zero_close);
    $display("cases: open_busy %0d open_follow %0d test_en_closed %0d reset_closed %0d",
             n_open_busy, n_open_follow, n_test_en_closed, n_reset_closed);
    $display("cycles %0d", cycles);
    if (n_close_hold < MIN_CASES || n_close_skip < MIN_CASES || n_close_shrunk < MIN_CASES ||
        n_hold_zero_close < MIN_CASES || n_open_busy < MIN_CASES ||
        n_open_follow < MIN_CASES || n_test_en_closed < MIN_CASES ||
        n_reset_closed < 1) begin
      $display("TEST FAILED: a case of the properties was not reached (counts above)");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog, not done after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
