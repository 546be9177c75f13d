// Level stretcher of the clock-gate controls: lvl_out is 1 while lvl_in is 1 and for N more
// cycles of clk after lvl_in falls (a one-cycle pulse on lvl_in gives N + 1 cycles).
// Latency: lvl_out rises in the same cycle as lvl_in (one OR after it) and falls N cycles after
// lvl_in falls.
// Timing: lvl_in must be a register output or a short term of registers in the clk domain (it
// is ORed into a gate enable's next-state term); the shift register has no enable.
// Reset: the shift register resets to RESET_VAL, so a term that resets high (a gate enable)
// keeps lvl_out high for N cycles after reset.
// Handshakes: none.
module vg_pwr_stretch #(
  parameter integer       N         = 4,    // cycles lvl_out stays high after lvl_in falls
  parameter         [0:0] RESET_VAL = 1'b0  // value of the shift register in reset
) (
  // clock and reset (the destination domain of the term)
  input  wire clk,
  input  wire rst_n,
  // level or pulse in, stretched level out
  input  wire lvl_in,
  output wire lvl_out
);
  generate
    if (N < 2 || N > 16) begin : g_bad_n
      vg_param_error_n u_error ();
    end
  endgenerate

  reg [N-1:0] sh_q;  // lvl_in of the last N cycles, newest in bit 0

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_q <= {N{RESET_VAL}};
    end else begin
      sh_q <= {sh_q[N-2:0], lvl_in};
    end
  end

  assign lvl_out = lvl_in || (|sh_q);
endmodule
