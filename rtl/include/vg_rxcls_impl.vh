// RX classifier and buffer implementation constants (unit page "RX classifier and buffer").
// Localparams only, no header guard: every rxcls module that includes it gets its own copy.
localparam integer VG_RXC_PAGE_LINES     = 8;  // lines per page
localparam integer VG_RXC_PAGE_LINES_W   = 3;  // log2 of the lines per page
localparam integer VG_RXC_HDR_LINE       = 0;  // header line index in a frame's first page
localparam integer VG_RXC_DELAY_STAGES   = 3;  // delay registers after s0 before the contexts
localparam integer VG_RXC_PSFP_STAGES    = 6;  // registers ahead of s0 for the psfp decisions
localparam integer VG_RXC_HDR_DEI        = 96; // header line: set DEI on the host (yellow frame)
localparam integer VG_RXC_DEI_BIT        = 116; // first data line: octet 14 bit 4, the TCI's DEI
// Command FIFO depth and core-to-host FIFO sizes: per configuration (vg_cfg_*.vh).
localparam integer VG_RXC_LF_DEPTH       = 6;  // egress line FIFO entries
localparam integer VG_RXC_RAM_LAT        = 3;  // arbitration cycle to registered RAM output
// Write context commands.
localparam integer VG_RXC_CMD_W          = 2;
localparam [1:0]   VG_RXC_CMD_LINE       = 2'd0; // data line write
localparam [1:0]   VG_RXC_CMD_EOF        = 2'd1; // last data line, then header line and link
localparam [1:0]   VG_RXC_CMD_RET        = 2'd2; // return a page chain
// Header line: host TUSER (status [15:0], timestamp [95:16]) in the low bits.
localparam integer VG_RXC_HDR_W          = 96;
// Multicast hash: CRC-32 as the FCS (reflected, polynomial 0xEDB88320, initial all ones,
// final inversion).
localparam [31:0]  VG_RXC_CRC_POLY_REFL  = 32'hedb88320;
localparam integer VG_RXC_HASH_W         = 8;
// Gateway and sensor-port buffer sizes.
localparam integer VG_RXC_BUF_LARGE      = 65536;
localparam integer VG_RXC_BUF_SMALL      = 4096;
localparam integer VG_RXC_LINE_W_LARGE   = 256;
localparam integer VG_RXC_LINE_W_SMALL   = 128;
