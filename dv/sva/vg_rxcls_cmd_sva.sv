// Bound checker of the command FIFO of one RX write context (RX classifier page, "Write
// contexts", "Command FIFO bound" and "FIFO sizing"), bound to every vg_rxcls_wctx (the unit
// page's write-context module, which holds the command FIFO) at the FIFO's push, full and
// level and the context's command handshake (cmd_valid, cmd_pop), so that it does not depend
// on the classifier's stages around the contexts. The RX MAC stream has no back-pressure, so:
// - a_cmd_push_room: a command push never finds its FIFO full (a push into a full FIFO would
//   be lost: the page's reason for the bound);
// - a_cmd_level: the FIFO never holds more than its depth less one, the page's bound per FIFO
//   (depth = bound plus one: 4 on the gateway, 3 on the sensor port);
// - a_cmd_pop_valid: the arbiter pops only a command that is there;
// - a_cmd_sum (in the preemptable context's instance): both contexts' FIFOs together hold at
//   most CMD_DEPTH - 1 commands: 3 on the gateway (the page's 25G bound, which holds at 10G
//   too), 2 on the 10G-only sensor port (the page's 10G bound). Each instance publishes its
//   level as of the last edge in vg_sva_meas_pkg, where the other reads it; the highest levels
//   are kept there for the tests that print them.
module vg_rxcls_cmd_sva #(
  parameter int PMAC      = 0,
  parameter int CMD_DEPTH = 4,
  parameter int LW        = 3
) (
  input logic          clk,
  input logic          rst_n,
  input logic          push,
  input logic          full,
  input logic [LW-1:0] level,
  input logic          cmd_valid,
  input logic          cmd_pop
);
  localparam int Bound = CMD_DEPTH - 1;
  int sum;

  // Levels as of the last edge for the other context's instance: written after the edge's
  // updates, so that both instances read the pre-edge levels at the next edge.
  always @(level or rst_n) vg_sva_meas_pkg::rxc_cmd_level[PMAC] = rst_n ? int'(level) : 0;

  always @(posedge clk) begin
    if (rst_n) begin
      sum = vg_sva_meas_pkg::rxc_cmd_level[0] + vg_sva_meas_pkg::rxc_cmd_level[1];
      if (push) vg_sva_meas_pkg::rxc_cmd_pushes++;
      if (int'(level) > vg_sva_meas_pkg::rxc_cmd_level_max[PMAC])
        vg_sva_meas_pkg::rxc_cmd_level_max[PMAC] = int'(level);
      if (PMAC == 1 && sum > vg_sva_meas_pkg::rxc_cmd_sum_max)
        vg_sva_meas_pkg::rxc_cmd_sum_max = sum;
      a_cmd_push_room :
      assert (!(push && full))
      else $error("vg_rxcls_cmd_sva: context %0d pushed a command into its full FIFO", PMAC);
      a_cmd_level :
      assert (int'(level) <= Bound)
      else $error("vg_rxcls_cmd_sva: context %0d holds %0d commands, bound %0d", PMAC, level,
                  Bound);
      a_cmd_pop_valid :
      assert (!(cmd_pop && !cmd_valid))
      else $error("vg_rxcls_cmd_sva: context %0d popped with no command", PMAC);
      if (PMAC == 1) begin
        a_cmd_sum :
        assert (sum <= Bound)
        else $error("vg_rxcls_cmd_sva: %0d commands in both command FIFOs, bound %0d", sum,
                    Bound);
      end
    end
  end
endmodule
