// Bound checker of the TX timestamp record presentation (vg_pcs_tx_tsdly), written from the PCS
// transmit page ("Timestamp records", "Record presentation") and the interfaces page ("TX
// timestamps"). The PMA side steps a Gray-coded marked-pop count (mk_gray) at the edge that
// pops a marked block; each record that the return hands over (rec_valid, rec[23:21] = the
// count its block made) must be presented on ts_valid 42 core cycles after the first core edge
// that follows that pop edge (VG_TSU_TX_REC_CYC + 2), whatever the return took. The checker
// samples mk_gray on its own at every core edge, so E0, the first edge that sees a step, is the
// first core edge after the pop edge (the clocks are never edge-aligned here), and counts:
// - a_ret_in_slot: a record is taken at the latest VG_TSU_TX_REC_CYC + 1 edges after E0 (the
//   last edge at which it can enter the hold FIFO for its head to leave at the delay: the page
//   bounds the return below the delay, "about 30 cycles" by estimate);
// - a_ret_has_pop: every record's count was stepped by a pop no more than 255 edges earlier (a
//   record without a pop would be paired with the wrong block);
// - a_ts_at_slot: records are presented in the order taken, each in the cycle that begins 42
//   edges after its E0 (ts_valid is read at that cycle's closing edge, E0 + 43);
// - a_ts_has_rec: no ts_valid without a record taken before it.
// The figures (worst and best return, highest record depth, fewest edges between two marked
// pops) go to vg_sva_meas_pkg for the tests that print them.
module vg_pcs_tx_tsdly_sva (
  input logic        clk,
  input logic        rst_n,
  input logic [ 2:0] mk_gray,
  input logic        rec_valid,
  input logic [23:0] rec,
  input logic        ts_valid
);
  `include "vg_tsu_impl.vh"

  localparam int SLOT_LAST = VG_TSU_TX_REC_CYC + 1;
  localparam int PRESENT = VG_TSU_TX_REC_CYC + 3;

  longint   cyc = 0;
  logic [2:0] mk_prev;
  longint   pop_cyc[8];
  bit       pop_seen[8];
  longint   taken_q[$];
  longint   last_pop = -1;
  int       ret;
  bit       rec_ok;
  longint   ts_age;

  function automatic logic [2:0] gray2bin(logic [2:0] g);
    return {g[2], g[2] ^ g[1], g[2] ^ g[1] ^ g[0]};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mk_prev <= 3'd0;
      foreach (pop_seen[i]) pop_seen[i] <= 1'b0;
    end else begin
      cyc <= cyc + 1;
      mk_prev <= mk_gray;
      if (mk_gray != mk_prev) begin
        if (last_pop >= 0 && int'(cyc - last_pop) < vg_sva_meas_pkg::ptx_ts_pop_gap_min)
          vg_sva_meas_pkg::ptx_ts_pop_gap_min = int'(cyc - last_pop);
        last_pop <= cyc;
        pop_cyc[gray2bin(mk_gray)] <= cyc;
        pop_seen[gray2bin(mk_gray)] <= 1'b1;
      end
    end
  end

  // The checks of one edge, from the values sampled at it (immediate assertions in the clocked
  // block: the bookkeeping above and the checks read the same pre-edge values).
  always @(posedge clk) begin
    if (!rst_n) taken_q.delete();
    if (rst_n && rec_valid) begin
      rec_ok = pop_seen[rec[23:21]] && (cyc - pop_cyc[rec[23:21]] <= 255);
      a_ret_has_pop :
      assert (rec_ok)
      else $error("vg_pcs_tx_tsdly_sva: record of count %0d with no pop of it within 255 edges",
                  rec[23:21]);
      if (rec_ok) begin
        ret = int'(cyc - pop_cyc[rec[23:21]]);
        taken_q.push_back(pop_cyc[rec[23:21]]);
        vg_sva_meas_pkg::ptx_ts_recs++;
        if (ret > vg_sva_meas_pkg::ptx_ts_ret_max) vg_sva_meas_pkg::ptx_ts_ret_max = ret;
        if (ret < vg_sva_meas_pkg::ptx_ts_ret_min) vg_sva_meas_pkg::ptx_ts_ret_min = ret;
        if (int'(rec[20:15]) > vg_sva_meas_pkg::ptx_ts_depth_max)
          vg_sva_meas_pkg::ptx_ts_depth_max = int'(rec[20:15]);
        a_ret_in_slot :
        assert (ret <= SLOT_LAST)
        else $error("vg_pcs_tx_tsdly_sva: record taken %0d edges after its pop, past its slot (%0d)",
                    ret, SLOT_LAST);
      end
    end
    if (rst_n && ts_valid) begin
      a_ts_has_rec :
      assert (taken_q.size() > 0)
      else $error("vg_pcs_tx_tsdly_sva: ts_valid with no record taken");
      if (taken_q.size() > 0) begin
        ts_age = cyc - taken_q.pop_front();
        vg_sva_meas_pkg::ptx_ts_presented++;
        a_ts_at_slot :
        assert (ts_age == PRESENT)
        else $error("vg_pcs_tx_tsdly_sva: record presented %0d edges after its pop, expected %0d",
                    ts_age, PRESENT);
      end
    end
  end
endmodule
