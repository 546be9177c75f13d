// Transmission selector implementation constants: time arithmetic, gate control list entry
// layout and operations, schedule limits, queue depths, guard-band octet counts and the
// conversion factors. doc/uarch/tsel.rst describes their use.
// Included inside each module that uses it (no include guard: localparams are module scope).
// PTP time: 48-bit seconds, 30-bit nanoseconds below 10^9.
localparam integer VG_TSEL_SEC_W = 48;
localparam integer VG_TSEL_NS_W = 30;
localparam [30:0] VG_TSEL_NS_PER_S = 31'd1000000000;
// Durations (cycle time, extension, interval, base ns) are below 10^9.
localparam [31:0] VG_TSEL_NS_LIMIT = 32'd1000000000;
// Saturated time differences: 31 bits, all ones = at least 2^31 - 1 ns.
localparam integer VG_TSEL_DT_W = 31;
// Shortest cycle time accepted, ns.
localparam [31:0] VG_TSEL_MIN_CYCLE_NS = 32'd128;
// Lead of a resolved start time over the time of its request, ns.
localparam [29:0] VG_TSEL_LEAD_NS = 30'd8192;
// Entry word of a list bank (128 bits).
localparam integer VG_TSEL_ENT_W = 128;
localparam integer VG_TSEL_ENT_GATES_LSB = 0;  // [7:0] gate states
localparam integer VG_TSEL_ENT_OP_LSB = 8;  // [9:8] operation
localparam integer VG_TSEL_ENT_IVL_LSB = 16;  // [45:16] interval, ns
localparam integer VG_TSEL_ENT_END_LSB = 48;  // [77:48] end offset in the cycle, ns
localparam integer VG_TSEL_ENT_START_LSB = 80;  // [109:80] start offset in the cycle, ns
// Entry operations.
localparam [1:0] VG_TSEL_OP_SET = 2'd0;
localparam [1:0] VG_TSEL_OP_HOLD = 2'd1;  // Set-And-Hold-MAC
localparam [1:0] VG_TSEL_OP_RELEASE = 2'd2;  // Set-And-Release-MAC
// Entry queue of list execute (places; a read brings two entries).
localparam integer VG_TSEL_EQ_DEPTH = 8;
// Cycles a register access to a list bank waits before it takes the port from the prefetch.
localparam [2:0] VG_TSEL_SW_WAIT = 3'd4;
// Context FIFO: frames granted and not finished, per read context.
localparam integer VG_TSEL_CTXQ_AW = 3;
localparam integer VG_TSEL_CTXQ_DEPTH = 8;
// Guard band: line octets of a frame beyond its length without FCS (FCS 4, preamble and SFD
// 8, IPG 12), the shortest frame without FCS, octets beyond a length with FCS, a minimum
// fragment on the line, and the longest delay of an express start by a preemptable mPacket.
localparam [13:0] VG_TSEL_GB_OVH_OCT = 14'd24;
localparam [13:0] VG_TSEL_GB_MIN_LEN = 14'd60;
localparam [13:0] VG_TSEL_GB_OVH_FCS_OCT = 14'd20;
localparam [13:0] VG_TSEL_GB_MINFRAG_OCT = 14'd84;
localparam [13:0] VG_TSEL_GB_PRE_WAIT_OCT = 14'd152;
// Guard-band octet counts and times: 18-bit octets, 20-bit ns (about 1 ms).
localparam integer VG_TSEL_GB_OCT_W = 18;
localparam integer VG_TSEL_GB_NS_W = 20;
// Cycles the guard-band results are not used after a grant or map change (inputs to result:
// four edges).
localparam [2:0] VG_TSEL_GB_SETTLE = 3'd6;
// Cycles the results are not used after the first gated cycle after a gap (which is masked
// too): the stage registers are refilled from the inputs of that cycle, head length to result
// four edges.
localparam [2:0] VG_TSEL_GB_GAP_SETTLE = 3'd3;
// Credit: 24 integer bits (signed) and 16 fraction bits.
localparam integer VG_TSEL_CR_W = 40;
localparam integer VG_TSEL_CR_FRAC = 16;
localparam integer VG_TSEL_SLOPE_W = 23;
// Shaper reservation: line octets of frames granted and not yet charged (at most the context
// FIFO's eight records and one grant of at most 16383 + 255 octets each), and the head length
// of a frame not yet known (txq: all ones).
localparam integer VG_TSEL_CBS_RES_W = 18;
localparam [13:0] VG_TSEL_LEN_UNKNOWN = 14'h3fff;
