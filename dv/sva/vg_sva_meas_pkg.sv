// Figures that bound checkers measure for the tests that print them (METRIC lines): a checker
// writes them, a test reads them at its end. One bench holds one block, so each figure is one
// variable. ptx_ts_*: the TX timestamp record checker (vg_pcs_tx_tsdly_sva);
// rxc_cmd_*: the RX classifier command FIFO checker (vg_rxcls_cmd_sva).
package vg_sva_meas_pkg;
  int ptx_ts_recs = 0;            // records taken from the return
  int ptx_ts_ret_max = -1;        // worst return, core edges from the pop to the record's take
  int ptx_ts_ret_min = 1000;      // best return, the same measure
  int ptx_ts_depth_max = -1;      // highest write-side FIFO level a marked block found
  int ptx_ts_presented = 0;       // records presented on ts_valid and checked for their time
  int ptx_ts_pop_gap_min = 1000;  // fewest core edges between two marked pops
  // RX classifier command FIFOs (vg_rxcls_cmd_sva): level of each write context (0 express,
  // 1 preemptable) as of the last edge, the highest level of each and of both together.
  int rxc_cmd_level[2] = '{0, 0};
  int rxc_cmd_level_max[2] = '{0, 0};
  int rxc_cmd_sum_max = 0;
  int rxc_cmd_pushes = 0;
  // Power transfer checker (vg_pwr_hs_sva): datapath resets that began or ended with pwr's
  // merge-event input register set.
  int pwr_mm_rst_hits = 0;
endpackage
