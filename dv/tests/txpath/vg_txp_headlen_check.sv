// Check of the queue state from txq to tsel in the TX-path tests, on with +HEADLEN_CHECK
// (tx_sensor_headlen_10g). Interfaces page, "txq and tsel": txq_q_head_len is the length of the
// head frame, all ones only for a cut-through frame whose length is not yet known; TX queue page:
// all ones while the head is open or not loaded. A known head length therefore becomes all ones
// only when its frame leaves the head: taken by a grant of its class, or (a paused class) put
// behind a returned frame. In a test without flow control (no return), every change of queue
// q's head length from a known value to all ones must be matched by a grant of class q since
// the previous such change (a grant that finds the head not loaded takes it when it loads, so
// the grant may come cycles before the change). Sampled on clk_core (the txq registers change
// only on its gated edges); the datapath reset clears the counts.
module vg_txp_headlen_check #(
  parameter int NC = 8
) (
  input logic           clk,
  input logic           rst_n,
  input logic [NC*14-1:0] head_len,
  input logic           exp_grant,
  input logic [    2:0] exp_class,
  input logic           pre_grant,
  input logic [    2:0] pre_class
);
  localparam logic [13:0] UNKNOWN = 14'h3fff;
  bit          on = $test$plusargs("HEADLEN_CHECK");
  int          grants[NC];
  logic [13:0] prev[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NC; q++) begin
        grants[q] = 0;
        prev[q]   = UNKNOWN;
      end
    end else if (on) begin
      for (int q = 0; q < NC; q++) begin
        logic [13:0] cur;
        cur = head_len[q*14+:14];
        if (prev[q] != UNKNOWN && cur == UNKNOWN) begin
          a_head_len_known: assert (grants[q] > 0)
          else
            $error("vg_txp_headlen_check: queue %0d head length %0d unknown without a grant",
                   q, prev[q]);
          if (grants[q] > 0) grants[q]--;
        end
        prev[q] = cur;
      end
      if (exp_grant && int'(exp_class) < NC) grants[exp_class]++;
      if (pre_grant && int'(pre_class) < NC) grants[pre_class]++;
    end
  end
endmodule

bind vg_tsn_mac vg_txp_headlen_check #(
  .NC(NC)
) u_txp_headlen_check (
  .clk      (clk_core),
  .rst_n    (dp_rst_core_n),
  .head_len (txq_q_head_len),
  .exp_grant(tsel_exp_grant),
  .exp_class(tsel_exp_class),
  .pre_grant(tsel_pre_grant),
  .pre_class(tsel_pre_class)
);
