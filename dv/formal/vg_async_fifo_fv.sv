// Formal harness for vg_async_fifo (SymbiYosys with multiclock on, vg_async_fifo.sby). Both
// clocks are free inputs: either may toggle, or not, at any step of the solver, together or
// apart, so every ratio and phase of the two clocks is covered. One reset input drives both
// resets (the cell requires them asserted together); it is asynchronous and may come back at
// any step. Assumed: reset at the first step, no push while wr_full, no pop while rd_empty.
// Invariants over both domains read the cell's pointers by hierarchical name and are checked at
// every step (immediate assertions in a combinational block); properties of one domain are
// checked at that domain's clock edge on values registered here. Each has a concurrent twin in
// dv/sva/vg_async_fifo_sva.sv (named after its "a_" label); the word order's simulation
// counterpart is the scoreboard of the unit test common_async_fifo.
// With SEQ_DATA = 1 the writer pushes the count of accepted pushes as data, so the read side
// must return 0, 1, 2 ... (mod 2**W) after each reset: order, no loss, no duplication.
// Lint waivers: harness registers start from declared initial values, which the formal tools
// take as the initial state (PROCASSINIT); rst_n is the asynchronous reset of the cell and a
// sampled input of the harness (SYNCASYNCNET).
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module vg_async_fifo_fv #(
  parameter int W           = 3,
  parameter int AW          = 2,
  parameter int SYNC_STAGES = 2,
  parameter int SEQ_DATA    = 0
) (
  input logic         wr_clk,
  input logic         rd_clk,
  input logic         step_clk,
  input logic         rst_n,
  input logic         wr_en,
  input logic [W-1:0] wr_data_free,
  input logic         rd_en
);

  localparam int DEPTH = 1 << AW;

  logic [W-1:0] wr_data;
  logic         wr_full;
  logic [ AW:0] wr_level;
  logic [W-1:0] rd_data;
  logic         rd_empty;
  logic [ AW:0] rd_level;

  vg_async_fifo #(
    .W          (W),
    .AW         (AW),
    .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
    .wr_clk     (wr_clk),
    .wr_rst_n   (rst_n),
    .wr_en      (wr_en),
    .wr_data    (wr_data),
    .wr_full    (wr_full),
    .wr_level   (wr_level),
    .rd_clk     (rd_clk),
    .rd_sync_clk(rd_clk),
    .rd_rst_n   (rst_n),
    .rd_en      (rd_en),
    .rd_data    (rd_data),
    .rd_empty   (rd_empty),
    .rd_level   (rd_level)
  );

  function automatic logic [AW:0] bin2gray(input logic [AW:0] b);
    return b ^ (b >> 1);
  endfunction

  // ---- the cell's pointers (binary and Gray, both domains) ----
  wire  [AW:0] wr_ptr = u_dut.wr_ptr_bin_q;
  wire  [AW:0] wr_gray = u_dut.wr_ptr_gray_q;
  wire  [AW:0] fetch_ptr = u_dut.rd_fetch_bin_q;
  wire  [AW:0] pop_ptr = u_dut.rd_pop_bin_q;
  wire  [AW:0] pop_gray = u_dut.rd_pop_gray_q;
  // words written and not yet popped (the true level), and words fetched into the output
  // register and not yet popped
  wire  [AW:0] true_level = wr_ptr - pop_ptr;
  wire  [AW:0] held = fetch_ptr - pop_ptr;
  // pointer steps since the last edge of each pointer's own clock (modulo 2**(AW + 1))
  logic [AW:0] wr_ptr_q;
  logic [AW:0] pop_ptr_q;
  wire  [AW:0] wr_step = wr_ptr - wr_ptr_q;
  wire  [AW:0] pop_step = pop_ptr - pop_ptr_q;

  // init_q falls at the first edge of a third free clock: until then the reset is held, so
  // every trace starts from the reset state; the reset may return at any later step.
  logic        init_q = 1'b1;
  always @(posedge step_clk) init_q <= 1'b0;

  // ---- environment ----
  always @* begin
    if (init_q) assume (!rst_n);
    if (rst_n) assume (!wr_en || !wr_full);
    if (rst_n) assume (!rd_en || !rd_empty);
  end

  // ---- invariants over both domains, every step ----
  always @* begin
    if (!init_q && rst_n) begin
      // a_gray_wr, a_gray_rd: each Gray pointer register is the Gray code of its binary
      // pointer, so it changes in one bit per step of the pointer
      assert (wr_gray == bin2gray(wr_ptr));
      assert (pop_gray == bin2gray(pop_ptr));
      // a_no_overflow: never more words written and not popped than the array holds
      assert (int'(true_level) <= DEPTH);
      // a_no_underflow: the read side never fetches past the written words, and holds at most
      // one word in its output register, exactly while rd_empty is low
      assert (int'(held) <= int'(true_level));
      assert (held == {{AW{1'b0}}, !rd_empty});
      // a_wr_level_bound, a_rd_level_bound: wr_level is never below and rd_level never above
      // the true level
      assert (int'(wr_level) >= int'(true_level));
      assert (int'(rd_level) <= int'(true_level));
    end
  end

  // ---- one domain each: pointer steps and order ----
  logic        wr_seen_q = 1'b0;
  logic        rd_seen_q = 1'b0;
  logic [W-1:0] wr_count_q;
  logic [W-1:0] rd_count_q;

  always @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seen_q  <= 1'b0;
      wr_count_q <= '0;
    end else begin
      wr_seen_q <= 1'b1;
      if (wr_en) wr_count_q <= wr_count_q + 1'b1;
    end
  end

  always @(posedge wr_clk) wr_ptr_q <= wr_ptr;

  always @(posedge rd_clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seen_q  <= 1'b0;
      rd_count_q <= '0;
    end else begin
      rd_seen_q <= 1'b1;
      if (rd_en) rd_count_q <= rd_count_q + 1'b1;
    end
  end

  always @(posedge rd_clk) pop_ptr_q <= pop_ptr;

  assign wr_data = (SEQ_DATA != 0) ? wr_count_q : wr_data_free;

  always @* begin
    if (!init_q && rst_n) begin
      // a_wr_ptr_step, a_rd_ptr_step: a pointer moves by at most one word per edge of its
      // clock (so its Gray code changes in at most one bit between two samples of the other
      // domain's synchronizer)
      assert (!wr_seen_q || int'(wr_step) <= 1);
      assert (!rd_seen_q || int'(pop_step) <= 1);
      // word order: the output register holds the next word to be popped
      assert (SEQ_DATA == 0 || rd_empty || rd_data == rd_count_q);
    end
  end

endmodule
