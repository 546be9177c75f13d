// vg_cdc_pulse: toggle-based pulse synchronizer.
//
// Function: a one-cycle src_pulse flips a toggle flop in the source domain; the toggle crosses
// through vg_cdc_sync2 and every change seen in the destination gives one one-cycle dst_pulse.
// The destination copy of the toggle crosses back; src_busy is high while the two differ.
// Latency (S = SYNC_STAGES = 2): dst_pulse is high for one cycle after the (S + 1)-th dst_clk
// edge that follows the src_clk edge sampling src_pulse. src_busy falls S src_clk edges after
// that dst_clk edge. Each crossing may take one edge more when the two clock edges are close.
// Handshakes: src_pulse must not be high while src_busy (a protocol error); such a pulse is
// ignored and not delivered. Both sides must be in reset at the same time for a while: a reset
// of one side alone can make the toggles differ and give one spurious dst_pulse.
module vg_cdc_pulse (
  // Source domain
  input  wire src_clk,
  input  wire src_rst_n,
  input  wire src_pulse,
  output wire src_busy,
  // Destination domain
  input  wire dst_clk,
  input  wire dst_rst_n,
  output wire dst_pulse
);

  localparam SYNC_STAGES = 2;

  // Source domain: toggle and the acknowledge copy of the destination toggle.
  reg  src_toggle_q;
  wire src_ack_sync;

  // Destination domain: synchronized toggle, its delayed copy and the output pulse.
  wire dst_toggle_sync;
  reg  dst_toggle_q;
  reg  dst_pulse_q;

  // A pulse while busy is dropped: flipping the toggle twice before the destination sampled it
  // would lose both events.
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse && !src_busy) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  assign src_busy = src_toggle_q ^ src_ack_sync;

  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (SYNC_STAGES)
  ) u_sync_toggle (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (src_toggle_q),
    .q    (dst_toggle_sync)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_q <= 1'b0;
      dst_pulse_q  <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
      dst_pulse_q  <= dst_toggle_sync ^ dst_toggle_q;
    end
  end

  assign dst_pulse = dst_pulse_q;

  // The acknowledge returns the toggle after the destination has used it.
  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (SYNC_STAGES)
  ) u_sync_ack (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d    (dst_toggle_q),
    .q    (src_ack_sync)
  );

endmodule
