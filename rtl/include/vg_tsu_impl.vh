// Implementation constants of the time-stamp unit (tsu): fixed-point formats, nominal
// periods and the latency constants derived in doc/uarch/tsu.rst ("TX egress estimate",
// "TX completions", "RX timestamps").
// Included inside each module that uses it (no include guard: localparams are module scope).
localparam integer VG_TSU_SEC_W      = 48;
localparam integer VG_TSU_NS_W       = 30;
localparam integer VG_TSU_FRAC_W     = 32; // clock fraction, 2^-32 ns
localparam integer VG_TSU_FNS_W      = 16; // fraction carried with times and delays
localparam integer VG_TSU_NF_W       = VG_TSU_NS_W + VG_TSU_FNS_W; // {ns, fns}
localparam integer VG_TSU_DW         = 40; // signed delay, ns with 16 fraction bits
localparam [31:0]  VG_TSU_NS_PER_S   = 32'd1_000_000_000;
// 10^9 ns with 16 fraction bits, and its negative, as 48-bit signed constants.
localparam [47:0]  VG_TSU_S_NF       = 48'd65_536_000_000_000;
localparam [47:0]  VG_TSU_MS_NF      = 48'hffff_ffff_ffff - 48'd65_536_000_000_000 + 48'd1;
// Nominal periods, ns with 16 fraction bits: core cycle 2.56 ns, block time 2.56 / 6.4 ns.
localparam [39:0]  VG_TSU_TC_Q16     = 40'd167_772;
localparam [39:0]  VG_TSU_TB25_Q16   = 40'd167_772;
localparam [39:0]  VG_TSU_TB10_Q16   = 40'd419_430;
// With BASE-R FEC the blocks of one FEC block are 65 UI apart and block 0 comes 97 UI after
// block 31 (the parity word): 65 UI and the extra 32 UI, at 25G (2.56 x 65/66 ns, 2.56 x
// 32/66 ns) and at 10G (2.5 times each), rounded.
localparam [39:0]  VG_TSU_TB25F_Q16  = 40'd165_230;
localparam [39:0]  VG_TSU_TB10F_Q16  = 40'd413_075;
localparam [39:0]  VG_TSU_FB25_Q16   = 40'd81_344;
localparam [39:0]  VG_TSU_FB10_Q16   = 40'd203_360;
// Unit interval at 25G, 2.56/66 ns, in 2^-24 ns (650752.62 rounded); 10G is 2.5 times it.
localparam [19:0]  VG_TSU_UI25_Q24   = 20'd650_753;
// Half a core cycle, 1.28 ns, in 2^-24 ns (21474836.48 rounded).
localparam [24:0]  VG_TSU_HTC_Q24    = 25'd21_474_836;
// TX: clk_tx_pma edges from the pop edge to the SerDes taking the word (P1, then the take).
localparam integer VG_TSU_TX_PMA_EDGES = 2;
// TX estimate: half core cycles from the time of the sampling cycle back to the reference.
// 25G, free sample: the level cut, 3 cycles before the start of the cycle of ptx_fifo_level.
// 10G: the last pop the level shows, 3.5 cycles before the start of the cycle in which it
// shows (+-T_c/2), plus its age in cycles.
localparam integer VG_TSU_TX_H_FREE = 6;
localparam integer VG_TSU_TX_H_POP  = 7;
// TX estimate: unit intervals from the reference to the first uncounted pop (of the active
// speed). Free sample: half a PMA period, 32 UI, and 32 more when k = n (the slot-32 edge
// before that pop may lie on either side of the cut). Pop reference: one PMA period, and one
// more when k = n (the edge after the reference is then the empty slot 32).
localparam [13:0]  VG_TSU_CUT_UI_FREE   = 14'd32;
localparam [13:0]  VG_TSU_EDGE_UI_FREE  = 14'd32;
localparam [13:0]  VG_TSU_CUT_UI_POP    = 14'd64;
localparam [13:0]  VG_TSU_EDGE_UI_POP   = 14'd64;
// TX two-step: pcs_tx presents each phase record (ptx_ts_valid) exactly this many core cycles
// plus two after the first core edge that follows the marked block's pop edge (its Gray-coded
// pop count through two synchronizer flops, then this many cycles, then the output register).
// It exceeds the return's worst latency (about 30 cycles, PCS transmit page). The pop edge is
// then VG_TSU_TX_REC_CYC + 2.5 core cycles before the start of the record cycle (+-T_c/2).
localparam integer VG_TSU_TX_REC_CYC = 40;
localparam integer VG_TSU_TX_H_REC   = 2 * VG_TSU_TX_REC_CYC + 5;
// TX: column enables from the PTP stage to the FIFO write, beyond the lead: txfr_xgd to S0,
// S0 to S1, S1 to the write.
localparam integer VG_TSU_TX_PUSH_ENS = 3;
// TX: cycles between the estimate's input sample and its output register.
localparam integer VG_TSU_EST_STAGES = 6;
// RX: clk_rx_pma periods from the R0 edge of the block's first word to the edge at which the
// rate adapter's start sequence steps: R0 to the completing word 1, pcs_rx 7, rxra W0..W2
// and the step 4: 12. One more when the block precedes the empty slot.
localparam integer VG_TSU_RX_PMA_EDGES = 12;
// RX: half core cycles from that step to the start of the cycle counted as its FIFO delay 0,
// on average: half a cycle to the first synchronizer edge, two more edges (2.5 T_c).
localparam integer VG_TSU_RX_SYNC_HALF = 5;
localparam [6:0]   VG_TSU_RX_EMPTY_PH0 = 7'd61;
localparam [6:0]   VG_TSU_RX_EMPTY_PH1 = 7'd62;
localparam [6:0]   VG_TSU_RX_PH_PREV   = 7'd63; // first bit one more word back (phase -1)
// RX with BASE-R FEC on (doc/uarch/fec.rst, "Timestamps"): count = 64 x 72 + 33 - code, 72 the
// PMA edges from the decoder's R0 (word holding FEC bit 64k) to t_e, 33 the code's offset.
localparam integer VG_TSU_RX_PMA_EDGES_FEC = 72;
localparam integer VG_TSU_RX_FEC_OFS  = 33;
// XGMII start control character.
localparam [7:0]   VG_TSU_XG_START   = 8'hfb;
// TX timestamp entries per MAC, order FIFOs, record time-out.
localparam integer VG_TSU_TX_ENTRIES = 8;
localparam integer VG_TSU_TX_EAW     = 3;
localparam integer VG_TSU_ORD_DEPTH  = 16;
localparam integer VG_TSU_REC_TIMEOUT = 1024;
// Completion FIFO: 2**AW entries.
localparam integer VG_TSU_CPL_AW     = 4;
// Capture: increments subtracted for the synchronizer (as a shift of the increment).
localparam integer VG_TSU_CAP_SHIFT  = 1;
