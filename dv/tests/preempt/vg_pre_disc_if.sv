// Probe of the discard after a link failure (vg_pre_test_link_disc.svh), bound into vg_tsn_mac
// by vg_pre_disc_bind.sv: the mPacket stream from the merge to the framer and the preemptable
// read-context stream, both wires of the top level (Unit-to-unit interfaces page, "Read-context
// word streams, txq to txmm" and "Merge to framer"). It counts clk_core edges. When the framer
// takes a one-word continuation ended with /E/ (txmm_sop, txmm_eop, txmm_cont, txmm_pmac and
// txmm_err with txmm_valid and txfr_ready: the aborting word of a suspended frame, TX MAC merge
// page, "Link failure") it opens a record; from the next edge on it counts the cycles with
// txfr_ready high, the cycles with ptx_col_en high (the line section's column enable, which
// paces the discard), the words taken from the preemptable context and the cycles in which
// that context presents no word, up to and including the edge at which the context's eof word
// is taken, which closes the record. Every closed record is queued for the test. It only reads
// design signals.
interface vg_pre_disc_if (
    input logic clk_core,
    input logic rst_n,
    // mPacket stream, txmm to txfr
    input logic mp_valid,
    input logic mp_ready,
    input logic mp_sop,
    input logic mp_eop,
    input logic mp_cont,
    input logic mp_pmac,
    input logic mp_err,
    // column enable of the TX line section, pcs_tx
    input logic col_en,
    // preemptable read-context stream, txq to txmm
    input logic pre_valid,
    input logic pre_ready,
    input logic pre_eof
);
  timeunit 1ps; timeprecision 1fs;
  typedef struct {
    longint  abort_edge;  // edge at which the framer took the aborting word
    longint  eof_edge;    // edge at which the context's eof word was taken
    realtime abort_t;
    realtime eof_t;
    int      ready_cycles;  // cycles with txfr_ready high, after the aborting word
    int      col_cycles;    // cycles with ptx_col_en high in that window
    int      words;         // words taken from the preemptable context in that window
    int      gaps;          // cycles in that window with txq_pre_valid low
  } rec_t;

  longint edges;
  bit     open;
  rec_t   cur;
  rec_t   done_q[$];
  int     n_abort_words;  // aborting words seen (also one taken while a record is open)

  initial begin
    edges = 0;
    open = 1'b0;
    n_abort_words = 0;
  end

  always @(posedge clk_core) begin
    edges = edges + 1;
    if (rst_n !== 1'b1) begin
      open = 1'b0;
    end else begin
      if (open) begin
        if (mp_ready === 1'b1) cur.ready_cycles++;
        if (col_en === 1'b1) cur.col_cycles++;
        if (pre_valid !== 1'b1) cur.gaps++;
        if (pre_valid === 1'b1 && pre_ready === 1'b1) begin
          cur.words++;
          if (pre_eof === 1'b1) begin
            cur.eof_edge = edges;
            cur.eof_t = $realtime;
            done_q.push_back(cur);
            open = 1'b0;
          end
        end
      end
      if (mp_valid === 1'b1 && mp_ready === 1'b1 && mp_sop === 1'b1 && mp_eop === 1'b1 &&
          mp_cont === 1'b1 && mp_pmac === 1'b1 && mp_err === 1'b1) begin
        n_abort_words++;
        if (!open) begin
          open = 1'b1;
          cur.abort_edge = edges;
          cur.abort_t = $realtime;
          cur.ready_cycles = 0;
          cur.col_cycles = 0;
          cur.words = 0;
          cur.gaps = 0;
        end
      end
    end
  end
endinterface
