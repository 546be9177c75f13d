// vg_pcs_tx_enc: 64b/66b encoder and transmit state machine (IEEE 802.3 Clause 49), clk_core.
//
// Function: S0 classifies each lane of the internal XGMII word (data, 7-bit control code, /S/,
// /T/, ordered-set control, invalid); S1 decides the block format (one-hot) and its T_TYPE; S2
// runs the transmit state machine and forms the 66-bit block, which is the error block EBLOCK_T
// whenever the machine enters TX_E. Also tracks whether a frame is open after each block (for
// idle insertion on the PMA side) and carries the timestamp marker.
// Latency: every stage loads only on its copy of the column enable (col_en_s0..s2, equal in
// every cycle; lockstep with the TX line section). The input word is the framer's output
// register through one select level (the framer's fault stage), so S0 has no input register:
// a word present in a column-enable cycle is classified into S0 at the edge ending that cycle,
// reaches S1 at the next column-enable edge, and S2's block (combinational) is written into the
// FIFO at the one after. Each stage has a valid bit
// that is low after reset.
// Handshakes: none; blk_valid marks the block on blk, to be written at this cycle's column
// enable; blk_in_frame and blk_mark belong to it.
module vg_pcs_tx_enc (
  // Clock and datapath reset
  input  wire        clk,
  input  wire        rst_n,
  // TX line section: one registered copy of the column enable per stage (all equal); the word
  // comes from the framer's output register
  input  wire        col_en_s0,
  input  wire        col_en_s1,
  input  wire        col_en_s2,
  input  wire [63:0] xgd,
  input  wire [ 7:0] xgc,
  input  wire        ts_mark,
  // Encoded block (S2, combinational: the FIFO write data)
  output wire        blk_valid,
  output wire [65:0] blk,
  output wire        blk_in_frame,
  output wire        blk_mark,
  // One-cycle pulse (registered): S2 sent an error block
  output wire        err_ev
);

  `include "vg_pcs.vh"
  `include "vg_xgmii.vh"
  `include "vg_pcs_impl.vh"

  // The payload select and the field layouts below assume these encodings.
  generate
    if ((VG_PCS_FMT_N != 16) || (VG_PCS_FMT_T0 + 8 != VG_PCS_FMT_N) ||
        (VG_PCS_ST_W != 3) || (VG_PCS_TY_W != 3)) begin : g_check_fmt
      vg_param_error_pcs_tx_enc_fmt u_param_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // S0: lane classification of the framer's registered word
  // ---------------------------------------------------------------------------------------------
  reg [ 7:0] cl_data;  // data octet
  reg [ 7:0] cl_ctl7;  // control with a 7-bit code (/I/, /E/, reserved0..5)
  reg [ 7:0] cl_err;  // /E/
  reg [ 1:0] cl_start;  // /S/ in lanes 0 and 4
  reg [ 7:0] cl_term;  // /T/
  reg [ 1:0] cl_oset;  // /Q/ or signal ordered-set control in lanes 0 and 4
  reg [55:0] cl_code7;  // 7-bit code of each lane
  reg [ 7:0] cl_ocode;  // O codes of lanes 0 and 4

  always @* begin : p_classify
    integer k;
    for (k = 0; k < 8; k = k + 1) begin
      cl_data[k]        = !xgc[k];
      cl_ctl7[k]        = 1'b0;
      cl_err[k]         = 1'b0;
      cl_term[k]        = 1'b0;
      cl_code7[7*k+:7]  = VG_PCS_CC_IDLE;
      if (xgc[k]) begin
        case (xgd[8*k+:8])
          VG_XG_IDLE: begin
            cl_ctl7[k] = 1'b1;
          end
          VG_XG_ERROR: begin
            cl_ctl7[k]       = 1'b1;
            cl_err[k]        = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_ERROR;
          end
          VG_XG_RES0: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES0;
          end
          VG_XG_RES1: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES1;
          end
          VG_XG_RES2: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES2;
          end
          VG_XG_RES3: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES3;
          end
          VG_XG_RES4: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES4;
          end
          VG_XG_RES5: begin
            cl_ctl7[k]       = 1'b1;
            cl_code7[7*k+:7] = VG_PCS_CC_RES5;
          end
          VG_XG_TERM: cl_term[k] = 1'b1;
          default:    ;
        endcase
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      cl_start[k] = xgc[4*k] && (xgd[32*k+:8] == VG_XG_START);
      cl_oset[k]  = xgc[4*k] && ((xgd[32*k+:8] == VG_XG_SEQ) || (xgd[32*k+:8] == VG_XG_SIG));
    end
    cl_ocode[3:0] = (xgd[7:0] == VG_XG_SIG) ? VG_PCS_OC_SIG : VG_PCS_OC_SEQ;
    cl_ocode[7:4] = (xgd[39:32] == VG_XG_SIG) ? VG_PCS_OC_SIG : VG_PCS_OC_SEQ;
  end

  reg        vld_s0;
  reg [63:0] xgd_s0;
  reg        mark_s0;
  reg [ 7:0] data_s0;
  reg [ 7:0] ctl7_s0;
  reg [ 7:0] err_s0;
  reg [ 1:0] start_s0;  // lanes 0 and 4: /S/ elsewhere fits no format (type E)
  reg [ 7:0] term_s0;
  reg [ 1:0] oset_s0;  // lanes 0 and 4: an ordered set elsewhere fits no format
  reg [55:0] code7_s0;
  reg [ 7:0] ocode_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s0 <= 1'b0;
    end else if (col_en_s0) begin
      vld_s0 <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (col_en_s0) begin
      xgd_s0   <= xgd;
      mark_s0  <= ts_mark;
      data_s0  <= cl_data;
      ctl7_s0  <= cl_ctl7;
      err_s0   <= cl_err;
      start_s0 <= cl_start;
      term_s0  <= cl_term;
      oset_s0  <= cl_oset;
      code7_s0 <= cl_code7;
      ocode_s0 <= cl_ocode;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1: block format and T_TYPE
  // ---------------------------------------------------------------------------------------------
  // Column j (lanes 4j..4j+3): four valid control characters, a valid ordered set, a start
  // followed by data, four data octets.
  wire [             1:0] col_ctl;
  wire [             1:0] col_os;
  wire [             1:0] col_st;
  wire [             1:0] col_dat;
  reg  [VG_PCS_FMT_N-1:0] fmt;
  reg  [ VG_PCS_TY_W-1:0] ttype;
  reg  [             7:0] lead_data;  // lanes below k all data
  reg  [             7:0] tail_ctl;  // lanes above k all valid control characters

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_col
      assign col_ctl[j] = &ctl7_s0[4*j+:4];
      assign col_os[j]  = oset_s0[j] && (&data_s0[4*j+1+:3]);
      assign col_st[j]  = start_s0[j] && (&data_s0[4*j+1+:3]);
      assign col_dat[j] = &data_s0[4*j+:4];
    end
  endgenerate

  always @* begin : p_lane_runs
    integer k;
    lead_data[0] = 1'b1;
    for (k = 1; k < 8; k = k + 1) begin
      lead_data[k] = lead_data[k-1] && data_s0[k-1];
    end
    tail_ctl[7] = 1'b1;
    for (k = 6; k >= 0; k = k - 1) begin
      tail_ctl[k] = tail_ctl[k+1] && ctl7_s0[k+1];
    end
  end

  // The formats exclude each other: at most one bit of fmt is set; none means type E.
  always @* begin : p_format
    integer k;
    fmt                  = {VG_PCS_FMT_N{1'b0}};
    fmt[VG_PCS_FMT_DATA] = col_dat[0] && col_dat[1];
    fmt[VG_PCS_FMT_C8]   = col_ctl[0] && col_ctl[1] && !(|err_s0);
    fmt[VG_PCS_FMT_C4O4] = col_ctl[0] && col_os[1];
    fmt[VG_PCS_FMT_C4S4] = col_ctl[0] && col_st[1];
    fmt[VG_PCS_FMT_O0S4] = col_os[0] && col_st[1];
    fmt[VG_PCS_FMT_O0O4] = col_os[0] && col_os[1];
    fmt[VG_PCS_FMT_S0]   = col_st[0] && col_dat[1];
    fmt[VG_PCS_FMT_O0C4] = col_os[0] && col_ctl[1];
    for (k = 0; k < 8; k = k + 1) begin
      fmt[VG_PCS_FMT_T0+k] = lead_data[k] && term_s0[k] && tail_ctl[k];
    end
  end

  always @* begin
    if (fmt[VG_PCS_FMT_DATA]) begin
      ttype = VG_PCS_TY_D;
    end else if (|{fmt[VG_PCS_FMT_C8], fmt[VG_PCS_FMT_C4O4], fmt[VG_PCS_FMT_O0O4],
                   fmt[VG_PCS_FMT_O0C4]}) begin
      ttype = VG_PCS_TY_C;
    end else if (|{fmt[VG_PCS_FMT_C4S4], fmt[VG_PCS_FMT_O0S4], fmt[VG_PCS_FMT_S0]}) begin
      ttype = VG_PCS_TY_S;
    end else if (|fmt[VG_PCS_FMT_T0+:8]) begin
      ttype = VG_PCS_TY_T;
    end else begin
      ttype = VG_PCS_TY_E;
    end
  end

  reg                    vld_s1;
  reg [            63:0] xgd_s1;
  reg                    mark_s1;
  reg [            55:0] code7_s1;
  reg [             7:0] ocode_s1;
  reg [VG_PCS_FMT_N-1:0] fmt_s1;
  reg [ VG_PCS_TY_W-1:0] ttype_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else if (col_en_s1) begin
      vld_s1 <= vld_s0;
    end
  end

  always @(posedge clk) begin
    if (col_en_s1) begin
      xgd_s1   <= xgd_s0;
      mark_s1  <= mark_s0;
      code7_s1 <= code7_s0;
      ocode_s1 <= ocode_s0;
      fmt_s1   <= fmt;
      ttype_s1 <= ttype;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2: payload of the chosen format, transmit state machine; the block is the FIFO write data
  // ---------------------------------------------------------------------------------------------
  wire [63:0] d = xgd_s1;
  wire [55:0] c = code7_s1;
  wire [ 3:0] o0 = ocode_s1[3:0];
  wire [ 3:0] o4 = ocode_s1[7:4];
  wire [63:0] pay_fmt            [0:VG_PCS_FMT_N-1];
  reg  [63:0] pay;

  // Field layouts of the "Code Groups" section; code k sits at payload bits [8+7k+6:8+7k].
  assign pay_fmt[VG_PCS_FMT_DATA]   = d;
  assign pay_fmt[VG_PCS_FMT_C8]     = {c, VG_PCS_BT_C8};
  assign pay_fmt[VG_PCS_FMT_C4O4]   = {d[63:40], o4, c[27:0], VG_PCS_BT_C4O4};
  assign pay_fmt[VG_PCS_FMT_C4S4]   = {d[63:40], 4'h0, c[27:0], VG_PCS_BT_C4S4};
  assign pay_fmt[VG_PCS_FMT_O0S4]   = {d[63:40], 4'h0, o0, d[31:8], VG_PCS_BT_O0S4};
  assign pay_fmt[VG_PCS_FMT_O0O4]   = {d[63:40], o4, o0, d[31:8], VG_PCS_BT_O0O4};
  assign pay_fmt[VG_PCS_FMT_S0]     = {d[63:8], VG_PCS_BT_S0};
  assign pay_fmt[VG_PCS_FMT_O0C4]   = {c[55:28], o0, d[31:8], VG_PCS_BT_O0C4};
  assign pay_fmt[VG_PCS_FMT_T0+0]   = {c[55:7], 7'h0, VG_PCS_BT_T0};
  assign pay_fmt[VG_PCS_FMT_T0+1]   = {c[55:14], 6'h0, d[7:0], VG_PCS_BT_T1};
  assign pay_fmt[VG_PCS_FMT_T0+2]   = {c[55:21], 5'h0, d[15:0], VG_PCS_BT_T2};
  assign pay_fmt[VG_PCS_FMT_T0+3]   = {c[55:28], 4'h0, d[23:0], VG_PCS_BT_T3};
  assign pay_fmt[VG_PCS_FMT_T0+4]   = {c[55:35], 3'h0, d[31:0], VG_PCS_BT_T4};
  assign pay_fmt[VG_PCS_FMT_T0+5]   = {c[55:42], 2'h0, d[39:0], VG_PCS_BT_T5};
  assign pay_fmt[VG_PCS_FMT_T0+6]   = {c[55:49], 1'b0, d[47:0], VG_PCS_BT_T6};
  assign pay_fmt[VG_PCS_FMT_T0+7]   = {d[55:0], VG_PCS_BT_T7};

  // One-hot AND-OR select; no format (type E) gives zero, replaced by EBLOCK_T below.
  always @* begin : p_payload_sel
    integer k;
    pay = 64'h0;
    for (k = 0; k < VG_PCS_FMT_N; k = k + 1) begin
      pay = pay | (pay_fmt[k] & {64{fmt_s1[k]}});
    end
  end

  reg [VG_PCS_ST_W-1:0] st_q;
  reg [VG_PCS_ST_W-1:0] st_next;
  reg                   in_frame_q;
  reg                   in_frame_next;
  reg                   err_ev_q;

  // Transmit state diagram: the next state follows from the state and the block's T_TYPE.
  always @* begin
    case (st_q)
      VG_PCS_ST_D: begin
        case (ttype_s1)
          VG_PCS_TY_D: st_next = VG_PCS_ST_D;
          VG_PCS_TY_T: st_next = VG_PCS_ST_T;
          default:     st_next = VG_PCS_ST_E;
        endcase
      end
      VG_PCS_ST_E: begin
        case (ttype_s1)
          VG_PCS_TY_D: st_next = VG_PCS_ST_D;
          VG_PCS_TY_C: st_next = VG_PCS_ST_C;
          VG_PCS_TY_T: st_next = VG_PCS_ST_T;
          default:     st_next = VG_PCS_ST_E;
        endcase
      end
      // TX_INIT, TX_C and TX_T.
      default: begin
        case (ttype_s1)
          VG_PCS_TY_C: st_next = VG_PCS_ST_C;
          VG_PCS_TY_S: st_next = VG_PCS_ST_D;
          default:     st_next = VG_PCS_ST_E;
        endcase
      end
    endcase
  end

  wire send_err = (st_next == VG_PCS_ST_E);

  // Frame state after the block: opened by a start block, closed by a terminate or control
  // block; an error block leaves it as it was (an error inside a frame keeps the frame open).
  always @* begin
    case (ttype_s1)
      VG_PCS_TY_S: in_frame_next = !send_err;
      VG_PCS_TY_C: in_frame_next = send_err ? in_frame_q : 1'b0;
      VG_PCS_TY_T: in_frame_next = send_err ? in_frame_q : 1'b0;
      default:     in_frame_next = in_frame_q;
    endcase
  end

  // The block sent: the error block on entering TX_E, else the payload with its header. It is
  // not registered here: the FIFO array takes it at the column-enable edge that ends this cycle
  // (its write is this stage's register).
  reg  [65:0] blk_next;
  wire        step_s2 = col_en_s2 && vld_s1;  // S1 holds a block and the stages advance
  wire        err_ev_next = step_s2 && send_err;

  always @* begin
    if (send_err) begin
      blk_next = {VG_PCS_PAY_EBLOCK, VG_PCS_SH_CTRL};
    end else if (fmt_s1[VG_PCS_FMT_DATA]) begin
      blk_next = {pay, VG_PCS_SH_DATA};
    end else begin
      blk_next = {pay, VG_PCS_SH_CTRL};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q       <= VG_PCS_ST_INIT;
      in_frame_q <= 1'b0;
    end else if (step_s2) begin
      st_q       <= st_next;
      in_frame_q <= in_frame_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ev_q <= 1'b0;
    end else begin
      err_ev_q <= err_ev_next;
    end
  end

  assign blk_valid    = vld_s1;
  assign blk          = blk_next;
  assign blk_in_frame = in_frame_next;
  assign blk_mark     = mark_s1;
  assign err_ev       = err_ev_q;

endmodule
