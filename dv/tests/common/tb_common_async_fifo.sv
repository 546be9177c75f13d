// Unit test of vg_async_fifo, written from the common cells microarchitecture
// ("Asynchronous FIFO"). Four configurations run at once, each with its own pair of unrelated
// clocks (core 390.625 MHz, PMA 402.83 MHz, host 250 MHz, in both directions):
// - random push/pop phases (full rate, slow reader, slow writer, stalls), order and no loss
//   against a queue model;
// - wr_level never below and rd_level never above the true level, no push accepted past
//   2**AW words, rd_empty low with no word stored is an error;
// - a word is visible (rd_empty low, counted in rd_level) within SYNC_STAGES + 2 rd_clk edges;
// - write-side outputs change only at wr_clk edges, read-side outputs only at rd_clk edges
//   (registered, no combinational path between the ports);
// - both resets asserted together in the middle of traffic, then traffic again;
// - a cycle watchdog per configuration.
// Prints TEST PASSED or TEST FAILED: <reason>.
// Lint waivers for this test bench: monitors update the model with blocking assignments at
// clock edges (BLKSEQ); a harness module for one configuration sits in the test's file
// (DECLFILENAME); some delays are random draws (ZERODLY); resets drive the asynchronous reset of
// the cell and are sampled by the checks (SYNCASYNCNET).
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off ZERODLY */
/* verilator lint_off SYNCASYNCNET */
module tb_common_async_fifo;
  timeunit 1ps; timeprecision 1fs;

  localparam int NCFG = 4;

  logic [NCFG-1:0] done;
  int              errors[NCFG];

  // core 390.625 MHz -> PMA 402.83 MHz
  tb_common_async_fifo_h #(
    .W          (16),
    .AW         (3),
    .SYNC_STAGES(2),
    .WR_HALF_PS (1280.0),
    .RD_HALF_PS (1241.22),
    .CFG        (0)
  ) u_h0 (
    .done  (done[0]),
    .errors(errors[0])
  );

  // PMA 402.83 MHz -> core 390.625 MHz, smallest depth
  tb_common_async_fifo_h #(
    .W          (16),
    .AW         (2),
    .SYNC_STAGES(2),
    .WR_HALF_PS (1241.22),
    .RD_HALF_PS (1280.0),
    .CFG        (1)
  ) u_h1 (
    .done  (done[1]),
    .errors(errors[1])
  );

  // host 250 MHz -> core 390.625 MHz, three synchronizer stages
  tb_common_async_fifo_h #(
    .W          (8),
    .AW         (4),
    .SYNC_STAGES(3),
    .WR_HALF_PS (2000.0),
    .RD_HALF_PS (1280.0),
    .CFG        (2)
  ) u_h2 (
    .done  (done[2]),
    .errors(errors[2])
  );

  // core 390.625 MHz -> host 250 MHz
  tb_common_async_fifo_h #(
    .W          (8),
    .AW         (3),
    .SYNC_STAGES(2),
    .WR_HALF_PS (1280.0),
    .RD_HALF_PS (2000.0),
    .CFG        (3)
  ) u_h3 (
    .done  (done[3]),
    .errors(errors[3])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int i = 0; i < NCFG; i++) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors (see ERROR lines)", total);
    $finish;
  end

endmodule

