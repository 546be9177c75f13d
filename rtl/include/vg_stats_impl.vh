// Statistics unit implementation constants: RAM and FIFO sizes, operation kinds of the
// read-modify-write pipeline, and which counters add the event length (doc/uarch/stats.rst).
// The window offsets and counter numbers are in vg_regmap.vh.
// Included inside each module that uses it (no include guard: localparams are module scope).
localparam integer VG_SST_DEPTH      = 128; // words of each counter RAM (fakeregfile_128x64)
localparam integer VG_SST_IDX_W      = 7;
localparam integer VG_SST_CNT_W      = 64;
localparam integer VG_SST_A_SLOTS    = 32;  // counters of pipe A per direction
localparam integer VG_SST_TXB_SLOTS  = 16;  // counters of TX pipe B (window B 0..6, txq)
localparam integer VG_SST_RXB_SLOTS  = 64;  // counters of RX pipe B (window B 0..39)
// Window counters held by another pipe (doc/uarch/stats.rst, "Pipes"): TX window A counters
// 10..15 (txq) are TX pipe B counters 10..15; the per-class counters of window B from C_BASE
// on are pipe C counters (TX: class frames at c, PFC classes at CR + c; RX: PFC classes at c).
localparam [31:0]  VG_SC_TXA_IN_B       = 32'h0000_fc00;
localparam integer VG_SC_TXB_C_BASE     = 16;
localparam integer VG_SC_RXB_C_BASE     = 40;
localparam integer VG_SST_EV_W       = 41;  // event record: len, class, flags, vec
localparam integer VG_SST_SRC_DEPTH  = 8;   // source FIFO words
localparam integer VG_SST_MSK_DEPTH  = 4;   // mask FIFO words per pipe
// Quiet cycles before the idle flag rises (the quiet term already covers the decoders and
// emitters): the three read-modify-write pipe stages and the write-forwarding register have
// then written their last update.
localparam [2:0]   VG_SST_IDLE_CYCLES = 3'd4;
// Operation kinds at issue.
localparam [2:0]   VG_SOP_NONE       = 3'd0;
localparam [2:0]   VG_SOP_ADD        = 3'd1; // event update: add the addend
localparam [2:0]   VG_SOP_READ       = 3'd2; // software read of the live word (clear if COR)
localparam [2:0]   VG_SOP_WRITE      = 3'd3; // software write of the live word
localparam [2:0]   VG_SOP_CLEAR      = 3'd4; // clear sweep: write zero
localparam [2:0]   VG_SOP_COPY       = 3'd5; // snapshot sweep: copy only
localparam [2:0]   VG_SOP_READ_SNAP  = 3'd6; // software read of the snapshot word
localparam [31:0]  VG_SC_TXA_DEFINED    = 32'h00ff_ffff;
localparam [31:0]  VG_SC_TXA_LEN        = 32'h0000_000a; // octet counters add the length
localparam [31:0]  VG_SC_RXA_DEFINED    = 32'h0fff_ffff;
localparam [31:0]  VG_SC_RXA_LEN        = 32'h0000_001a;
localparam [63:0]  VG_SC_TXB_LEN        = 64'h0;
localparam [63:0]  VG_SC_RXB_LEN        = 64'h0000_0000_ff00_0000;
