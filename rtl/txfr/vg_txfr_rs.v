// vg_txfr_rs: TX framer RS formation and lane alignment (stage S3, combinational output).
//
// Function: builds the frame-relative word of each slot (preamble word with /S/ and SFD/SMD,
// data, last word with FCS or mCRC or /E/ octets and /T/, the spill word of what passes lane
// 7, idles), then aligns it: with shift 0 the word goes out as it is, with shift 4 its lanes
// 0..3 go to lanes 4..7 and the hold register (lanes 4..7 of the previous word) to lanes 0..3.
// A preamble slot sets the shift to the mPacket's start lane. Flags an output word that is all
// idle (the fault stage vg_txfr_fault replaces such words while remote fault is to be sent).
// Marks the /S/ word of a timestamped frame.
// Latency: the word is combinational from the S2 token; the caller registers it (the output
// register, or the hold register on adv). The spill, hold and shift registers load on adv.
// Handshakes: none. Hazard: the scheduler's end-position rule keeps frame octets out of the
// lanes that a shift change drops or fills with idles (doc/uarch/txfr.rst).
module vg_txfr_rs (
  // Clock, datapath reset and slot enable
  input  wire        clk,
  input  wire        rst_n,
  input  wire        adv,
  // S2 token and CRC
  input  wire [ 1:0] s2_kind,
  input  wire [63:0] s2_data,
  input  wire [ 3:0] s2_nbytes,
  input  wire        s2_eop,
  input  wire        s2_final,
  input  wire        s2_err,
  input  wire        s2_shift,
  input  wire [ 7:0] s2_smd,
  input  wire        s2_cont,
  input  wire [ 7:0] s2_fcnt,
  input  wire        s2_tsmark,
  input  wire [31:0] crc_s2,
  // Output word of this slot, its all-idle flag and its timestamp mark
  output reg  [63:0] out_d,
  output reg  [ 7:0] out_c,
  output wire        out_idle,
  output wire        out_mark
);
  `include "vg_xgmii.vh"
  `include "vg_tx_impl.vh"

  reg     [ 63:0] spill_d_q;
  reg     [  7:0] spill_c_q;
  reg             spill_v_q;
  reg     [ 31:0] hold_d_q;
  reg     [  3:0] hold_c_q;
  reg             shift_q;

  wire            is_pre = (s2_kind == VG_TXFR_KIND_PRE);
  wire            is_data = (s2_kind == VG_TXFR_KIND_DATA);
  wire            is_last = is_data && s2_eop;
  wire    [ 31:0] fcs = ~crc_s2 ^ (s2_final ? 32'd0 : VG_TX_MCRC_MASK);

  // Last word: 16 lanes = data 0..k-1, four FCS/E octets, /T/, idles.
  reg     [127:0] tail_d;
  reg     [ 15:0] tail_c;
  integer         ln;
  integer         rel;

  always @* begin
    tail_d = {16{VG_XG_IDLE}};
    tail_c = 16'hffff;
    for (ln = 0; ln < 16; ln = ln + 1) begin
      rel = ln - {28'd0, s2_nbytes};
      if (ln < 8 && ln < s2_nbytes) begin
        tail_d[ln*8+:8] = s2_data[ln*8+:8];
        tail_c[ln]      = 1'b0;
      end else if (rel >= 0 && rel < VG_TXFR_TAIL_OCT) begin
        tail_d[ln*8+:8] = s2_err ? VG_XG_ERROR : fcs[rel*8+:8];
        tail_c[ln]      = s2_err;
      end else if (rel == VG_TXFR_TAIL_OCT) begin
        tail_d[ln*8+:8] = VG_XG_TERM;
        tail_c[ln]      = 1'b1;
      end
    end
  end

  // Preamble word: /S/, 0x55 x6, SFD/SMD; continuation: /S/, 0x55 x5, SMD-C, frag_count.
  wire [63:0] pre_d = s2_cont ? {s2_fcnt, s2_smd, {5{VG_XG_PREAMBLE}}, VG_XG_START} :
                                {s2_smd, {6{VG_XG_PREAMBLE}}, VG_XG_START};

  // Frame-relative word of this slot.
  reg [63:0] cur_d;
  reg [7:0] cur_c;
  always @* begin
    cur_d = VG_XG_IDLE_WORD_D;
    cur_c = VG_XG_IDLE_WORD_C;
    if (is_pre) begin
      cur_d = pre_d;
      cur_c = 8'h01;
    end else if (is_last) begin
      cur_d = tail_d[63:0];
      cur_c = tail_c[7:0];
    end else if (is_data) begin
      cur_d = s2_data;
      cur_c = 8'h00;
    end else if (spill_v_q) begin
      cur_d = spill_d_q;
      cur_c = spill_c_q;
    end
  end

  // Alignment buffer.
  wire eff_shift = is_pre ? s2_shift : shift_q;
  always @* begin
    if (eff_shift) begin
      out_d = {cur_d[31:0], hold_d_q};
      out_c = {cur_c[3:0], hold_c_q};
    end else begin
      out_d = cur_d;
      out_c = cur_c;
    end
  end

  // All eight lanes /I/: the only words the fault stage may replace.
  assign out_idle = (out_c == VG_XG_IDLE_WORD_C) && (out_d == VG_XG_IDLE_WORD_D);

  assign out_mark = is_pre && s2_tsmark;

  // Next state: a spill word follows a last word whose tail passes lane 7; the hold register
  // keeps lanes 4..7 of a shifted word, idles otherwise.
  wire        spill_v_d = is_last && (s2_nbytes >= 4'd4);
  wire        shift_en = adv && is_pre;
  wire [31:0] hold_d_d = eff_shift ? cur_d[63:32] : VG_TX_IDLE_COL_D;
  wire [ 3:0] hold_c_d = eff_shift ? cur_c[7:4] : VG_TX_IDLE_COL_C;
  wire        spill_en = adv && is_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_v_q <= 1'b0;
      hold_d_q  <= VG_TX_IDLE_COL_D;
      hold_c_q  <= VG_TX_IDLE_COL_C;
    end else if (adv) begin
      spill_v_q <= spill_v_d;
      hold_d_q  <= hold_d_d;
      hold_c_q  <= hold_c_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= 1'b0;
    end else if (shift_en) begin
      shift_q <= s2_shift;
    end
  end

  always @(posedge clk) begin
    if (spill_en) begin
      spill_d_q <= tail_d[127:64];
      spill_c_q <= tail_c[15:8];
    end
  end

endmodule
