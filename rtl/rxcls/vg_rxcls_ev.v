// vg_rxcls_ev: RX classifier flow-control levels and statistics event records.
//
// Function: rxc_fc_xoff[c] is set when the class fill reaches RXC_XOFF[c] and cleared when it
// is below RXC_XON[c] (set wins, else held); the compares are registered, then the level. The
// statistics record (rxc_st_*) carries one frame fate per cycle: the two write contexts give at
// most one record per cycle (only the context that takes this cycle's word acts; a sof that ends
// an open frame and is itself filtered gives one record with both flags), and it goes out at
// once; queue links (ACCEPT) wait in a four-entry FIFO and leave in cycles without a context
// record. Links come at most once per two cycles and context records at most once per RX MAC
// word, so the FIFO drains (its bound checker asserts that it never overflows).
// Latency: rxc_fc_xoff two cycles after the fill register; a context record one cycle after its
// event, a link record one cycle or more after its link.
// Handshakes: none.
module vg_rxcls_ev #(
  parameter NUM_CLASSES = 8,
  parameter PAW         = 8
) (
  // Clock and datapath reset
  input  wire                           clk,
  input  wire                           rst_n,
  // Class fill and thresholds
  input  wire [NUM_CLASSES*(PAW+1)-1:0] fill,
  input  wire [     NUM_CLASSES*16-1:0] cfg_xoff,
  input  wire [     NUM_CLASSES*16-1:0] cfg_xon,
  output wire [        NUM_CLASSES-1:0] fc_xoff,
  // Context events (index 0 express, 1 preemptable)
  input  wire [                    1:0] ev_filtered,
  input  wire [                    1:0] ev_tail,
  input  wire [                    1:0] ev_bad,
  input  wire [                    1:0] ev_disc,
  input  wire [                    1:0] ev_ctl,
  input  wire [                    1:0] ev_psf,
  input  wire [                    5:0] ev_cls,
  input  wire [                   27:0] ev_len,
  // Queue link
  input  wire                           link_valid,
  input  wire [                    2:0] link_cls,
  input  wire [                   13:0] link_len,
  // Statistics record
  output wire                           st_valid,
  output wire [                   13:0] st_len,
  output wire [                    2:0] st_class,
  output wire [                   15:0] st_flags,
  output wire [                    7:0] st_vec,
  // a record waits or a level has not settled (idle flag)
  output wire                           busy
);

  `include "vg_sideband.vh"

  localparam integer NC = NUM_CLASSES;
  localparam integer FW = PAW + 1;
  localparam integer RW = 3 + 14;  // link record: class, length

  generate
    if (NUM_CLASSES < 2 || NUM_CLASSES > 8) begin : g_check_num_classes
      vg_param_error_rxcls_ev_num_classes u_param_error ();
    end
    if (PAW < 2 || PAW > 8) begin : g_check_paw
      vg_param_error_rxcls_ev_paw u_param_error ();
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Flow-control levels
  // -----------------------------------------------------------------------------------------
  reg  [NC-1:0] ge_xoff_q;
  reg  [NC-1:0] lt_xon_q;
  reg  [NC-1:0] xoff_q;
  // A compare or the level would still change: the unit must not stop with a stale level.
  wire [NC-1:0] fc_moving;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_fc
      wire [15:0] fill16;
      wire        ge_d;
      wire        lt_d;
      wire        xoff_d;

      assign fill16 = {{(16 - FW) {1'b0}}, fill[c*FW+:FW]};
      assign ge_d   = (fill16 >= cfg_xoff[c*16+:16]);
      assign lt_d   = (fill16 < cfg_xon[c*16+:16]);
      assign xoff_d = ge_xoff_q[c] ? 1'b1 : (lt_xon_q[c] ? 1'b0 : xoff_q[c]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ge_xoff_q[c] <= 1'b0;
          lt_xon_q[c]  <= 1'b0;
          xoff_q[c]    <= 1'b0;
        end else begin
          ge_xoff_q[c] <= ge_d;
          lt_xon_q[c]  <= lt_d;
          xoff_q[c]    <= xoff_d;
        end
      end

      assign fc_moving[c] = (ge_d != ge_xoff_q[c]) || (lt_d != lt_xon_q[c]) ||
          (xoff_d != xoff_q[c]);
    end
  endgenerate

  assign fc_xoff = xoff_q;

  // -----------------------------------------------------------------------------------------
  // Statistics records
  // -----------------------------------------------------------------------------------------
  wire [ 1:0] ctx_any = ev_filtered | ev_tail | ev_bad | ev_disc | ev_ctl | ev_psf;
  wire        ctx_rec = |ctx_any;
  wire        ctx_sel = ctx_any[1];
  reg  [15:0] ctx_flags;

  always @* begin
    ctx_flags                    = 16'd0;
    ctx_flags[VG_STC_FILTER]     = |(ev_filtered | ev_ctl);
    ctx_flags[VG_STC_TAIL_DROP]  = |ev_tail;
    ctx_flags[VG_STC_BAD_DROP]   = |ev_bad;
    ctx_flags[VG_STC_DISCARD]    = |ev_disc;
    ctx_flags[VG_STC_PSFP_DROP]  = |ev_psf;
  end

  wire          lf_full;
  wire          lf_empty;
  wire [RW-1:0] lf_rdata;
  wire [   2:0] lf_level;
  wire          lf_pop = !ctx_rec && !lf_empty;

  vg_sync_fifo #(
    .W            (RW),
    .DEPTH        (4),
    .POP_WHEN_FULL(0)
  ) u_link_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (link_valid),
    .wr_data({link_cls, link_len}),
    .full   (lf_full),
    .rd_en  (lf_pop),
    .rd_data(lf_rdata),
    .empty  (lf_empty),
    .level  (lf_level)
  );

  // Full and level are observed by the FIFO's bound checker only.
  wire        unused_lf = lf_full ^ (^lf_level);

  reg         st_valid_q;
  reg  [13:0] st_len_q;
  reg  [ 2:0] st_class_q;
  reg  [15:0] st_flags_q;
  wire        st_next = ctx_rec || lf_pop;
  reg  [15:0] acc_flags;

  always @* begin
    acc_flags                = 16'd0;
    acc_flags[VG_STC_ACCEPT] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= st_next;
    end
  end

  always @(posedge clk) begin
    if (st_next) begin
      st_len_q   <= ctx_rec ? ev_len[ctx_sel*14+:14] : lf_rdata[13:0];
      st_class_q <= ctx_rec ? ev_cls[ctx_sel*3+:3] : lf_rdata[16:14];
      st_flags_q <= ctx_rec ? ctx_flags : acc_flags;
    end
  end

  assign st_valid = st_valid_q;
  assign st_len   = st_len_q;
  assign st_class = st_class_q;
  assign st_flags = st_flags_q;
  assign st_vec   = 8'd0;
  assign busy     = st_valid_q || !lf_empty || (|fc_moving);

endmodule