// One configuration: clocks, resets, DUT, drivers, model and checks.
module tb_common_async_fifo_h #(
  parameter int  W           = 8,
  parameter int  AW          = 3,
  parameter int  SYNC_STAGES = 2,
  parameter real WR_HALF_PS  = 1280.0,
  parameter real RD_HALF_PS  = 1280.0,
  parameter int  CFG         = 0
) (
  output logic done,
  output int   errors
);
  timeunit 1ps; timeprecision 1fs;

  localparam int DEPTH = 2 ** AW;
  localparam int PHASE_CYCLES = 3000;  // write clock cycles per traffic phase
  localparam int NPHASES = 9;
  localparam int RESET_PHASE = 5;  // phase with a reset in the middle of traffic
  localparam int WATCHDOG_CYCLES = PHASE_CYCLES * NPHASES + 20000;
  localparam int MAX_ERRORS = 20;

  // push / pop probability in percent for each phase
  localparam int PW[NPHASES] = '{100, 100, 10, 50, 90, 70, 30, 100, 0};
  localparam int PR[NPHASES] = '{100, 10, 100, 50, 30, 70, 90, 0, 100};

  logic         wr_clk;
  logic         wr_rst_n;
  logic         wr_en;
  logic [W-1:0] wr_data;
  logic         wr_full;
  logic [ AW:0] wr_level;
  logic         rd_clk;
  logic         rd_rst_n;
  logic         rd_en;
  logic [W-1:0] rd_data;
  logic         rd_empty;
  logic [ AW:0] rd_level;

  vg_async_fifo #(
    .W          (W),
    .AW         (AW),
    .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
    .wr_clk     (wr_clk),
    .wr_rst_n   (wr_rst_n),
    .wr_en      (wr_en),
    .wr_data    (wr_data),
    .wr_full    (wr_full),
    .wr_level   (wr_level),
    .rd_clk     (rd_clk),
    .rd_sync_clk(rd_clk),
    .rd_rst_n   (rd_rst_n),
    .rd_en      (rd_en),
    .rd_data    (rd_data),
    .rd_empty   (rd_empty),
    .rd_level   (rd_level)
  );

  // ---------------------------------------------------------------- clocks
  initial begin
    wr_clk = 1'b0;
    #($urandom_range(0, 3000) * 1.0);
    forever #(WR_HALF_PS) wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #($urandom_range(0, 3000) * 1.0);
    forever #(RD_HALF_PS) rd_clk = ~rd_clk;
  end

  // ---------------------------------------------------------------- model state
  logic [W-1:0] model_q[$];  // words stored, oldest first
  realtime push_time_q[$];  // wr_clk edge time of each push not yet counted visible
  longint pushes;  // pushes since the last reset
  longint pops;  // pops since the last reset
  longint visible_due;  // pushes that must already be visible
  longint total_pushes;
  longint total_pops;
  longint wr_true_snap;  // true level just after the last wr_clk edge
  longint rd_true_snap;  // true level just after the last rd_clk edge
  realtime rd_edge_q[$];  // times of the last rd_clk edges
  realtime last_wr_edge;
  realtime last_rd_edge;
  int phase;
  bit traffic_on;
  bit in_reset;
  bit seen_full;
  bit seen_full_early;  // wr_full while the true level was below the depth
  bit seen_empty_after_data;
  int reset_lost;  // words in flight dropped by the reset under traffic
  int wr_cycles;

  function automatic void err(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: [async_fifo cfg %0d] %s", CFG, msg);
  endfunction

  function automatic void clear_model();
    model_q.delete();
    push_time_q.delete();
    pushes       = 0;
    pops         = 0;
    visible_due  = 0;
    wr_true_snap = 0;
    rd_true_snap = 0;
  endfunction

  // ---------------------------------------------------------------- sequence
  task automatic assert_resets();
    // Both resets asserted together, away from either clock edge, released on each side's
    // falling edge.
    in_reset = 1'b1;
    #(WR_HALF_PS / 3.0);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    clear_model();
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
    fork
      begin
        @(negedge wr_clk);
        wr_rst_n = 1'b1;
      end
      begin
        @(negedge rd_clk);
        rd_rst_n = 1'b1;
      end
    join
    in_reset = 1'b0;
  endtask

  initial begin
    done                  = 1'b0;
    errors                = 0;
    traffic_on            = 1'b0;
    phase                 = 0;
    total_pushes          = 0;
    total_pops            = 0;
    seen_full             = 1'b0;
    seen_full_early       = 1'b0;
    seen_empty_after_data = 1'b0;
    reset_lost            = -1;
    wr_cycles             = 0;
    last_wr_edge          = -1.0;
    last_rd_edge          = -1.0;
    in_reset              = 1'b1;
    clear_model();
    // a falling reset edge after time 0, so that the asynchronous reset of the random initial
    // state takes effect before the first clock edge
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    // random initial state: the outputs are undefined until the first reset has been seen
    repeat (3) @(posedge wr_clk);
    repeat (3) @(posedge rd_clk);
    @(negedge wr_clk);
    wr_rst_n = 1'b1;
    @(negedge rd_clk);
    rd_rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (5) @(posedge wr_clk);
    traffic_on = 1'b1;
    for (phase = 0; phase < NPHASES; phase++) begin
      if (phase == RESET_PHASE) begin
        repeat (PHASE_CYCLES / 2) @(posedge wr_clk);
        wait (model_q.size() >= 2);
        reset_lost = model_q.size();
        assert_resets();
        repeat (PHASE_CYCLES / 2) @(posedge wr_clk);
      end else begin
        repeat (PHASE_CYCLES) @(posedge wr_clk);
      end
    end
    // drain: no pushes (last phase has PW = 0), reader at full rate
    wait (model_q.size() == 0);
    repeat (SYNC_STAGES + 4) @(posedge rd_clk);
    traffic_on = 1'b0;
    repeat (4) @(posedge rd_clk);
    if (!rd_empty) err("rd_empty low after every word was read");
    if (rd_level != '0) err($sformatf("rd_level %0d after every word was read", rd_level));
    if (total_pushes < 4000) err($sformatf("only %0d words pushed", total_pushes));
    if (!seen_full) err("wr_full never seen: the full case was not exercised");
    if (!seen_empty_after_data) err("rd_empty never seen after data: drain not exercised");
    if (reset_lost <= 0) err("reset under traffic found no word in flight");
    $display("async_fifo cfg %0d (W %0d AW %0d SYNC_STAGES %0d, wr %0.2f ps rd %0.2f ps): ", CFG,
             W, AW, SYNC_STAGES, 2.0 * WR_HALF_PS, 2.0 * RD_HALF_PS,
             "%0d pushed, %0d popped, %0d dropped by reset, conservative full seen %0b",
             total_pushes, total_pops, reset_lost, seen_full_early);
    done = 1'b1;
  end

  // ---------------------------------------------------------------- watchdog
  always @(posedge wr_clk) begin
    wr_cycles++;
    if (wr_cycles == WATCHDOG_CYCLES && !done) begin
      err($sformatf(
          "watchdog: not done after %0d wr_clk cycles (phase %0d, %0d words held)",
          WATCHDOG_CYCLES,
          phase,
          model_q.size()
          ));
      done = 1'b1;
    end
  end

  // ---------------------------------------------------------------- drivers
  // Inputs change on the falling edge of their clock, from the outputs of the last rising edge.
  always @(negedge wr_clk) begin
    wr_data <= W'($urandom());
    if (!wr_rst_n || in_reset || !traffic_on || phase >= NPHASES) begin
      wr_en <= 1'b0;
    end else begin
      wr_en <= !wr_full && ($urandom_range(0, 99) < PW[phase]);
    end
  end

  always @(negedge rd_clk) begin
    if (!rd_rst_n || in_reset || !traffic_on) begin
      rd_en <= 1'b0;
    end else begin
      rd_en <= !rd_empty && ($urandom_range(0, 99) < PR[(phase<NPHASES)?phase : NPHASES-1]);
    end
  end

  // ---------------------------------------------------------------- write-side monitor
  // Runs at the rising edge, before the DUT's registers update: it sees the values of the last
  // edge (outputs) and the values being sampled now (inputs).
  always @(posedge wr_clk) begin
    longint true_now;
    last_wr_edge = $realtime;
    if (wr_rst_n && !in_reset) begin
      // the write side's view after the previous edge against the true level at that edge
      if (longint'(wr_level) < wr_true_snap) begin
        err($sformatf("wr_level %0d below the true level %0d", wr_level, wr_true_snap));
      end
      if (wr_full) begin
        seen_full = 1'b1;
        if (wr_true_snap < longint'(DEPTH)) seen_full_early = 1'b1;
      end
      if (wr_en) begin
        model_q.push_back(wr_data);
        push_time_q.push_back($realtime);
        pushes++;
        total_pushes++;
        true_now = pushes - pops;
        if (true_now > longint'(DEPTH)) begin
          err($sformatf("push accepted with %0d words stored (depth %0d)", true_now - 1, DEPTH));
        end
      end
      wr_true_snap = pushes - pops;
    end
  end

  // ---------------------------------------------------------------- read-side monitor
  always @(posedge rd_clk) begin
    longint  required;
    realtime ref_time;
    last_rd_edge = $realtime;
    rd_edge_q.push_back($realtime);
    if (rd_edge_q.size() > SYNC_STAGES + 3) void'(rd_edge_q.pop_front());
    if (rd_rst_n && !in_reset) begin
      // rd_level after the previous edge against the true level at that edge
      if (longint'(rd_level) > rd_true_snap) begin
        err($sformatf("rd_level %0d above the true level %0d", rd_level, rd_true_snap));
      end
      if (!rd_empty) begin
        if (model_q.size() == 0) begin
          err($sformatf("rd_empty low with no word stored (rd_data %0h)", rd_data));
        end else if (rd_data !== model_q[0]) begin
          err($sformatf(
              "rd_data %0h, expected oldest word %0h (%0d popped so far)", rd_data, model_q[0], pops
              ));
        end
      end else if (total_pushes > 0 && model_q.size() == 0) begin
        seen_empty_after_data = 1'b1;
      end
      // words pushed before the edge SYNC_STAGES + 2 rd_clk edges back must be visible now
      if (rd_edge_q.size() == SYNC_STAGES + 3) begin
        ref_time = rd_edge_q[0];
        while (push_time_q.size() > 0 && push_time_q[0] < ref_time) begin
          void'(push_time_q.pop_front());
          visible_due++;
        end
        required = visible_due - pops;
        if (required > 0 && rd_empty) begin
          err($sformatf(
              "rd_empty high %0d rd_clk edges after a push (%0d words due)",
              SYNC_STAGES + 2,
              required
              ));
        end
        if (longint'(rd_level) < required) begin
          err($sformatf(
              "rd_level %0d, but %0d words were written more than %0d edges ago",
              rd_level,
              required,
              SYNC_STAGES + 2
              ));
        end
      end
      if (rd_en && model_q.size() > 0) begin
        void'(model_q.pop_front());
        pops++;
        total_pops++;
      end
      rd_true_snap = pushes - pops;
    end
  end

  // ---------------------------------------------------------------- registered outputs
  // Write-side outputs may change only at a wr_clk rising edge (or by reset), read-side outputs
  // only at a rd_clk rising edge (or by reset).
  always @(wr_full or wr_level) begin
    if ($realtime > 0 && wr_rst_n && !in_reset && $realtime != last_wr_edge) begin
      err($sformatf("write-side output changed at %0t, away from a wr_clk edge", $realtime));
    end
  end

  always @(rd_data or rd_empty or rd_level) begin
    if ($realtime > 0 && rd_rst_n && !in_reset && $realtime != last_rd_edge) begin
      err($sformatf("read-side output changed at %0t, away from a rd_clk edge", $realtime));
    end
  end

  // ---------------------------------------------------------------- asynchronous reset
  // Each side's outputs take their reset values as soon as its reset falls, without a clock edge.
  always @(negedge wr_rst_n) begin
    #1;
    if (wr_full !== 1'b0 || wr_level !== '0) begin
      err($sformatf(
          "1 ps after wr_rst_n fell: wr_full %b wr_level %0d, expected 0 and 0", wr_full, wr_level
          ));
    end
  end

  always @(negedge rd_rst_n) begin
    #1;
    if (rd_empty !== 1'b1 || rd_level !== '0) begin
      err($sformatf(
          "1 ps after rd_rst_n fell: rd_empty %b rd_level %0d, expected 1 and 0", rd_empty, rd_level
          ));
    end
  end

endmodule
