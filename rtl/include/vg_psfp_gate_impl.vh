// Stream gate implementation constants (doc/uarch/psfp.rst, "Stream gates"): list entry
// layout, interval and cycle limits, the resolver lead, the sequencer job length.
// Included inside each module that uses it (no include guard: localparams are module scope).
// List entry word (64 bits).
localparam integer VG_PSG_ENT_W        = 64;
localparam integer VG_PSG_ENT_STATE    = 0;   // gate state, 1 open
localparam integer VG_PSG_ENT_IPV_V    = 1;   // IPV not null
localparam integer VG_PSG_ENT_IPV_LSB  = 2;   // [4:2] IPV
localparam integer VG_PSG_ENT_OCT_V    = 5;   // the entry has an IntervalOctetMax
localparam integer VG_PSG_ENT_IVL_LSB  = 6;   // [35:6] TimeInterval, ns
localparam integer VG_PSG_ENT_OCT_LSB  = 36;  // [63:36] IntervalOctetMax, octets
localparam integer VG_PSG_OCT_W        = 28;
// Shortest TimeInterval and cycle time accepted, ns (covers the prefetch of every gate).
localparam [31:0]  VG_PSFP_GCL_MIN_NS  = 32'd256;
// Durations and ns fields are below 10^9.
localparam [31:0]  VG_PSG_NS_LIMIT     = 32'd1000000000;
// Lead of a resolved start time over the time at the start of its resolution, ns.
localparam integer VG_PSFP_GCL_LEAD_NS = 8192;
