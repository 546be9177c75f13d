// Bound checker for vg_pwr_cg, the enable register of one clock gate (power page, "Clock
// gating"). Bound into every vg_pwr_cg by dv/sva/pwr_ctl_bind.sv. Concurrent twins of the
// proved properties of dv/formal/vg_pwr_cg_fv.sv (same "a_" labels):
// - en_q is 1 in reset and in the first cycle after it; run = en_q || test_en;
// - busy (!cg_en outside skip_hold, !idle, or wake) or follow opens the gate the next cycle,
//   and a closed gate opens on nothing else;
// - the gate falls only when busy and follow are 0 and busy has been 0 for hold + 1 cycles
//   (idle_run >= hold), or on the first idle cycle with skip_hold;
// - with skip_hold the gate closes on the first idle cycle;
// - without skip_hold it closes once busy has been 0 for hold + 1 cycles without skip_hold
//   (hold_run) and no hold in those cycles was below the present one (hold_min): a hold written
//   smaller while the gate counts closes it at once.
// The counters are cleared at each edge in reset; the properties that look one cycle back are
// disabled in reset.
module vg_pwr_cg_sva #(
  parameter int HOLD_W = 8
) (
  // clock and reset of the gate's domain
  input logic              clk,
  input logic              rst_n,
  // inputs of the cell
  input logic              cg_en,
  input logic [HOLD_W-1:0] hold,
  input logic              skip_hold,
  input logic              test_en,
  input logic              idle,
  input logic              wake,
  input logic              follow,
  // outputs of the cell
  input logic              en_q,
  input logic              run
);

  localparam int RW = HOLD_W + 1;
  localparam logic [RW-1:0] RUN_MAX = '1;

  wire               busy = (!cg_en && !skip_hold) || !idle || wake;

  logic [    RW-1:0] idle_run;  // consecutive cycles with busy 0
  logic [    RW-1:0] hold_run;  // consecutive cycles with busy 0 and skip_hold 0
  logic [HOLD_W-1:0] hold_min;  // smallest hold in the hold_run cycles

  always_ff @(posedge clk) begin
    if (!rst_n || busy) begin
      idle_run <= '0;
    end else if (idle_run != RUN_MAX) begin
      idle_run <= idle_run + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || busy || skip_hold) begin
      hold_run <= '0;
      hold_min <= '1;
    end else begin
      if (hold_run != RUN_MAX) hold_run <= hold_run + 1'b1;
      if (hold < hold_min) hold_min <= hold;
    end
  end

  // A clock edge has passed: a reset held from time zero is checked from the second edge on.
  logic clk_edge_seen = 1'b0;
  always @(posedge clk) clk_edge_seen <= 1'b1;

  a_reset_value :
  assert property (@(posedge clk) clk_edge_seen && (!rst_n || $past(!rst_n)) |-> en_q)
  else $error("vg_pwr_cg_sva: en_q low in reset or in the first cycle after it");

  a_run :
  assert property (@(posedge clk) run == (en_q || test_en))
  else $error("vg_pwr_cg_sva: run %0b with en_q %0b, test_en %0b", run, en_q, test_en);

  a_open_next :
  assert property (@(posedge clk) disable iff (!rst_n) busy || follow |=> en_q)
  else $error("vg_pwr_cg_sva: gate not open the cycle after busy or follow");

  a_open_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !en_q && !busy && !follow |=> !en_q)
  else $error("vg_pwr_cg_sva: gate opened without busy or follow");

  a_close_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      en_q && (busy || follow || (!skip_hold && idle_run < RW'(hold))) |=> en_q)
  else
    $error(
        "vg_pwr_cg_sva: gate closed before its hold (busy 0 for %0d cycles, hold %0d)",
        $past(
            idle_run
        ) + 1,
        $past(
            hold
        )
    );

  a_close_skip :
  assert property (@(posedge clk) disable iff (!rst_n) skip_hold && !busy && !follow |=> !en_q)
  else $error("vg_pwr_cg_sva: gate open after an idle cycle with the hold skipped");

  a_close_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !skip_hold && !busy && !follow && hold_run >= RW'(hold) && hold_min >= hold |=> !en_q)
  else
    $error(
        "vg_pwr_cg_sva: gate open after busy was 0 for %0d cycles (hold %0d)",
        $past(
            hold_run
        ) + 1,
        $past(
            hold
        )
    );

endmodule
