// vg_cdc_rst_sync_sa: reset synchronizer with synchronous assertion and release for a reset
// that comes from other domains.
//
// Function: makes a reset of the clk domain from rst_in_n, an active-low reset that may come
// from any domain, and rst_local_n, the domain's own reset. rst_out_n follows rst_in_n through
// STAGES flops, so both its fall and its rise come from a register of the clk domain: the flops
// it clears change just after a rising edge of clk, never inside a cycle. rst_local_n clears
// the flops at once, without a clock (power-on, and the domain's own reset).
// Latency: rst_in_n to rst_out_n STAGES rising edges of clk, both ways (one edge more when
// rst_in_n changes close to an edge); rst_local_n low: immediate; its release STAGES edges.
// Handshakes: none.
// Parameters: STAGES >= 2.
module vg_cdc_rst_sync_sa #(
  parameter STAGES = 2
) (
  // Destination clock
  input  wire clk,
  // The domain's own reset (asynchronous, asserts at once); the reset to synchronize; the
  // synchronized reset
  input  wire rst_local_n,
  input  wire rst_in_n,
  output wire rst_out_n
);

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (STAGES < 2) begin : g_check_stages
      vg_param_error_stages u_param_error ();
    end
  endgenerate

  // rst_in_n enters stage 0 as data: only stage 0 may go metastable, the others give it whole
  // clk periods to resolve. rst_local_n clears every stage at once.
  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], rst_in_n};
    end
  end

  // The AND makes the output low whenever rst_local_n is low, also when it was low from
  // power-on and the clear never saw a falling edge. rst_in_n has no path to the output other
  // than through the flops.
  assign rst_out_n = sync_q[STAGES-1] & rst_local_n;

endmodule
