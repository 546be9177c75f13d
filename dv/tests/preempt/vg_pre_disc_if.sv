// Probe of the link-failure end of a suspended preemptable frame (vg_pre_test_link_disc.svh),
// bound into vg_tsn_mac by vg_pre_disc_bind.sv: the mPacket stream from the merge to the framer,
// the preemptable read-context stream and the merge's one-cycle pulses to that context, all
// wires of the top level (Unit-to-unit interfaces page, "Read-context word streams, txq to
// txmm" and "Merge to framer"; TX MAC merge page, "Link failure"). It counts clk_core edges.
// A record opens in the first cycle in which the merge's output register holds a one-word
// continuation ended with /E/ (txmm_sop, txmm_eop, txmm_cont, txmm_pmac and txmm_err with
// txmm_valid, not held over from the cycle before: the aborting word of a suspended frame, just
// loaded). It notes txmm_pre_abort, txmm_pre_done and txmm_pre_ready of that cycle, the words
// of the frame taken from the context before it (from its sof transfer) and whether the
// frame's eof word had been taken. From the next cycle on it counts the cycles in which the
// context presents a word that is not a sof (a word of the ended frame) until it presents a
// sof, and closes the record when the eof word of that next frame is taken. It also keeps the
// merge's pace on the preemptable context: the largest excess, over any run of cycles since the
// last txmm_pre_drop, txmm_pre_ret or txmm_pre_abort, of words taken over cycles with txfr_ready
// high (the largest in each record's window, and over the whole run), and counts the abort
// pulses that fall outside the cycle of a just-loaded aborting word, and the drops. It only
// reads design signals.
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
    // preemptable read-context stream and the merge's pulses to that context
    input logic pre_valid,
    input logic pre_ready,
    input logic pre_sof,
    input logic pre_eof,
    input logic pre_abort,
    input logic pre_done,
    input logic pre_drop,
    input logic pre_ret
);
  timeunit 1ps; timeprecision 1fs;
  typedef struct {
    longint  load_edge;     // first cycle of the aborting word in the output register
    realtime load_t;
    bit      abort;         // txmm_pre_abort in that cycle
    bit      done;          // txmm_pre_done in that cycle
    bit      ready;         // txmm_pre_ready in that cycle
    bit      eof_taken;     // the frame's eof word had been taken before that cycle
    int      words;         // words of the frame taken from the context before that cycle
    int      stale_cycles;  // later cycles presenting a non-sof word before the next sof
    int      stale_xfers;   // of them, cycles in which the word was taken
    longint  sof_edge;      // first cycle presenting the next frame's sof
    longint  eof_edge;      // cycle in which that frame's eof word was taken
    int      pace_max;      // largest pace excess from the open to the close
  } rec_t;

  longint edges;
  bit     open;
  bit     seek_sof;
  rec_t   cur;
  rec_t   done_q[$];
  bit     mp_held;  // last cycle: the output register word was not taken
  bit     in_frame;  // preemptable context: a sof taken, its eof not yet
  int     frame_words;
  int     pace;
  int     pace_max_all;
  int     n_abort_words;  // aborting words loaded
  int     n_abort_pulses;
  int     n_abort_stray;  // pulses outside the cycle of a just-loaded aborting word
  int     n_drop;

  initial begin
    edges = 0;
    open = 1'b0;
    seek_sof = 1'b0;
    mp_held = 1'b0;
    in_frame = 1'b0;
    frame_words = 0;
    pace = 0;
    pace_max_all = 0;
    n_abort_words = 0;
    n_abort_pulses = 0;
    n_abort_stray = 0;
    n_drop = 0;
  end

  always @(posedge clk_core) begin
    bit abort_load;
    bit xfer;
    int s;
    edges = edges + 1;
    if (rst_n !== 1'b1) begin
      open = 1'b0;
      seek_sof = 1'b0;
      mp_held = 1'b0;
      in_frame = 1'b0;
      frame_words = 0;
      pace = 0;
    end else begin
      abort_load = (mp_valid === 1'b1 && mp_sop === 1'b1 && mp_eop === 1'b1 && mp_cont === 1'b1
                    && mp_pmac === 1'b1 && mp_err === 1'b1 && !mp_held);
      xfer = (pre_valid === 1'b1 && pre_ready === 1'b1);
      // Pace (the same cycle accounting as the interface page's rule).
      s = pace + (xfer ? 1 : 0);
      if (mp_ready === 1'b1 && s > 0) s = s - 1;
      if (s > pace_max_all) pace_max_all = s;
      if (open && s > cur.pace_max) cur.pace_max = s;
      pace = (pre_drop === 1'b1 || pre_ret === 1'b1 || pre_abort === 1'b1) ? 0 : s;
      if (pre_abort === 1'b1) begin
        n_abort_pulses++;
        if (!abort_load) n_abort_stray++;
      end
      if (pre_drop === 1'b1) n_drop++;
      // Words after the abort, up to the next frame's sof and eof.
      if (open) begin
        if (seek_sof) begin
          if (pre_valid === 1'b1 && pre_sof === 1'b1) begin
            seek_sof = 1'b0;
            cur.sof_edge = edges;
          end else if (pre_valid === 1'b1) begin
            cur.stale_cycles++;
            if (xfer) cur.stale_xfers++;
          end
        end
        if (!seek_sof && xfer && pre_eof === 1'b1) begin
          cur.eof_edge = edges;
          done_q.push_back(cur);
          open = 1'b0;
        end
      end
      if (abort_load) begin
        n_abort_words++;
        if (open) done_q.push_back(cur);  // a record left open (no next frame yet) is closed
        open = 1'b1;
        seek_sof = 1'b1;
        cur.load_edge = edges;
        cur.load_t = $realtime;
        cur.abort = (pre_abort === 1'b1);
        cur.done = (pre_done === 1'b1);
        cur.ready = (pre_ready === 1'b1);
        cur.eof_taken = !in_frame;
        cur.words = frame_words + (xfer ? 1 : 0);
        cur.stale_cycles = 0;
        cur.stale_xfers = 0;
        cur.sof_edge = -1;
        cur.eof_edge = -1;
        cur.pace_max = s;
      end
      // Frame state of the preemptable context from its transfers.
      if (xfer) begin
        if (pre_sof === 1'b1) frame_words = 1;
        else frame_words++;
        in_frame = (pre_eof !== 1'b1);
      end
      if (pre_abort === 1'b1 || pre_drop === 1'b1 || pre_ret === 1'b1) in_frame = 1'b0;
      mp_held = (mp_valid === 1'b1 && mp_ready !== 1'b1);
    end
  end

endinterface
