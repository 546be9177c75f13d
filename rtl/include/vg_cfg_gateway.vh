// Gateway configuration (main): 10/25G, 128-bit host bus, 64 KB TX and RX buffers, eight
// classes, 256 GCL entries, four credit-based shapers.
// Included inside each module that uses it (no include guard: localparams are module scope).
localparam integer VG_GW_HOST_DW      = 128;
localparam integer VG_GW_NUM_CLASSES  = 8;
localparam integer VG_GW_TX_BUF_BYTES = 65536;
localparam integer VG_GW_RX_BUF_BYTES = 65536;
localparam integer VG_GW_GCL_ENTRIES  = 256;
localparam integer VG_GW_NUM_CBS      = 4;
localparam integer VG_GW_HAS_25G      = 1;
localparam integer VG_GW_HAS_FEC      = 1;  // BASE-R FEC (IEEE 802.3 Clause 74)
localparam integer VG_GW_TXQ_HFIFO_AW = 4;  // TX host FIFO 2**4 beats (doc/uarch/txq.rst)
localparam integer VG_GW_RXC_CMD_DEPTH = 4;  // RX write-context command FIFOs (doc/uarch/rxcls.rst)
localparam integer VG_GW_RXC_BEAT_FIFO_AW = 4;  // RX core-to-host beat FIFO 2**4 beats
localparam integer VG_GW_RXC_INFO_FIFO_AW = 3;  // RX core-to-host frame information FIFO 2**3
localparam integer VG_GW_PSFP_SID_ENTRIES = 32;  // stream identification entries (doc/uarch/psfp.rst)
localparam integer VG_GW_PSFP_FILTERS     = 32;  // stream filters
localparam integer VG_GW_PSFP_GATES       = 8;  // stream gates
localparam integer VG_GW_PSFP_GCL_ENTRIES = 16;  // entries of each stream gate's list
localparam integer VG_GW_PSFP_METERS      = 16;  // flow meters
