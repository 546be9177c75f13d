// vg_psfp_sid: stream identification table compare (IEEE 802.1CB null stream identification
// and source MAC and VLAN stream identification), every entry in parallel.
//
// Function: entry i matches when VALID, its address equals the frame's destination address
// (TYPE 0) or source address (TYPE 1), and by TAG: 1 vlan_tagged with a VID other than 0 equal to
// the entry's; 2 untagged or VID 0; 3 any frame; 0 no frame. The lowest matching index gives
// the stream handle; no match gives hit 0.
// Latency: combinational (the h0 stage of vg_psfp registers the inputs and the result).
// Handshakes: none.
module vg_psfp_sid #(
  parameter integer ENTRIES = 32
) (
  // Table (staging layout, three words per entry)
  input  wire [ENTRIES*96-1:0] sid_tab,
  // Frame fields
  input  wire [          47:0] da,
  input  wire [          47:0] sa,
  input  wire                  vlan_tagged,
  input  wire [          11:0] vid,
  // Result
  output wire                  hit,
  output wire [          15:0] handle
);

  `include "vg_regmap.vh"
  `include "vg_psfp_impl.vh"

  generate
    if (ENTRIES < 1 || ENTRIES > 32) begin : g_check_entries
      vg_param_error_psfp_sid_entries u_param_error ();
    end
  endgenerate

  wire [ENTRIES-1:0] match;
  wire [ENTRIES-1:0] first;
  wire [ENTRIES-1:0] lower;
  wire               vid_zero;

  assign vid_zero = !vlan_tagged || (vid == 12'd0);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_ent
      wire [31:0] w0;
      wire [31:0] w1;
      wire [47:0] addr;
      wire [ 1:0] tag;
      wire        addr_eq;
      reg         tag_ok;

      assign w0      = sid_tab[e*96+:32];
      assign w1      = sid_tab[e*96+32+:32];
      assign addr    = {w1[15:0], w0};
      assign tag     = w1[VG_PSFP_SID_TAG_LSB+:2];
      assign addr_eq = addr == (w1[VG_PSFP_SID_TYPE] ? sa : da);

      always @* begin
        case (tag)
          VG_PSFP_TAG_TAGGED: tag_ok = !vid_zero && (vid == sid_tab[e*96+64+:12]);
          VG_PSFP_TAG_PRIO:   tag_ok = vid_zero;
          VG_PSFP_TAG_ALL:    tag_ok = 1'b1;
          default:            tag_ok = 1'b0;
        endcase
      end

      assign match[e] = w1[VG_PSFP_SID_VALID] && addr_eq && tag_ok;
    end
  endgenerate

  // Lowest index wins: a prefix OR in log2(ENTRIES) levels marks every entry above a match,
  // the one-hot first match drives an AND-OR multiplexer of the handles.
  reg     [ENTRIES-1:0] pre;
  integer               s;
  always @* begin
    pre = match;
    for (s = 1; s < ENTRIES; s = s * 2) begin
      pre = pre | (pre << s);
    end
  end

  assign lower = pre << 1;
  assign first = match & ~lower;
  assign hit   = |match;

  reg     [15:0] handle_sel;
  integer        k;
  always @* begin
    handle_sel = 16'd0;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      handle_sel = handle_sel | ({16{first[k]}} & sid_tab[k*96+64+VG_PSFP_SID_HANDLE_LSB+:16]);
    end
  end

  assign handle = handle_sel;

endmodule
