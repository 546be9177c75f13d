// vg_async_fifo: asynchronous FIFO, first-word-fall-through, 2**AW words in a flop array.
//
// Function: binary and Gray pointers of AW + 1 bits on each side; each Gray pointer is a
// register and crosses through vg_cdc_sync2. The read side keeps the oldest word in an output
// register (rd_data), so nothing on the read side depends combinationally on the write port.
// The pointer sent to the write side counts popped words, so the word in the output register
// keeps its slot until it is popped: capacity is exactly 2**AW, and both levels count it.
// Latency: a word pushed at a wr_clk edge makes rd_empty low SYNC_STAGES + 1 rd_clk edges later
// (one edge more when the edges are close). A pop frees its slot for wr_full and wr_level
// SYNC_STAGES + 1 wr_clk edges later, likewise.
// Levels: registered; wr_level is never below and rd_level never above the true level;
// rd_empty == (rd_level == 0) and wr_full == (wr_level == 2**AW).
// Handshakes: wr_en must not be high while wr_full, rd_en not while rd_empty (protocol errors;
// the cell ignores such a push or pop). Both sides must be in reset together for a while.
// Clocks: rd_sync_clk clocks the write-pointer synchronizer; it is rd_clk, or the free-running
// clock that rd_clk is gated from, so that a word written while the read side's gate is closed
// has crossed by the read side's first edge.
module vg_async_fifo #(
  parameter W           = 8,
  parameter AW          = 4,
  parameter SYNC_STAGES = 2
) (
  // Write domain
  input  wire         wr_clk,
  input  wire         wr_rst_n,
  input  wire         wr_en,
  input  wire [W-1:0] wr_data,
  output wire         wr_full,
  output wire [ AW:0] wr_level,
  // Read domain: clock, write-pointer synchronizer clock (rd_clk or its free-running source)
  input  wire         rd_clk,
  input  wire         rd_sync_clk,
  input  wire         rd_rst_n,
  input  wire         rd_en,
  output wire [W-1:0] rd_data,
  output wire         rd_empty,
  output wire [ AW:0] rd_level
);

  localparam DEPTH = 1 << AW;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (W < 1) begin : g_check_w
      vg_param_error_w u_param_error ();
    end
    if (AW < 2) begin : g_check_aw
      vg_param_error_aw u_param_error ();
    end
    if (SYNC_STAGES < 2) begin : g_check_sync_stages
      vg_param_error_sync_stages u_param_error ();
    end
  endgenerate

  // Gray code conversions of a pointer.
  function automatic [AW:0] bin2gray;
    input [AW:0] bin;
    begin
      bin2gray = bin ^ (bin >> 1);
    end
  endfunction

  function automatic [AW:0] gray2bin;
    input [AW:0] gray;
    integer i;
    begin
      gray2bin[AW] = gray[AW];
      for (i = AW - 1; i >= 0; i = i - 1) begin
        gray2bin[i] = gray2bin[i+1] ^ gray[i];
      end
    end
  endfunction

  // Storage: written in wr_clk, read in rd_clk only at slots the read side knows are written.
  reg  [W-1:0] mem_q               [0:DEPTH-1];

  // Write domain.
  reg  [ AW:0] wr_ptr_bin_q;
  reg  [ AW:0] wr_ptr_gray_q;
  reg  [ AW:0] wr_level_q;
  wire [ AW:0] wr_rd_ptr_gray_sync;
  wire [ AW:0] wr_rd_ptr_bin;
  wire         wr_push;
  wire [ AW:0] wr_ptr_bin_next;

  // Read domain.
  reg  [ AW:0] rd_fetch_bin_q;
  reg  [ AW:0] rd_fetch_gray_q;
  reg  [ AW:0] rd_pop_bin_q;
  reg  [ AW:0] rd_pop_gray_q;
  reg          rd_valid_q;
  reg  [W-1:0] rd_data_q;
  reg  [ AW:0] rd_level_q;
  wire [ AW:0] rd_wr_ptr_gray_sync;
  wire [ AW:0] rd_wr_ptr_bin;
  wire         rd_pop;
  wire         rd_mem_avail;
  wire         rd_fetch;
  wire [ AW:0] rd_fetch_bin_next;
  wire [ AW:0] rd_pop_bin_next;

  // ---------------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------------
  assign wr_push         = wr_en && !wr_full;
  assign wr_ptr_bin_next = wr_ptr_bin_q + {{AW{1'b0}}, wr_push};
  assign wr_rd_ptr_bin   = gray2bin(wr_rd_ptr_gray_sync);

  always @(posedge wr_clk) begin
    if (wr_push) begin
      mem_q[wr_ptr_bin_q[AW-1:0]] <= wr_data;
    end
  end

  // The level uses the next write pointer, so it includes the push of this edge; the read
  // pointer seen here is old, so the level can only be too high.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_ptr_bin_q  <= {(AW + 1) {1'b0}};
      wr_ptr_gray_q <= {(AW + 1) {1'b0}};
      wr_level_q    <= {(AW + 1) {1'b0}};
    end else begin
      wr_ptr_bin_q  <= wr_ptr_bin_next;
      wr_ptr_gray_q <= bin2gray(wr_ptr_bin_next);
      wr_level_q    <= wr_ptr_bin_next - wr_rd_ptr_bin;
    end
  end

  // The level never exceeds DEPTH, so its top bit alone means full.
  assign wr_full  = wr_level_q[AW];
  assign wr_level = wr_level_q;

  vg_cdc_sync2 #(
    .W        (AW + 1),
    .RESET_VAL({(AW + 1) {1'b0}}),
    .STAGES   (SYNC_STAGES)
  ) u_sync_rd_ptr (
    .clk  (wr_clk),
    .rst_n(wr_rst_n),
    .d    (rd_pop_gray_q),
    .q    (wr_rd_ptr_gray_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------------
  vg_cdc_sync2 #(
    .W        (AW + 1),
    .RESET_VAL({(AW + 1) {1'b0}}),
    .STAGES   (SYNC_STAGES)
  ) u_sync_wr_ptr (
    .clk  (rd_sync_clk),
    .rst_n(rd_rst_n),
    .d    (wr_ptr_gray_q),
    .q    (rd_wr_ptr_gray_sync)
  );

  assign rd_wr_ptr_bin     = gray2bin(rd_wr_ptr_gray_sync);

  // A word is in the array but not yet in the output register when the fetch pointer differs
  // from the synchronized write pointer (compared in Gray code, no conversion on this path).
  assign rd_pop            = rd_en && rd_valid_q;
  assign rd_mem_avail      = rd_fetch_gray_q != rd_wr_ptr_gray_sync;
  assign rd_fetch          = rd_mem_avail && (!rd_valid_q || rd_pop);
  assign rd_fetch_bin_next = rd_fetch_bin_q + {{AW{1'b0}}, rd_fetch};
  assign rd_pop_bin_next   = rd_pop_bin_q + {{AW{1'b0}}, rd_pop};

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_fetch_bin_q  <= {(AW + 1) {1'b0}};
      rd_fetch_gray_q <= {(AW + 1) {1'b0}};
      rd_pop_bin_q    <= {(AW + 1) {1'b0}};
      rd_pop_gray_q   <= {(AW + 1) {1'b0}};
      rd_valid_q      <= 1'b0;
      rd_level_q      <= {(AW + 1) {1'b0}};
    end else begin
      rd_fetch_bin_q  <= rd_fetch_bin_next;
      rd_fetch_gray_q <= bin2gray(rd_fetch_bin_next);
      rd_pop_bin_q    <= rd_pop_bin_next;
      rd_pop_gray_q   <= bin2gray(rd_pop_bin_next);
      rd_valid_q      <= rd_fetch || (rd_valid_q && !rd_pop);
      rd_level_q      <= rd_wr_ptr_bin - rd_pop_bin_next;
    end
  end

  // Output register: loads the oldest array word whenever it is empty or being popped.
  always @(posedge rd_clk) begin
    if (rd_fetch) begin
      rd_data_q <= mem_q[rd_fetch_bin_q[AW-1:0]];
    end
  end

  assign rd_data  = rd_data_q;
  assign rd_empty = !rd_valid_q;
  assign rd_level = rd_level_q;

endmodule
