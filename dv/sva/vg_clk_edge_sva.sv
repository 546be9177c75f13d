// Edge checker of one group of outputs of a clock domain: the group (sig) changes only in the
// time step of a rising edge of clk, the instant the domain's own flops update, so that a flop
// of another block that samples it at that edge sees a value that was stable for a whole cycle.
// A change at any other instant (a reset of another domain reaching a flop asynchronously, a
// path from an input of another clock) fires a_changes_at_edge. The check is off while the
// domain's own reset (own_rst_n) is low, since that reset also clears the flops that sample the
// group, and while qual is low after the change (qual: the group's valid, for data that only
// matters while valid; tie it to 1 for a handshake or a level). NAME names the group in the
// message. Concurrent-style twin for readers: at every falling edge of clk the group equals its
// value just after the previous rising edge, and at every rising edge (sampled value) its value
// just after the previous falling edge; the change-time form below covers both and also a
// change exactly at a falling edge.
module vg_clk_edge_sva #(
  parameter string NAME = "outputs",
  parameter int    W    = 1
) (
  input logic         clk,
  input logic         own_rst_n,
  input logic         qual,
  input logic [W-1:0] sig
);
  timeunit 1ps; timeprecision 1fs;
  realtime t_edge = -1.0;
  bit      seen_edge = 1'b0;

  always @(posedge clk) begin
    t_edge = $realtime;
    seen_edge = 1'b1;
  end

  always @(sig) begin
    if (seen_edge && own_rst_n === 1'b1 && qual !== 1'b0) begin
      a_changes_at_edge :
      assert ($realtime == t_edge)
      else
        $error(
            "%m: %s changed at %0t, %0.1f ps after the last rising edge of its clock (at %0t)",
            NAME,
            $realtime,
            ($realtime - t_edge) / 1ps,
            t_edge
        );
    end
  end
endmodule
