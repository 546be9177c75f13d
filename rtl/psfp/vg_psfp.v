// vg_psfp: per-stream filtering and policing unit top (IEEE 802.1Q, doc/uarch/psfp.rst).
//
// Function: watches the RX MAC word stream with one frame context per MAC (rxm_pmac), runs
// the start decision at word 1 (stream identification, stream filter, blocked state, gate
// query) and the end decision at eof (SDU check, gate octet charge, flow meter), and hands
// both to the classifier through result registers per context. Also the statistics record,
// the interrupt events, the meter time (free-running clock), the register window split
// (0x000..0x7FF vg_psfp_regs, 0x800..0xFFF vg_psfp_gates) and the idle flag.
// Latency: word 1 on rxm_* in cycle t: start result from t + VG_PSFP_HDR_LAT; eof word in
// cycle t: end result and psf_st_* from t + VG_PSFP_EOF_LAT; gq_* in t + 3, gc_* in t + 1 of
// those words. Register window: ack two cycles after the request (gates: their latency).
// Handshakes: none on the word stream (no back-pressure); gate interface at fixed latency.
module vg_psfp #(
  parameter integer SID_ENTRIES = 32,
  parameter integer FILTERS     = 32,
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16,
  parameter integer METERS      = 16
) (
  // Clocks and resets: gated RXCLS_CORE clock, free-running core clock, datapath and
  // register resets of the core domain
  input  wire        clk,
  input  wire        clk_aon,
  input  wire        dp_rst_n,
  input  wire        rst_n,
  // RX MAC word stream (no back-pressure)
  input  wire        rxm_valid,
  input  wire [63:0] rxm_data,
  input  wire [ 3:0] rxm_nbytes,
  input  wire        rxm_sof,
  input  wire        rxm_eof,
  input  wire        rxm_pmac,
  input  wire [15:0] rxm_status,
  // PTP time bus
  input  wire [47:0] tsu_time_sec,
  input  wire [29:0] tsu_time_ns,
  input  wire        tsu_time_step,
  // Results to the classifier, per context (0 express, 1 preemptable)
  output wire [ 1:0] psf_hdr_drop,
  output wire [ 1:0] psf_hdr_ipv_valid,
  output wire [ 5:0] psf_hdr_ipv,
  output wire [ 1:0] psf_eof_drop,
  output wire [ 1:0] psf_eof_yellow,
  // Core register bus
  input  wire        rb_req_psfp,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output wire        psf_rb_ack,
  output wire [31:0] psf_rb_rdata,
  output wire        psf_rb_err,
  // Statistics record and interrupt events
  output wire        psf_st_valid,
  output wire [ 4:0] psf_st_filter,
  output wire [ 7:0] psf_st_flags,
  output wire [ 1:0] psf_irq_ev,
  // Power
  input  wire        pwr_run_rxcls_core,
  output wire        psf_idle,
  output wire        psf_gate_wake
);

  `include "vg_sideband.vh"
  `include "vg_mac.vh"
  `include "vg_psfp_impl.vh"

  localparam integer LAT = VG_PSFP_GATE_LAT;
  localparam integer HQ_N = VG_PSFP_HDR_LAT - 3;  // start chain: visible t + 3 .. t + 8
  localparam integer TAG_W = 10;
  localparam [14:0] SDU_HDR = VG_PSFP_SDU_HDR[14:0];
  localparam [14:0] SDU_TAG = VG_PSFP_SDU_TAG[14:0];
  localparam [30:0] NS_PER_S = VG_PSFP_NS_PER_S[30:0];
  localparam [3:0] GATES_L = GATES[3:0];
  localparam [4:0] METERS_L = METERS[4:0];
  localparam [1:0] IDX_W0 = 2'd0;
  localparam [1:0] IDX_W1 = 2'd1;
  localparam [1:0] IDX_LATER = 2'd2;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (SID_ENTRIES < 1 || SID_ENTRIES > 32) begin : g_check_sid
      vg_param_error_psfp_sid_entries u_param_error ();
    end
    if (FILTERS < 1 || FILTERS > 32) begin : g_check_filters
      vg_param_error_psfp_filters u_param_error ();
    end
    if (GATES < 1 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates u_param_error ();
    end
    if (METERS < 1 || METERS > 16) begin : g_check_meters
      vg_param_error_psfp_meters u_param_error ();
    end
    if (LAT < 1 || LAT > 2 || VG_PSFP_HDR_LAT < LAT + 5 || VG_PSFP_EOF_LAT != 9) begin : g_check_lat
      vg_param_error_psfp_latencies u_param_error ();
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Register window and tables
  // -----------------------------------------------------------------------------------------
  wire                      cfg_en;
  wire [               2:0] cfg_def_prio;
  wire [SID_ENTRIES*96-1:0] sid_tab;
  wire [    FILTERS*96-1:0] flt_tab;
  wire [    METERS*160-1:0] mtr_tab;
  wire [       FILTERS-1:0] blk_set;
  wire [       FILTERS-1:0] blk_state;
  wire                      mtr_wr;
  wire [               3:0] mtr_wr_idx;
  wire [        METERS-1:0] red_clr;
  wire [        METERS-1:0] red_state;
  wire [     METERS*32-1:0] bkt_c;
  wire [     METERS*32-1:0] bkt_e;
  wire                      rg_rb_ack;
  wire [              31:0] rg_rb_rdata;
  wire                      rg_rb_err;
  wire                      rg_busy;
  wire                      gt_rb_ack;
  wire [              31:0] gt_rb_rdata;
  wire                      gt_rb_err;

  vg_psfp_regs #(
    .SID_ENTRIES(SID_ENTRIES),
    .FILTERS    (FILTERS),
    .METERS     (METERS),
    .GATES      (GATES)
  ) u_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .dp_rst_n    (dp_rst_n),
    .rb_req      (rb_req_psfp && !rb_addr[11]),
    .rb_wr       (rb_wr),
    .rb_addr     (rb_addr),
    .rb_wdata    (rb_wdata),
    .rb_lock     (rb_lock),
    .rg_rb_ack   (rg_rb_ack),
    .rg_rb_rdata (rg_rb_rdata),
    .rg_rb_err   (rg_rb_err),
    .cfg_en      (cfg_en),
    .cfg_def_prio(cfg_def_prio),
    .sid_tab     (sid_tab),
    .flt_tab     (flt_tab),
    .mtr_tab     (mtr_tab),
    .blk_set     (blk_set),
    .blk_state   (blk_state),
    .mtr_wr      (mtr_wr),
    .mtr_wr_idx  (mtr_wr_idx),
    .red_clr     (red_clr),
    .red_state   (red_state),
    .bkt_c       (bkt_c),
    .bkt_e       (bkt_e),
    .busy        (rg_busy)
  );

  // Both halves answer with zero data and no error outside their own ack.
  assign psf_rb_ack   = (rg_rb_ack || gt_rb_ack) && pwr_run_rxcls_core;
  assign psf_rb_rdata = rg_rb_rdata | gt_rb_rdata;
  assign psf_rb_err   = rg_rb_err || gt_rb_err;

  // -----------------------------------------------------------------------------------------
  // Meter time: 64-bit ns count of the PTP clock's advance, on the free-running clock
  // -----------------------------------------------------------------------------------------
  reg  [29:0] tns_a_q;
  reg  [29:0] tns_b_q;
  reg         tstep_a_q;
  reg  [ 1:0] tprime_q;
  reg  [30:0] tadv_q;
  reg  [63:0] mtime_q;
  wire [30:0] tadv_d;

  // Advance of one cycle: the nanoseconds wrap at 10^9; a step advances by nothing.
  assign tadv_d = (tstep_a_q || !tprime_q[1]) ? 31'd0 :
                  (tns_a_q >= tns_b_q) ? {1'b0, tns_a_q} - {1'b0, tns_b_q} :
                  {1'b0, tns_a_q} + NS_PER_S - {1'b0, tns_b_q};

  always @(posedge clk_aon or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      tns_a_q   <= 30'd0;
      tns_b_q   <= 30'd0;
      tstep_a_q <= 1'b0;
      tprime_q  <= 2'b00;
      tadv_q    <= 31'd0;
      mtime_q   <= 64'd0;
    end else begin
      tns_a_q   <= tsu_time_ns;
      tns_b_q   <= tns_a_q;
      tstep_a_q <= tsu_time_step;
      tprime_q  <= {tprime_q[0], 1'b1};
      tadv_q    <= tadv_d;
      mtime_q   <= mtime_q + {33'd0, tadv_q};
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame contexts: word index, octet count, word 0 fields, start results
  // -----------------------------------------------------------------------------------------
  reg  [ 1:0] widx_q                                      [0:1];
  reg  [13:0] cnt_q                                       [0:1];
  reg  [47:0] da_q                                        [0:1];
  reg  [15:0] salo_q                                      [0:1];
  reg  [ 1:0] sm_q;  // matched a filter at the start (EN)
  reg  [ 4:0] sflt_q                                      [0:1];
  reg  [ 1:0] sblk_q;
  reg  [ 1:0] sblken_q;
  reg  [ 1:0] sgen_q;
  reg  [ 2:0] sgate_q                                     [0:1];
  reg  [14:0] slim_q                                      [0:1];
  reg  [ 1:0] snone_q;
  reg  [ 1:0] smen_q;
  reg  [ 3:0] smtr_q                                      [0:1];
  reg  [ 1:0] sdei_q;
  reg  [ 1:0] sopen_q;
  reg  [ 7:0] sintv_q                                     [0:1];

  wire        ctx;
  wire [ 1:0] widx_cur;
  wire [ 1:0] widx_next;
  wire [13:0] cnt_w;
  wire        w0_in;
  wire        w1_in;
  wire        eof_in;

  assign ctx       = rxm_pmac;
  assign widx_cur  = rxm_sof ? IDX_W0 : widx_q[ctx];
  assign widx_next = (widx_cur == IDX_LATER) ? IDX_LATER : widx_cur + 2'd1;
  assign cnt_w     = (rxm_sof ? 14'd0 : cnt_q[ctx]) + {10'd0, rxm_nbytes};
  assign w0_in     = rxm_valid && (widx_cur == IDX_W0);
  assign w1_in     = rxm_valid && (widx_cur == IDX_W1);
  assign eof_in    = rxm_valid && rxm_eof;

  genvar x;
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_ctx
      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          widx_q[x] <= IDX_LATER;
          cnt_q[x]  <= 14'd0;
        end else if (rxm_valid && (ctx == x)) begin
          widx_q[x] <= widx_next;
          cnt_q[x]  <= cnt_w;
        end
      end

      always @(posedge clk) begin
        if (w0_in && (ctx == x)) begin
          da_q[x]   <= rxm_data[47:0];
          salo_q[x] <= rxm_data[63:48];
        end
      end
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // Start pipeline h0: identification (word 1 registered)
  // -----------------------------------------------------------------------------------------
  reg         v_h0_q;
  reg         ctx_h0_q;
  reg  [47:0] da_h0_q;
  reg  [47:0] sa_h0_q;
  reg  [31:0] w1_h0_q;  // octets 12..15 of word 1
  wire [15:0] etype_h0;
  wire        tagged_h0;
  wire [11:0] vid_h0;
  wire [ 2:0] prio_h0;
  wire        sid_hit_h0;
  wire [15:0] handle_h0;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      v_h0_q <= 1'b0;
    end else begin
      v_h0_q <= w1_in;
    end
  end

  always @(posedge clk) begin
    if (w1_in) begin
      ctx_h0_q <= ctx;
      da_h0_q  <= da_q[ctx];
      sa_h0_q  <= {rxm_data[31:0], salo_q[ctx]};
      w1_h0_q  <= rxm_data[63:32];
    end
  end

  // Octets 12..13 Ethertype, 14..15 TCI (PCP [15:13], DEI [12], VID [11:0]).
  assign etype_h0  = {w1_h0_q[7:0], w1_h0_q[15:8]};
  assign tagged_h0 = (etype_h0 == VG_ETH_VLAN) || (etype_h0 == VG_ETH_SVLAN);
  assign vid_h0    = tagged_h0 ? {w1_h0_q[19:16], w1_h0_q[31:24]} : 12'd0;
  assign prio_h0   = tagged_h0 ? w1_h0_q[23:21] : cfg_def_prio;

  vg_psfp_sid #(
    .ENTRIES(SID_ENTRIES)
  ) u_sid (
    .sid_tab    (sid_tab),
    .da         (da_h0_q),
    .sa         (sa_h0_q),
    .vlan_tagged(tagged_h0),
    .vid        (vid_h0),
    .hit        (sid_hit_h0),
    .handle     (handle_h0)
  );

  // -----------------------------------------------------------------------------------------
  // Start pipeline h1: filter, blocked state, gate query, context write
  // -----------------------------------------------------------------------------------------
  reg         v_h1_q;
  reg         ctx_h1_q;
  reg         hit_h1_q;
  reg  [15:0] handle_h1_q;
  reg  [ 2:0] prio_h1_q;
  reg         dei_h1_q;
  reg         tagged_h1_q;
  wire        f_hit;
  wire [ 4:0] f_idx;
  wire [13:0] f_sdu;
  wire        f_blk_en;
  wire        f_blocked;
  wire [ 2:0] f_gate;
  wire        f_gate_en;
  wire [ 3:0] f_meter;
  wire        f_meter_en;
  wire        f_gate_ok;
  wire        f_meter_ok;
  wire        gq_h1;
  wire [14:0] lim_h1;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      v_h1_q <= 1'b0;
    end else begin
      v_h1_q <= v_h0_q;
    end
  end

  always @(posedge clk) begin
    if (v_h0_q) begin
      ctx_h1_q    <= ctx_h0_q;
      hit_h1_q    <= sid_hit_h0 && cfg_en;
      handle_h1_q <= handle_h0;
      prio_h1_q   <= prio_h0;
      dei_h1_q    <= tagged_h0 && w1_h0_q[20];
      tagged_h1_q <= tagged_h0;
    end
  end

  vg_psfp_flt #(
    .FILTERS(FILTERS)
  ) u_flt (
    .flt_tab   (flt_tab),
    .blk_state (blk_state),
    .handle_hit(hit_h1_q),
    .handle    (handle_h1_q),
    .prio      (prio_h1_q),
    .hit       (f_hit),
    .index     (f_idx),
    .max_sdu   (f_sdu),
    .blk_en    (f_blk_en),
    .blocked   (f_blocked),
    .gate      (f_gate),
    .gate_en   (f_gate_en),
    .meter     (f_meter),
    .meter_en  (f_meter_en)
  );

  // A gate or meter index outside the configuration counts as none.
  assign f_gate_ok  = f_gate_en && ({1'b0, f_gate} < GATES_L);
  assign f_meter_ok = f_meter_en && ({1'b0, f_meter} < METERS_L);
  assign gq_h1      = v_h1_q && f_hit && !f_blocked && f_gate_ok;
  assign lim_h1     = {1'b0, f_sdu} + SDU_HDR + (tagged_h1_q ? SDU_TAG : 15'd0);

  reg       gq_valid_q;
  reg [2:0] gq_gate_q;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      gq_valid_q <= 1'b0;
      gq_gate_q  <= 3'd0;
    end else begin
      gq_valid_q <= gq_h1;
      gq_gate_q  <= gq_h1 ? f_gate : gq_gate_q;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Start chain: h1 result, gate answer at stage LAT, result registers after HQ_N stages
  // -----------------------------------------------------------------------------------------
  reg  [HQ_N-1:0] hq_v_q;
  reg  [HQ_N-1:0] hq_ctx_q;
  reg  [HQ_N-1:0] hq_hit_q;
  reg  [HQ_N-1:0] hq_blk_q;
  reg  [HQ_N-1:0] hq_gq_q;
  reg  [HQ_N-1:0] hq_drop_q;
  reg  [HQ_N-1:0] hq_ipvv_q;
  reg  [     2:0] hq_ipv_q     [0:HQ_N-1];
  wire            ga_valid;
  wire            ga_open;
  wire            ga_ipv_valid;
  wire [     2:0] ga_ipv;
  wire [     7:0] ga_intv;
  wire            ans_drop;
  wire            ans_ipvv;
  wire            ans_ctx;

  // Combination with the answer, in the cycle the answer is valid (stage LAT of the chain).
  assign ans_ctx  = hq_ctx_q[LAT];
  assign ans_drop = hq_hit_q[LAT] && (hq_blk_q[LAT] || (hq_gq_q[LAT] && !ga_open));
  assign ans_ipvv = hq_hit_q[LAT] && hq_gq_q[LAT] && ga_open && ga_ipv_valid;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      hq_v_q <= {HQ_N{1'b0}};
    end else begin
      hq_v_q <= {hq_v_q[HQ_N-2:0], v_h1_q};
    end
  end

  integer k;
  always @(posedge clk) begin
    if (v_h1_q) begin
      hq_ctx_q[0]  <= ctx_h1_q;
      hq_hit_q[0]  <= f_hit;
      hq_blk_q[0]  <= f_blocked;
      hq_gq_q[0]   <= gq_h1;
      hq_drop_q[0] <= f_hit && f_blocked;
      hq_ipvv_q[0] <= 1'b0;
      hq_ipv_q[0]  <= 3'd0;
    end
    for (k = 1; k < HQ_N; k = k + 1) begin
      if (hq_v_q[k-1]) begin
        hq_ctx_q[k]  <= hq_ctx_q[k-1];
        hq_hit_q[k]  <= hq_hit_q[k-1];
        hq_blk_q[k]  <= hq_blk_q[k-1];
        hq_gq_q[k]   <= hq_gq_q[k-1];
        hq_drop_q[k] <= (k == LAT + 1) ? ans_drop : hq_drop_q[k-1];
        hq_ipvv_q[k] <= (k == LAT + 1) ? ans_ipvv : hq_ipvv_q[k-1];
        hq_ipv_q[k]  <= (k == LAT + 1) ? ga_ipv : hq_ipv_q[k-1];
      end
    end
  end

  // Start result registers per context (from t + HDR_LAT).
  reg [1:0] hdr_drop_q;
  reg [1:0] hdr_ipvv_q;
  reg [5:0] hdr_ipv_q;

  generate
    for (x = 0; x < 2; x = x + 1) begin : g_hres
      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          hdr_drop_q[x]      <= 1'b0;
          hdr_ipvv_q[x]      <= 1'b0;
          hdr_ipv_q[x*3+:3]  <= 3'd0;
        end else if (hq_v_q[HQ_N-1] && (hq_ctx_q[HQ_N-1] == x)) begin
          hdr_drop_q[x]      <= hq_drop_q[HQ_N-1];
          hdr_ipvv_q[x]      <= hq_ipvv_q[HQ_N-1];
          hdr_ipv_q[x*3+:3]  <= hq_ipv_q[HQ_N-1];
        end
      end
    end
  endgenerate

  assign psf_hdr_drop      = hdr_drop_q;
  assign psf_hdr_ipv_valid = hdr_ipvv_q;
  assign psf_hdr_ipv       = hdr_ipv_q;

  // Context start fields: filter results at h1, gate answer at stage LAT. A sof clears the
  // match (a frame without its own start decision gets no end decision).
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_sctx
      wire h1_wr;
      wire ans_wr;
      wire sof_x;

      assign h1_wr  = v_h1_q && (ctx_h1_q == x);
      assign ans_wr = hq_v_q[LAT] && hq_gq_q[LAT] && (ans_ctx == x);
      assign sof_x  = rxm_valid && rxm_sof && (ctx == x);

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          sm_q[x] <= 1'b0;
        end else if (sof_x || (eof_in && (ctx == x))) begin
          sm_q[x] <= 1'b0;
        end else if (h1_wr) begin
          sm_q[x] <= f_hit;
        end
      end

      always @(posedge clk) begin
        if (h1_wr) begin
          sflt_q[x]   <= f_idx;
          sblk_q[x]   <= f_blocked;
          sblken_q[x] <= f_blk_en;
          sgen_q[x]   <= f_gate_ok;
          sgate_q[x]  <= f_gate;
          slim_q[x]   <= lim_h1;
          snone_q[x]  <= f_sdu == 14'd0;
          smen_q[x]   <= f_meter_ok;
          smtr_q[x]   <= f_meter_ok ? f_meter : 4'd0;
          sdei_q[x]   <= dei_h1_q;
        end
        if (ans_wr) begin
          sopen_q[x] <= ga_open;
          sintv_q[x] <= ga_intv;
        end
      end
    end
  endgenerate

  // -----------------------------------------------------------------------------------------
  // End pipeline e0: length, status, SDU check, blocked state set (from rxm_* directly)
  // -----------------------------------------------------------------------------------------
  wire               good_e0;
  wire               act_e0;
  wire               over_e0;
  wire               sdrop_e0;
  wire               gdrop_e0;
  wire               chg_e0;
  wire               use_e0;
  wire               bset_e0;
  wire [       31:0] bset_onehot;
  wire [FILTERS-1:0] blk_was;

  assign good_e0  = !rxm_status[VG_RXS_RUNT] && !rxm_status[VG_RXS_FRAG_ERR] &&
                    !(|(rxm_status & VG_RXS_BAD_MASK));
  assign act_e0   = eof_in && good_e0 && !rxm_sof && sm_q[ctx];
  assign over_e0  = !sblk_q[ctx] && !snone_q[ctx] && ({1'b0, cnt_w} > slim_q[ctx]);
  assign sdrop_e0 = sblk_q[ctx] || over_e0;
  assign gdrop_e0 = !sdrop_e0 && sgen_q[ctx] && !sopen_q[ctx];
  assign chg_e0   = !sdrop_e0 && sgen_q[ctx] && sopen_q[ctx];
  assign use_e0   = !sdrop_e0 && !gdrop_e0 && smen_q[ctx];
  assign bset_e0  = act_e0 && over_e0 && sblken_q[ctx];
  assign bset_onehot = 32'd1 << sflt_q[ctx];
  generate
    if (FILTERS < 32) begin : g_unused_bset_onehot
      wire unused_bset_onehot;
      assign unused_bset_onehot = ^bset_onehot[31:FILTERS];
    end
  endgenerate
  assign blk_set  = bset_e0 ? bset_onehot[FILTERS-1:0] : {FILTERS{1'b0}};
  assign blk_was  = bset_onehot[FILTERS-1:0] & blk_state;

  reg        v_e1_q;
  reg        act_e1_q;
  reg        ctx_e1_q;
  reg [ 4:0] flt_e1_q;
  reg        sdrop_e1_q;
  reg        gdrop_e1_q;
  reg        chg_e1_q;
  reg        use_e1_q;
  reg [ 3:0] mtr_e1_q;
  reg [13:0] len_e1_q;
  reg        dei_e1_q;
  reg [ 2:0] gate_e1_q;
  reg [ 7:0] intv_e1_q;
  reg        irq_blk_q;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      v_e1_q    <= 1'b0;
      act_e1_q  <= 1'b0;
      irq_blk_q <= 1'b0;
    end else begin
      v_e1_q    <= eof_in;
      act_e1_q  <= act_e0;
      irq_blk_q <= bset_e0 && !(|blk_was);
    end
  end

  always @(posedge clk) begin
    if (eof_in) begin
      ctx_e1_q   <= ctx;
      flt_e1_q   <= sflt_q[ctx];
      sdrop_e1_q <= sdrop_e0;
      gdrop_e1_q <= gdrop_e0;
      chg_e1_q   <= chg_e0;
      use_e1_q   <= use_e0;
      mtr_e1_q   <= smtr_q[ctx];
      len_e1_q   <= cnt_w;
      dei_e1_q   <= sdei_q[ctx];
      gate_e1_q  <= sgate_q[ctx];
      intv_e1_q  <= sintv_q[ctx];
    end
  end

  // e1: octet charge of a frame that passed its gate at the start and the SDU check.
  wire gc_valid;
  wire gc_ok_valid;
  wire gc_ok;

  assign gc_valid = v_e1_q && act_e1_q && chg_e1_q;

  // e2 (mr of the meter pipeline) and the charge answer aligned to m0 (t + 3).
  reg              v_e2_q;
  reg              act_e2_q;
  reg  [TAG_W-1:0] tag_e2_q;
  reg              use_e2_q;
  reg  [      3:0] mtr_e2_q;
  reg  [     13:0] len_e2_q;
  reg              dei_e2_q;
  reg              chg_m0_q;
  reg              gcok_q;
  wire             gcok_m0;
  wire             ok_m0;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      v_e2_q   <= 1'b0;
      act_e2_q <= 1'b0;
      chg_m0_q <= 1'b0;
      gcok_q   <= 1'b0;
    end else begin
      v_e2_q   <= v_e1_q;
      act_e2_q <= v_e1_q && act_e1_q;
      chg_m0_q <= v_e2_q && act_e2_q && tag_e2_q[0];
      gcok_q   <= gc_ok_valid && gc_ok;
    end
  end

  always @(posedge clk) begin
    if (v_e1_q) begin
      tag_e2_q <= {ctx_e1_q, act_e1_q, flt_e1_q, sdrop_e1_q, gdrop_e1_q, chg_e1_q};
      use_e2_q <= act_e1_q && use_e1_q;
      mtr_e2_q <= mtr_e1_q;
      len_e2_q <= len_e1_q;
      dei_e2_q <= dei_e1_q;
    end
  end

  assign gcok_m0 = (LAT == 2) ? (gc_ok_valid && gc_ok) : gcok_q;
  assign ok_m0   = !chg_m0_q || gcok_m0;

  // -----------------------------------------------------------------------------------------
  // Meters (mr in t + 2 .. m5 in t + 8)
  // -----------------------------------------------------------------------------------------
  wire             mo_valid;
  wire [TAG_W-1:0] mo_tag;
  wire             mo_ok;
  wire             mo_discard;
  wire             mo_mark;
  wire             mtr_busy;

  vg_psfp_mtr #(
    .METERS(METERS),
    .TAG_W (TAG_W)
  ) u_mtr (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .mtr_tab    (mtr_tab),
    .mtr_wr     (mtr_wr),
    .mtr_wr_idx (mtr_wr_idx),
    .red_clr    (red_clr),
    .meter_time (mtime_q),
    .in_valid   (v_e2_q),
    .in_use     (use_e2_q),
    .in_meter   (mtr_e2_q),
    .in_len     (len_e2_q),
    .in_dei     (dei_e2_q),
    .in_tag     (tag_e2_q),
    .in_ok      (ok_m0),
    .out_valid  (mo_valid),
    .out_tag    (mo_tag),
    .out_ok     (mo_ok),
    .out_discard(mo_discard),
    .out_mark   (mo_mark),
    .red_state  (red_state),
    .bkt_c      (bkt_c),
    .bkt_e      (bkt_e),
    .busy       (mtr_busy)
  );

  // -----------------------------------------------------------------------------------------
  // End result (m5, t + 8): result registers and statistics record from t + 9
  // -----------------------------------------------------------------------------------------
  wire       r_ctx;
  wire       r_act;
  wire [4:0] r_flt;
  wire       r_sdrop;
  wire       r_gdrop_s;
  wire       r_chg;
  wire       r_pass;
  wire       r_gdrop;
  wire       r_red;
  wire       r_drop;
  wire       r_yellow;

  assign {r_ctx, r_act, r_flt, r_sdrop, r_gdrop_s, r_chg} = mo_tag;
  assign r_pass   = r_act && !r_sdrop && !r_gdrop_s && (!r_chg || mo_ok);
  assign r_gdrop  = r_act && !r_sdrop && (r_gdrop_s || (r_chg && !mo_ok));
  assign r_red    = r_pass && mo_discard;
  assign r_drop   = r_act && (r_sdrop || r_gdrop || r_red);
  assign r_yellow = r_pass && mo_mark;

  reg [1:0] eof_drop_q;
  reg [1:0] eof_yel_q;
  reg       st_valid_q;
  reg [4:0] st_filter_q;
  reg [7:0] st_flags_q;

  generate
    for (x = 0; x < 2; x = x + 1) begin : g_eres
      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          eof_drop_q[x] <= 1'b0;
          eof_yel_q[x]  <= 1'b0;
        end else if (mo_valid && (r_ctx == x)) begin
          eof_drop_q[x] <= r_drop;
          eof_yel_q[x]  <= r_yellow;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= mo_valid && r_act;
    end
  end

  always @(posedge clk) begin
    if (mo_valid && r_act) begin
      st_filter_q                   <= r_flt;
      st_flags_q                    <= 8'd0;
      st_flags_q[VG_STP_MATCH]      <= 1'b1;
      st_flags_q[VG_STP_SDU_DROP]   <= r_sdrop;
      st_flags_q[VG_STP_SDU_PASS]   <= !r_sdrop;
      st_flags_q[VG_STP_GATE_DROP]  <= r_gdrop;
      st_flags_q[VG_STP_PASS]       <= r_pass;
      st_flags_q[VG_STP_RED]        <= r_red;
    end
  end

  assign psf_eof_drop   = eof_drop_q;
  assign psf_eof_yellow = eof_yel_q;
  assign psf_st_valid   = st_valid_q && pwr_run_rxcls_core;
  assign psf_st_filter  = st_filter_q;
  assign psf_st_flags   = st_flags_q;

  // -----------------------------------------------------------------------------------------
  // Stream gates
  // -----------------------------------------------------------------------------------------
  wire gt_irq_closed;
  wire gt_idle;
  wire gt_wake;

  vg_psfp_gates #(
    .GATES      (GATES),
    .GCL_ENTRIES(GCL_ENTRIES),
    .GATE_LAT   (LAT)
  ) u_gates (
    .clk          (clk),
    .clk_aon      (clk_aon),
    .rst_n        (rst_n),
    .dp_rst_n     (dp_rst_n),
    .tsu_time_sec (tsu_time_sec),
    .tsu_time_ns  (tsu_time_ns),
    .tsu_time_step(tsu_time_step),
    .gq_valid     (gq_valid_q),
    .gq_gate      (gq_gate_q),
    .ga_valid     (ga_valid),
    .ga_open      (ga_open),
    .ga_ipv_valid (ga_ipv_valid),
    .ga_ipv       (ga_ipv),
    .ga_intv      (ga_intv),
    .gc_valid     (gc_valid),
    .gc_gate      (gate_e1_q),
    .gc_intv      (intv_e1_q),
    .gc_len       (len_e1_q),
    .gc_ok_valid  (gc_ok_valid),
    .gc_ok        (gc_ok),
    .rb_req       (rb_req_psfp && rb_addr[11]),
    .rb_wr        (rb_wr),
    .rb_addr      (rb_addr),
    .rb_wdata     (rb_wdata),
    .rb_lock      (rb_lock),
    .gt_rb_ack    (gt_rb_ack),
    .gt_rb_rdata  (gt_rb_rdata),
    .gt_rb_err    (gt_rb_err),
    .gt_irq_closed(gt_irq_closed),
    .gt_idle      (gt_idle),
    .gt_wake      (gt_wake)
  );

  // The answer strobe is fixed by the latency; the data is taken at that stage of the chain.
  wire unused_ga;
  assign unused_ga = ga_valid;

  assign psf_irq_ev = {gt_irq_closed, irq_blk_q} & {2{pwr_run_rxcls_core}};
  assign psf_gate_wake   = gt_wake;

  // -----------------------------------------------------------------------------------------
  // Idle flag
  // -----------------------------------------------------------------------------------------
  reg  idle_q;
  wire busy_w;

  assign busy_w = rxm_valid || v_h0_q || v_h1_q || gq_valid_q || (|hq_v_q) || v_e1_q ||
                  v_e2_q || chg_m0_q || mtr_busy || rg_busy || rb_req_psfp || gt_rb_ack ||
                  irq_blk_q || st_valid_q || !gt_idle;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !busy_w;
    end
  end

  assign psf_idle = idle_q;

endmodule
