// vg_cdc_handshake: four-phase request/acknowledge crossing for a W-bit word.
//
// Function: the source registers src_data on src_valid && src_ready and raises its request;
// the word stays in that register, unchanged, until the acknowledge has returned, so no data
// bit crosses while it changes. The destination copies the word into its own register when it
// sees the request and its output register is free, raises the acknowledge at once, and offers
// the word on dst_valid/dst_data until dst_ready. The source drops the request on the
// acknowledge; the destination drops the acknowledge when the request has fallen; src_ready
// returns when the source sees the acknowledge low.
// Latency (S = SYNC_STAGES = 2): dst_valid rises S + 1 dst_clk edges after the accepting src_clk
// edge. With the destination register free, src_ready returns after 2 * S + 2 dst_clk edges
// and 2 * S + 1 src_clk edges in sequence (each crossing may take one edge more), so one word
// per 10 to 12 cycles with equal clocks. The destination can hold one word while the next is in
// flight.
// Handshakes: src_valid/src_ready and dst_valid/dst_ready are valid/ready pairs; dst_valid stays
// high with dst_data unchanged until dst_ready. Both sides must be in reset together for a
// while.
module vg_cdc_handshake #(
  parameter W = 32
) (
  // Source domain
  input  wire         src_clk,
  input  wire         src_rst_n,
  input  wire         src_valid,
  output wire         src_ready,
  input  wire [W-1:0] src_data,
  // Destination domain
  input  wire         dst_clk,
  input  wire         dst_rst_n,
  output wire         dst_valid,
  input  wire         dst_ready,
  output wire [W-1:0] dst_data
);

  localparam SYNC_STAGES = 2;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (W < 1) begin : g_check_w
      vg_param_error_w u_param_error ();
    end
  endgenerate

  // Source domain state.
  reg          src_req_q;
  reg  [W-1:0] src_data_q;
  wire         src_ack_sync;
  wire         src_accept;

  // Destination domain state.
  wire         dst_req_sync;
  reg          dst_ack_q;
  reg          dst_valid_q;
  reg  [W-1:0] dst_data_q;
  wire         dst_capture;
  wire         dst_take;

  // Source: idle when neither the request nor the returned acknowledge is high.
  assign src_ready  = !src_req_q && !src_ack_sync;
  assign src_accept = src_valid && src_ready;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  // The crossing data register: written only while the cell is idle.
  always @(posedge src_clk) begin
    if (src_accept) begin
      src_data_q <= src_data;
    end
  end

  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (SYNC_STAGES)
  ) u_sync_req (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (src_req_q),
    .q    (dst_req_sync)
  );

  // Destination: capture a new request once the output register is free. src_data_q has been
  // stable since before the request rose, at least SYNC_STAGES dst_clk edges.
  assign dst_capture = dst_req_sync && !dst_ack_q && !dst_valid_q;
  assign dst_take    = dst_valid_q && dst_ready;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q <= 1'b0;
    end else if (dst_capture) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_q <= 1'b0;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else if (dst_capture) begin
      dst_valid_q <= 1'b1;
    end else if (dst_take) begin
      dst_valid_q <= 1'b0;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

  vg_cdc_sync2 #(
    .W        (1),
    .RESET_VAL(1'b0),
    .STAGES   (SYNC_STAGES)
  ) u_sync_ack (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d    (dst_ack_q),
    .q    (src_ack_sync)
  );

endmodule
