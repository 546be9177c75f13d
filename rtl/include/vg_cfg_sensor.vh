// Sensor-port configuration (smallest): 10G only, 64-bit host bus, 4 KB TX and RX buffers, one
// express and one preemptable class, 8 GCL entries, one credit-based shaper.
// Included inside each module that uses it (no include guard: localparams are module scope).
localparam integer VG_SP_HOST_DW      = 64;
localparam integer VG_SP_NUM_CLASSES  = 2;
localparam integer VG_SP_TX_BUF_BYTES = 4096;
localparam integer VG_SP_RX_BUF_BYTES = 4096;
localparam integer VG_SP_GCL_ENTRIES  = 8;
localparam integer VG_SP_NUM_CBS      = 1;
localparam integer VG_SP_HAS_25G      = 0;
localparam integer VG_SP_HAS_FEC      = 1;  // BASE-R FEC (IEEE 802.3 Clause 74)
localparam integer VG_SP_TXQ_HFIFO_AW = 3;  // TX host FIFO 2**3 beats (doc/uarch/txq.rst)
localparam integer VG_SP_RXC_CMD_DEPTH = 3;  // RX write-context command FIFOs (doc/uarch/rxcls.rst)
localparam integer VG_SP_RXC_BEAT_FIFO_AW = 3;  // RX core-to-host beat FIFO 2**3 beats
localparam integer VG_SP_RXC_INFO_FIFO_AW = 2;  // RX core-to-host frame information FIFO 2**2
localparam integer VG_SP_PSFP_SID_ENTRIES = 8;  // stream identification entries (doc/uarch/psfp.rst)
localparam integer VG_SP_PSFP_FILTERS     = 8;  // stream filters
localparam integer VG_SP_PSFP_GATES       = 2;  // stream gates
localparam integer VG_SP_PSFP_GCL_ENTRIES = 8;  // entries of each stream gate's list
localparam integer VG_SP_PSFP_METERS      = 4;  // flow meters
