// vg_psfp_gates_eng: stream gate list engine: list RAM, per gate current and next entry, the
// prefetch and start sequencer, the shared base-time resolver, config change and bank swap.
//
// Function: doc/uarch/psfp.rst, "Stream gates". Per gate, every cycle in parallel: an armed
// next entry whose start the registered time has reached (ge_q) becomes current (take). One
// sequencer for all gates runs one four-cycle job at a time (P0..P3): a prefetch computes the
// next entry from the current one (vg_gcl_next for the next cycle start), a start job places
// entry 0 at a resolved time. One vg_gcl_resolve serves every gate's ConfigChangeTime and
// restart, one resolution at a time. The list RAM (vg_ram_sp, 64-bit words {gate, bank,
// entry}) has one port: the register access (sw_req) takes it in a cycle with no job running.
// Latency: time bus to time_q one edge, ge_q one more, take at the next edge (the state
// changes two edges after the time reaches a start); a job writes the next entry at the end of
// P3 and arms it one edge later. sw_done one cycle after the access takes the port.
// Handshakes: sw_req held until sw_done (one cycle); cfg_chg and the clears are strobes.
// Resets: dp_rst_n stops every list and clears status, operational values and requests;
// rst_n (register reset) clears the bank roles and the register access only.
module vg_psfp_gates_eng #(
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16
) (
  // Gated core clock; register reset (bank roles, register access) and datapath reset (lists)
  input  wire                clk,
  input  wire                rst_n,
  input  wire                dp_rst_n,
  // Registered PTP time (the caller registers the bus once) and the time step event
  input  wire [        47:0] time_sec,
  input  wire [        29:0] time_ns,
  input  wire                time_step,
  // Per gate configuration (levels) and the ConfigChange strobes
  input  wire [   GATES-1:0] cfg_en,
  input  wire [   GATES-1:0] cfg_chg,
  input  wire [   GATES-1:0] cfg_state,
  input  wire [   GATES-1:0] cfg_ipv_v,
  input  wire [ 3*GATES-1:0] cfg_ipv,
  input  wire [ 5*GATES-1:0] cfg_len,
  input  wire [48*GATES-1:0] cfg_base_sec,
  input  wire [30*GATES-1:0] cfg_base_ns,
  input  wire [30*GATES-1:0] cfg_cycle,
  input  wire [30*GATES-1:0] cfg_ext,
  input  wire [   GATES-1:0] clr_err,
  // List access of the register window: gate, operational (1) or administrative bank, entry
  input  wire                sw_req,
  input  wire                sw_we,
  input  wire [         2:0] sw_gate,
  input  wire                sw_oper,
  input  wire [         3:0] sw_entry,
  input  wire [        63:0] sw_wdata,
  output reg                 sw_done,
  output wire [        63:0] sw_rdata,
  // Gate state in effect (list or administrative), its entry fields, interval tag and take
  output wire [   GATES-1:0] g_state,
  output wire [   GATES-1:0] g_ipv_v,
  output wire [ 3*GATES-1:0] g_ipv,
  output wire [   GATES-1:0] g_oct_v,
  output wire [28*GATES-1:0] g_octmax,
  output wire [ 8*GATES-1:0] g_tag,
  output wire [   GATES-1:0] g_take,
  // Status and operational values per gate
  output wire [   GATES-1:0] st_pending,
  output wire [   GATES-1:0] st_cct_valid,
  output wire [   GATES-1:0] st_running,
  output wire [   GATES-1:0] st_oper_valid,
  output wire [   GATES-1:0] st_cfg_err,
  output wire [ 4*GATES-1:0] st_index,
  output wire [ 5*GATES-1:0] op_len,
  output wire [48*GATES-1:0] op_base_sec,
  output wire [30*GATES-1:0] op_base_ns,
  output wire [30*GATES-1:0] op_cycle,
  output wire [30*GATES-1:0] op_ext,
  output wire [48*GATES-1:0] cct_sec,
  output wire [30*GATES-1:0] cct_ns,
  // Power: no job, request or resolution; armed next entries and their start times (wake)
  output wire                busy,
  output wire [   GATES-1:0] nxt_rdy,
  output wire [78*GATES-1:0] nxt_start
);
  `include "vg_gcl_time.vh"
  `include "vg_psfp_gate_impl.vh"

  localparam integer G = GATES;
  localparam integer EW = $clog2(GCL_ENTRIES);
  // RAM word address {gate, physical bank, entry}; GATES is padded to a power of two.
  localparam integer GW = $clog2(GATES);
  localparam integer DEPTH_P = (1 << GW) * 2 * GCL_ENTRIES;
  localparam integer RAW = $clog2(DEPTH_P);

  generate
    if (GATES < 2 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_eng_gates u_param_error ();
    end
    if (GCL_ENTRIES < 2 || GCL_ENTRIES > 16 || (1 << EW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_psfp_gates_eng_gcl_entries u_param_error ();
    end
  endgenerate

  // RAW = GW + 1 + EW: the word address is the concatenation.
  function [RAW-1:0] ram_addr;
    input [GW-1:0] gate;
    input bank;
    input [EW-1:0] entry;
    begin
      ram_addr = {gate, bank, entry};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per gate state (flattened; gate g at [g*W +: W])
  // ---------------------------------------------------------------------------------------
  reg  [   G-1:0] run_q;
  reg  [   G-1:0] pend_q;
  reg  [   G-1:0] cctv_q;
  reg  [   G-1:0] operv_q;
  reg  [   G-1:0] obank_q;
  reg  [   G-1:0] err_q;
  reg  [ 5*G-1:0] olen_q;
  reg  [48*G-1:0] obs_q;
  reg  [30*G-1:0] obn_q;
  reg  [30*G-1:0] ocyc_q;
  reg  [30*G-1:0] oext_q;
  reg  [48*G-1:0] ccts_q;
  reg  [30*G-1:0] cctn_q;
  // Current entry: fields, interval, index, start, end offset in the cycle; cycle start.
  reg  [64*G-1:0] cw_q;
  reg  [ 4*G-1:0] cidx_q;
  reg  [48*G-1:0] cs_sec_q;
  reg  [30*G-1:0] cs_ns_q;
  reg  [31*G-1:0] coff_q;
  reg  [48*G-1:0] sc_sec_q;
  reg  [30*G-1:0] sc_ns_q;
  // Next entry: written (nv), armed (nrdy), first of a cycle, switch to the new list.
  reg  [   G-1:0] nv_q;
  reg  [   G-1:0] nrdy_q;
  reg  [   G-1:0] nfirst_q;
  reg  [   G-1:0] ncfg_q;
  reg  [64*G-1:0] nw_q;
  reg  [ 4*G-1:0] nidx_q;
  reg  [48*G-1:0] ns_sec_q;
  reg  [30*G-1:0] ns_ns_q;
  reg  [31*G-1:0] noff_q;
  reg  [   G-1:0] ge_q;
  reg  [ 8*G-1:0] tag_q;
  // Requests: prefetch, resolution of CCT (admin) or of a restart (oper).
  reg  [   G-1:0] pf_req_q;
  reg  [   G-1:0] rc_req_q;
  reg  [   G-1:0] rr_req_q;
  reg  [   G-1:0] en_q;
  wire [   G-1:0] take_w;
  wire [   G-1:0] stop_w;
  wire [   G-1:0] chg_w;
  wire [   G-1:0] step_w;

  // Sequencer and resolver results addressed to a gate (declared here, driven below).
  wire [   G-1:0] wr_nxt_w;
  wire [   G-1:0] rs_cct_w;  // CCT resolved for the gate
  wire [   G-1:0] rs_rst_w;  // restart start time resolved for the gate
  wire [   G-1:0] pf_go_w;  // a prefetch job starts for the gate
  wire [   G-1:0] rc_go_w;
  wire [   G-1:0] rr_go_w;
  wire            rs_past;
  wire [    47:0] rs_sec;
  wire [    29:0] rs_ns;
  wire            j_wrap_w;
  wire            j_cfg_w;
  wire [    47:0] j_sn_sec_w;
  wire [    29:0] j_sn_ns_w;
  wire [    63:0] j_word_w;
  wire [    31:0] j_off_w;
  wire [     3:0] j_idx_w;

  assign stop_w = ~cfg_en & (run_q | pend_q | nv_q | rc_req_q | rr_req_q);
  assign chg_w  = cfg_en & cfg_chg & ~pend_q;
  assign step_w = {G{time_step}} & cfg_en;

  genvar g;
  generate
    for (g = 0; g < G; g = g + 1) begin : g_gate
      // The gate's CCT as the prefetch sees it: pending and resolved.
      wire rise_w = cfg_en[g] && !en_q[g];
      wire restart_w = rise_w && operv_q[g] && !pend_q[g] && !cfg_chg[g] ||
          step_w[g] && !pend_q[g] && (run_q[g] || nv_q[g] || rr_req_q[g]);
      wire step_pend_w = step_w[g] && pend_q[g];
      // A resolved CCT for a running gate discards its prefetched entry (fetched again).
      wire refetch_w = rs_cct_w[g] && run_q[g];
      wire flush_w = stop_w[g] || restart_w || step_pend_w || refetch_w;

      assign take_w[g] = nrdy_q[g] && ge_q[g] && !flush_w;

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          en_q[g]     <= 1'b0;
          run_q[g]    <= 1'b0;
          pend_q[g]   <= 1'b0;
          cctv_q[g]   <= 1'b0;
          operv_q[g]  <= 1'b0;
          err_q[g]    <= 1'b0;
          nv_q[g]     <= 1'b0;
          nrdy_q[g]   <= 1'b0;
          pf_req_q[g] <= 1'b0;
          rc_req_q[g] <= 1'b0;
          rr_req_q[g] <= 1'b0;
          ge_q[g]     <= 1'b0;
          tag_q[g*8+:8] <= 8'd0;
          cidx_q[g*4+:4] <= 4'd0;
          ccts_q[g*48+:48] <= 48'd0;
          cctn_q[g*30+:30] <= 30'd0;
        end else begin
          en_q[g] <= cfg_en[g];
          ge_q[g] <= tge(time_sec, time_ns, ns_sec_q[g*48+:48], ns_ns_q[g*30+:30]);
          // Run, pending, CCT valid and the bank swap.
          if (stop_w[g]) begin
            run_q[g]  <= 1'b0;
            pend_q[g] <= 1'b0;
            cctv_q[g] <= 1'b0;
          end else if (restart_w || step_pend_w) begin
            run_q[g]  <= 1'b0;
            cctv_q[g] <= 1'b0;
          end else if (take_w[g]) begin
            if (nfirst_q[g]) begin
              run_q[g] <= 1'b1;
            end
            if (ncfg_q[g]) begin
              pend_q[g]  <= 1'b0;
              cctv_q[g]  <= 1'b0;
              operv_q[g] <= 1'b1;
            end
          end else if (chg_w[g]) begin
            pend_q[g] <= 1'b1;
          end else if (rs_cct_w[g]) begin
            cctv_q[g] <= 1'b1;
          end
          if (rs_cct_w[g] && rs_past && run_q[g]) begin
            err_q[g] <= 1'b1;
          end else if (clr_err[g]) begin
            err_q[g] <= 1'b0;
          end
          // Resolution requests.
          if (stop_w[g] || rc_go_w[g]) begin
            rc_req_q[g] <= 1'b0;
          end else if (chg_w[g] || step_pend_w) begin
            rc_req_q[g] <= 1'b1;
          end
          if (stop_w[g] || step_pend_w || rr_go_w[g]) begin
            rr_req_q[g] <= 1'b0;
          end else if (restart_w) begin
            rr_req_q[g] <= 1'b1;
          end
          // Next entry: written by a job, armed one edge later, gone at a take or a flush.
          if (flush_w || take_w[g]) begin
            nv_q[g]   <= 1'b0;
            nrdy_q[g] <= 1'b0;
          end else if (wr_nxt_w[g]) begin
            nv_q[g]   <= 1'b1;
            nrdy_q[g] <= 1'b0;
          end else begin
            nrdy_q[g] <= nv_q[g];
          end
          // Prefetch request: after every take and every refetch, while the list runs.
          if (stop_w[g] || restart_w || step_pend_w || pf_go_w[g]) begin
            pf_req_q[g] <= 1'b0;
          end else if (take_w[g] || refetch_w) begin
            pf_req_q[g] <= 1'b1;
          end
          if (take_w[g]) begin
            tag_q[g*8+:8]  <= tag_q[g*8+:8] + 8'd1;
            cidx_q[g*4+:4] <= nidx_q[g*4+:4];
          end
          // Status read by software (PSG_STATUS, PSG_CCT_*): reset, loaded with an enable.
          if (rs_cct_w[g]) begin
            ccts_q[g*48+:48] <= rs_sec;
            cctn_q[g*30+:30] <= rs_ns;
          end
        end
      end

      // Roles of the two physical banks: kept through a datapath reset, so that the
      // administrative list that software wrote stays administrative.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          obank_q[g] <= 1'b0;
        end else if (take_w[g] && ncfg_q[g]) begin
          obank_q[g] <= !obank_q[g];
        end
      end

      // Current entry and cycle start (datapath: loaded at a take).
      always @(posedge clk) begin
        if (take_w[g]) begin
          cw_q[g*64+:64]     <= nw_q[g*64+:64];
          cs_sec_q[g*48+:48] <= ns_sec_q[g*48+:48];
          cs_ns_q[g*30+:30]  <= ns_ns_q[g*30+:30];
          coff_q[g*31+:31]   <= noff_q[g*31+:31];
          if (nfirst_q[g]) begin
            sc_sec_q[g*48+:48] <= ns_sec_q[g*48+:48];
            sc_ns_q[g*30+:30]  <= ns_ns_q[g*30+:30];
          end
        end
        if (wr_nxt_w[g]) begin
          nw_q[g*64+:64]     <= j_word_w;
          nidx_q[g*4+:4]     <= j_idx_w;
          ns_sec_q[g*48+:48] <= j_sn_sec_w;
          ns_ns_q[g*30+:30]  <= j_sn_ns_w;
          noff_q[g*31+:31]   <= j_off_w[31] ? 31'h7fff_ffff : j_off_w[30:0];
          nfirst_q[g]        <= j_wrap_w;
          ncfg_q[g]          <= j_wrap_w && j_cfg_w;
        end
      end

      // Operational copies: the administrative values at the switch (the window refuses
      // writes to them while the change is pending, so they are the values of the change).
      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          olen_q[g*5+:5]    <= 5'd0;
          obs_q[g*48+:48]   <= 48'd0;
          obn_q[g*30+:30]   <= 30'd0;
          ocyc_q[g*30+:30]  <= 30'd0;
          oext_q[g*30+:30]  <= 30'd0;
        end else if (take_w[g] && ncfg_q[g]) begin
          olen_q[g*5+:5]    <= cfg_len[g*5+:5];
          obs_q[g*48+:48]   <= cfg_base_sec[g*48+:48];
          obn_q[g*30+:30]   <= cfg_base_ns[g*30+:30];
          ocyc_q[g*30+:30]  <= cfg_cycle[g*30+:30];
          oext_q[g*30+:30]  <= cfg_ext[g*30+:30];
        end
      end

      // Outputs: the list entry while running, else the administrative state and IPV.
      assign g_state[g]        = run_q[g] ? cw_q[g*64+VG_PSG_ENT_STATE] : cfg_state[g];
      assign g_ipv_v[g]        = run_q[g] ? cw_q[g*64+VG_PSG_ENT_IPV_V] : cfg_ipv_v[g];
      assign g_ipv[g*3+:3]     = run_q[g] ? cw_q[g*64+VG_PSG_ENT_IPV_LSB+:3] : cfg_ipv[g*3+:3];
      assign g_oct_v[g]        = run_q[g] && cw_q[g*64+VG_PSG_ENT_OCT_V];
      assign g_octmax[g*28+:28] = cw_q[g*64+VG_PSG_ENT_OCT_LSB+:28];
      assign st_index[g*4+:4]  = cidx_q[g*4+:4];
      assign nxt_start[g*78+:78] = {ns_sec_q[g*48+:48], ns_ns_q[g*30+:30]};
    end
  endgenerate

  assign g_tag         = tag_q;
  assign g_take        = take_w;
  assign st_pending    = pend_q;
  assign st_cct_valid  = cctv_q;
  assign st_running    = run_q;
  assign st_oper_valid = operv_q;
  assign st_cfg_err    = err_q;
  assign op_len        = olen_q;
  assign op_base_sec   = obs_q;
  assign op_base_ns    = obn_q;
  assign op_cycle      = ocyc_q;
  assign op_ext        = oext_q;
  assign cct_sec       = ccts_q;
  assign cct_ns        = cctn_q;
  assign nxt_rdy       = nrdy_q;

  // ---------------------------------------------------------------------------------------
  // Resolver: lowest gate with a request, when idle and no start job is waiting
  // ---------------------------------------------------------------------------------------
  reg             rs_run_q;
  reg     [  2:0] rs_gate_q;
  reg             rs_cct_q;  // resolving CCT (else a restart)
  reg             rs_kill_q;
  reg             st_pend_q;  // a start job waits for the sequencer
  reg     [  2:0] st_gate_q;
  reg             st_cfg_q;
  reg     [  2:0] rq_gate_w;
  reg             rq_any_w;
  wire            rs_start_w;
  wire            rs_done;
  wire            rs_busy;
  wire            rs_ok_w;
  wire    [G-1:0] rs_hit_w;
  integer         k;

  always @* begin
    rq_gate_w = 3'd0;
    rq_any_w  = 1'b0;
    for (k = G - 1; k >= 0; k = k - 1) begin
      if (rc_req_q[k] || rr_req_q[k]) begin
        rq_gate_w = k[2:0];
        rq_any_w  = 1'b1;
      end
    end
  end

  assign rs_start_w = rq_any_w && !rs_run_q && !st_pend_q;
  assign rc_go_w    = rs_start_w ? (rc_req_q & ({{(G - 1) {1'b0}}, 1'b1} << rq_gate_w)) : {G{1'b0}};
  assign rr_go_w    = rs_start_w ? (~rc_req_q & rr_req_q & ({{(G - 1) {1'b0}}, 1'b1} << rq_gate_w)) :
      {G{1'b0}};

  vg_gcl_resolve #(
    .LEAD_NS(VG_PSFP_GCL_LEAD_NS)
  ) u_resolve (
    .clk(clk),
    .rst_n(dp_rst_n),
    .start(rs_start_w),
    .now_sec(time_sec),
    .now_ns(time_ns),
    .base_sec(rc_req_q[rq_gate_w[GW-1:0]] ? cfg_base_sec[rq_gate_w*48+:48] : obs_q[rq_gate_w*48+:48]),
    .base_ns(rc_req_q[rq_gate_w[GW-1:0]] ? cfg_base_ns[rq_gate_w*30+:30] : obn_q[rq_gate_w*30+:30]),
    .cycle(rc_req_q[rq_gate_w[GW-1:0]] ? cfg_cycle[rq_gate_w*30+:30] : ocyc_q[rq_gate_w*30+:30]),
    .busy(rs_busy),
    .done(rs_done),
    .res_sec(rs_sec),
    .res_ns(rs_ns),
    .past(rs_past)
  );

  // A gate stopped, restarted or asked again during its resolution drops the result.
  assign rs_hit_w = {{(G - 1) {1'b0}}, 1'b1} << rs_gate_q;
  assign rs_ok_w  = rs_run_q && rs_done && !rs_kill_q &&
      ((stop_w | rc_req_q | rr_req_q) & rs_hit_w) == {G{1'b0}};
  assign rs_cct_w = (rs_ok_w && rs_cct_q) ? rs_hit_w : {G{1'b0}};
  assign rs_rst_w = (rs_ok_w && !rs_cct_q) ? rs_hit_w : {G{1'b0}};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      rs_run_q  <= 1'b0;
      rs_gate_q <= 3'd0;
      rs_cct_q  <= 1'b0;
      rs_kill_q <= 1'b0;
    end else if (rs_start_w) begin
      rs_run_q  <= 1'b1;
      rs_gate_q <= rq_gate_w;
      rs_cct_q  <= rc_req_q[rq_gate_w[GW-1:0]];
      rs_kill_q <= 1'b0;
    end else if (rs_done) begin
      rs_run_q <= 1'b0;
    end else if (rs_run_q && ((stop_w | chg_w | step_w) & rs_hit_w) != {G{1'b0}}) begin
      rs_kill_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequencer: P0..P3 (a start job enters at P2), the register access between jobs
  // ---------------------------------------------------------------------------------------
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_P0 = 3'd1;
  localparam [2:0] S_P1 = 3'd2;
  localparam [2:0] S_P2 = 3'd3;
  localparam [2:0] S_P3 = 3'd4;

  reg     [    2:0] sq_q;
  reg     [    2:0] sq_nx;
  reg     [    2:0] jg_q;  // gate of the job
  reg               jst_q;  // start job
  reg               jkill_q;
  reg               jcut_q;  // the current entry is the list's last or has reached the cycle time
  reg     [   47:0] cand_sec_q;
  reg     [   29:0] cand_ns_q;
  reg     [   63:0] e1_q;  // entry i + 1
  reg               wrap_q;
  reg               jcfg_q;
  reg     [   47:0] sn_sec_q;
  reg     [   29:0] sn_ns_q;
  reg     [    2:0] pf_gate_w;
  reg               pf_any_w;
  integer           m;
  wire              sw_take_w;
  wire              st_take_w;
  wire              pf_take_w;
  wire              n_use_cct;
  wire    [   47:0] n_res_sec;
  wire    [   29:0] n_res_ns;
  wire    [   77:0] cand_w;
  wire    [  G-1:0] jhit_w;
  wire    [  G-1:0] st_hit_w;
  wire              ram_ce_w;
  reg     [RAW-1:0] ram_addr_w;
  wire    [   63:0] ram_rdata_w;
  wire    [    4:0] inext_w;
  wire              wrap_w;

  always @* begin
    pf_gate_w = 3'd0;
    pf_any_w  = 1'b0;
    for (m = G - 1; m >= 0; m = m - 1) begin
      if (pf_req_q[m]) begin
        pf_gate_w = m[2:0];
        pf_any_w  = 1'b1;
      end
    end
  end

  assign sw_take_w = (sq_q == S_IDLE) && sw_req && !sw_done;
  assign st_take_w = (sq_q == S_IDLE) && !sw_take_w && st_pend_q;
  assign pf_take_w = (sq_q == S_IDLE) && !sw_take_w && !st_pend_q && pf_any_w;
  assign pf_go_w   = pf_take_w ? ({{(G - 1) {1'b0}}, 1'b1} << pf_gate_w) : {G{1'b0}};
  assign jhit_w    = {{(G - 1) {1'b0}}, 1'b1} << jg_q;
  assign st_hit_w  = {{(G - 1) {1'b0}}, 1'b1} << st_gate_q;

  always @* begin
    sq_nx = S_IDLE;
    case (sq_q)
      S_IDLE: sq_nx = st_take_w ? S_P2 : (pf_take_w ? S_P0 : S_IDLE);
      S_P0:   sq_nx = S_P1;
      S_P1:   sq_nx = S_P2;
      S_P2:   sq_nx = S_P3;
      default: sq_nx = S_IDLE;
    endcase
  end

  // The register access is served while the datapath is held in reset (sq_q is idle then).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_done <= 1'b0;
    end else begin
      sw_done <= sw_take_w;
    end
  end

  // Start jobs: a resolved CCT of a gate that does not run, or a resolved restart.
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      sq_q      <= S_IDLE;
      st_pend_q <= 1'b0;
      st_gate_q <= 3'd0;
      st_cfg_q  <= 1'b0;
      jkill_q   <= 1'b0;
    end else begin
      sq_q <= sq_nx;
      if (st_take_w || ((stop_w | step_w) & st_hit_w) != {G{1'b0}}) begin
        st_pend_q <= 1'b0;
      end else if ((rs_cct_w & ~run_q) != {G{1'b0}} || rs_rst_w != {G{1'b0}}) begin
        st_pend_q <= 1'b1;
        st_gate_q <= rs_gate_q;
        st_cfg_q  <= rs_cct_q;
      end
      if (st_take_w || pf_take_w) begin
        jkill_q <= 1'b0;
      end else if (((stop_w | step_w | rs_cct_w) & jhit_w) != {G{1'b0}}) begin
        jkill_q <= 1'b1;
      end
    end
  end

  // P0: entry i + 1 of the operational bank, cand = start + interval, sA (vg_gcl_next).
  assign inext_w  = {1'b0, cidx_q[jg_q*4+:4]} + 5'd1;
  assign cand_w   = nadd(cs_sec_q[jg_q*48+:48], cs_ns_q[jg_q*30+:30],
                         cw_q[jg_q*64+VG_PSG_ENT_IVL_LSB+:30]);
  // P2: wrap to entry 0 of the next cycle (forced for a start job).
  assign wrap_w   = jst_q || jcut_q || tge(cand_sec_q, cand_ns_q, n_res_sec, n_res_ns);

  always @(posedge clk) begin
    if (st_take_w) begin
      jg_q  <= st_gate_q;
      jst_q <= 1'b1;
      jcfg_q <= st_cfg_q;
    end else if (pf_take_w) begin
      jg_q  <= pf_gate_w;
      jst_q <= 1'b0;
    end
    if (sq_q == S_P0) begin
      cand_sec_q <= cand_w[77:30];
      cand_ns_q  <= cand_w[29:0];
      jcut_q     <= (inext_w >= olen_q[jg_q*5+:5]) ||
          (coff_q[jg_q*31+:31] >= {1'b0, ocyc_q[jg_q*30+:30]});
    end
    if (sq_q == S_P1) begin
      e1_q <= ram_rdata_w;
    end
    if (sq_q == S_P2) begin
      wrap_q <= wrap_w;
      if (!jst_q) begin
        jcfg_q   <= n_use_cct;
        sn_sec_q <= n_res_sec;
        sn_ns_q  <= n_res_ns;
      end
    end
    if (st_take_w) begin
      sn_sec_q <= rs_sec;
      sn_ns_q  <= rs_ns;
    end
  end

  vg_gcl_next u_next (
    .clk      (clk),
    .ld       (sq_q == S_P0),
    .step     (sq_q == S_P1),
    .base_sec (sc_sec_q[jg_q*48+:48]),
    .base_ns  (sc_ns_q[jg_q*30+:30]),
    .oct      (ocyc_q[jg_q*30+:30]),
    .octe     (oext_q[jg_q*30+:30]),
    .pend_ok  (1'b1),
    .cct_valid(pend_q[jg_q[GW-1:0]] && cctv_q[jg_q[GW-1:0]]),
    .cct_sec  (ccts_q[jg_q*48+:48]),
    .cct_ns   (cctn_q[jg_q*30+:30]),
    .use_cct  (n_use_cct),
    .res_sec  (n_res_sec),
    .res_ns   (n_res_ns)
  );

  // P3: the next entry of gate jg_q (unless killed).
  assign wr_nxt_w   = (sq_q == S_P3 && !jkill_q) ? jhit_w : {G{1'b0}};
  assign j_wrap_w   = wrap_q;
  assign j_cfg_w    = jcfg_q;
  assign j_word_w   = wrap_q ? ram_rdata_w : e1_q;
  assign j_idx_w    = wrap_q ? 4'd0 : cidx_q[jg_q*4+:4] + 4'd1;
  assign j_sn_sec_w = wrap_q ? sn_sec_q : cand_sec_q;
  assign j_sn_ns_w  = wrap_q ? sn_ns_q : cand_ns_q;
  assign j_off_w    = wrap_q ? {2'b00, ram_rdata_w[VG_PSG_ENT_IVL_LSB+:30]} :
      {1'b0, coff_q[jg_q*31+:31]} + {2'b00, e1_q[VG_PSG_ENT_IVL_LSB+:30]};

  // ---------------------------------------------------------------------------------------
  // List RAM: P0 reads entry i + 1, P2 entry 0 of a wrap; the register access between jobs
  // ---------------------------------------------------------------------------------------
  wire p2_rd_w = (sq_q == S_P2) && wrap_w;
  wire p2_bank_w = (jst_q ? jcfg_q : n_use_cct) ^ obank_q[jg_q[GW-1:0]];

  assign ram_ce_w = sw_take_w || (sq_q == S_P0) || p2_rd_w;

  always @* begin
    if (sw_take_w) begin
      ram_addr_w = ram_addr(sw_gate[GW-1:0], sw_oper ^ !obank_q[sw_gate[GW-1:0]], sw_entry[EW-1:0]);
    end else if (sq_q == S_P0) begin
      ram_addr_w = ram_addr(jg_q[GW-1:0], obank_q[jg_q[GW-1:0]], inext_w[EW-1:0]);
    end else begin
      ram_addr_w = ram_addr(jg_q[GW-1:0], p2_bank_w, {EW{1'b0}});
    end
  end

  vg_ram_sp #(
    .W    (VG_PSG_ENT_W),
    .DEPTH(DEPTH_P),
    .OREG (0)
  ) u_list (
    .clk  (clk),
    .rst_n(rst_n),
    .ce   (ram_ce_w),
    .we   (sw_take_w && sw_we),
    .addr (ram_addr_w),
    .wdata(sw_wdata),
    .rdata(ram_rdata_w)
  );

  assign sw_rdata = ram_rdata_w;
  assign busy     = (sq_q != S_IDLE) || st_pend_q || rs_run_q || (pf_req_q != {G{1'b0}}) ||
      (rc_req_q != {G{1'b0}}) || (rr_req_q != {G{1'b0}});

  wire unused_w = &{1'b0, rs_busy, sw_gate, sw_entry};

endmodule
