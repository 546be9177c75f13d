// Per-stream filtering and policing implementation constants (unit page
// doc/uarch/psfp.rst). Localparams only, no header guard: every psfp module that includes it
// gets its own copy.
localparam integer VG_PSFP_GATE_LAT     = 2;   // gate query or charge to its answer, cycles
localparam integer VG_PSFP_HDR_LAT      = 9;   // word 1 on rxm_* to the start result registers
localparam integer VG_PSFP_EOF_LAT      = 9;   // eof word on rxm_* to the end result registers
localparam integer VG_PSFP_HANDLE_W     = 16;  // stream handle
localparam integer VG_PSFP_SDU_W        = 14;  // maximum SDU size field
localparam integer VG_PSFP_SDU_HDR      = 16;  // DA, SA and FCS octets outside the SDU
localparam integer VG_PSFP_SDU_TAG      = 4;   // VLAN tag octets outside the SDU
// Identification entry TAG field (IEEE 802.1CB tagged, priority, all).
localparam [1:0]   VG_PSFP_TAG_NONE     = 2'd0; // matches no frame
localparam [1:0]   VG_PSFP_TAG_TAGGED   = 2'd1; // tagged with this VID (not 0)
localparam [1:0]   VG_PSFP_TAG_PRIO     = 2'd2; // untagged or VID 0
localparam [1:0]   VG_PSFP_TAG_ALL      = 2'd3; // VID ignored
// Meter arithmetic (doc/uarch/psfp.rst, "Meter arithmetic").
localparam integer VG_PSFP_RATE_M_W     = 16;  // rate mantissa
localparam integer VG_PSFP_RATE_S_W     = 5;   // rate shift
localparam integer VG_PSFP_BURST_W      = 23;  // CBS, EBS in octets
localparam integer VG_PSFP_BKT_W        = 32;  // bucket, 1/256 octet units
localparam integer VG_PSFP_BKT_FRAC     = 8;   // fraction bits of a bucket
localparam integer VG_PSFP_TIME_W       = 64;  // meter time, ns
localparam integer VG_PSFP_ELAPSED_W    = 30;  // elapsed time limit 2^30 - 1 ns
localparam integer VG_PSFP_NORM_W       = 16;  // normalized elapsed time
localparam integer VG_PSFP_NS_PER_S     = 1000000000;
