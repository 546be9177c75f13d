// vg_psfp_gates_eng: stream gate list engine: per gate current, next and cycle-start entries,
// the job sequencer, config change and bank swap.
//
// Function: doc/uarch/psfp.rst, "Stream gates". Per gate, every cycle in parallel: an armed
// next entry whose start the registered time has reached (ge_q) becomes current (take). One
// sequencer for all gates runs one four-cycle job at a time (P0..P3, datapath and list RAM in
// vg_psfp_gates_job): a prefetch computes the next entry from the current one, the cycle-start
// entry (entry 0 at the cycle start that may end the next entry) and, while a change is pending
// after that cycle start, a second one (entry 0 of the new list at CCT); a start job places
// entry 0 at a resolved time. A take loads the cycle-start entry as the next entry at once,
// armed, and the second into the first; the job of the new current entry then replaces them
// (by the same entry when the current one ends at that cycle start). vg_psfp_gates_rsv
// resolves ConfigChangeTime and restarts. The list RAM has one port: the register access
// (sw_req) takes it between jobs.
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

  generate
    if (GATES < 2 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_eng_gates u_param_error ();
    end
    if (GCL_ENTRIES < 2 || GCL_ENTRIES > 16 || (1 << EW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_psfp_gates_eng_gcl_entries u_param_error ();
    end
  endgenerate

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
  reg  [   G-1:0] nspec_q;  // loaded from the cycle-start entry, its job not yet written
  reg  [64*G-1:0] nw_q;
  reg  [ 4*G-1:0] nidx_q;
  reg  [48*G-1:0] ns_sec_q;
  reg  [30*G-1:0] ns_ns_q;
  reg  [31*G-1:0] noff_q;
  reg  [   G-1:0] ge_q;
  reg  [ 8*G-1:0] tag_q;
  // Cycle-start entry: valid, switch to the new list, word, start.
  reg  [   G-1:0] bv_q;
  reg  [   G-1:0] bcfg_q;
  reg  [64*G-1:0] bw_q;
  reg  [48*G-1:0] bs_sec_q;
  reg  [30*G-1:0] bs_ns_q;
  // Second cycle-start entry: entry 0 of the new list at CCT, after the first (valid, word).
  reg  [   G-1:0] b2v_q;
  reg  [64*G-1:0] b2w_q;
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
  wire [     2:0] rs_gate_w;
  wire            rs_kind_w;
  wire            rs_run_w;
  wire [    47:0] rs_sec;
  wire [    29:0] rs_ns;
  wire            j_wrap_w;
  wire            j_cfg_w;
  wire [    47:0] j_sn_sec_w;
  wire [    29:0] j_sn_ns_w;
  wire [    63:0] j_word_w;
  wire [    31:0] j_off_w;
  wire [     3:0] j_idx_w;
  wire            j_bv_w;
  wire            j_bcfg_w;
  wire [    63:0] j_bw_w;
  wire [    47:0] j_bs_sec_w;
  wire [    29:0] j_bs_ns_w;
  wire            j_b2v_w;
  wire [    63:0] j_b2w_w;

  assign stop_w = ~cfg_en & (run_q | pend_q | nv_q | rc_req_q | rr_req_q);
  assign chg_w  = cfg_en & cfg_chg & ~pend_q;
  assign step_w = {G{time_step}} & cfg_en;

  genvar g;
  generate
    for (g = 0; g < G; g = g + 1) begin : g_gate
      // The gate's CCT as the prefetch sees it: pending and resolved.
      wire rise_w = cfg_en[g] && !en_q[g];
      // A time step in the cycle of a ConfigChange counts as a step with the change pending.
      wire pend_w = pend_q[g] || chg_w[g];
      wire restart_w = rise_w && operv_q[g] && !pend_q[g] && !cfg_chg[g] ||
          step_w[g] && !pend_w && (run_q[g] || nv_q[g] || rr_req_q[g]);
      wire step_pend_w = step_w[g] && pend_w;
      // A resolved CCT for a running gate discards its prefetched entry (fetched again).
      wire refetch_w = rs_cct_w[g] && run_q[g];
      wire flush_w = stop_w[g] || restart_w || step_pend_w || refetch_w;

      // A job that writes the entry already loaded from the cycle-start entry (a wrap to the
      // same cycle start) leaves it armed: its start, and so its compare, are unchanged.
      wire same_w = nspec_q[g] && j_wrap_w && (j_cfg_w == ncfg_q[g]);
      // A take loads the cycle-start entry armed: its compare is formed from bs at that edge
      // (the select is the take without its flush terms; a flushed entry is not armed).
      wire ldb_w = nrdy_q[g] && ge_q[g] && bv_q[g];
      wire [47:0] cmp_sec_w = ldb_w ? bs_sec_q[g*48+:48] : ns_sec_q[g*48+:48];
      wire [29:0] cmp_ns_w = ldb_w ? bs_ns_q[g*30+:30] : ns_ns_q[g*30+:30];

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
          bv_q[g]     <= 1'b0;
          b2v_q[g]    <= 1'b0;
          nspec_q[g]  <= 1'b0;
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
          ge_q[g] <= tge(time_sec, time_ns, cmp_sec_w, cmp_ns_w);
          // Run, pending and CCT valid. A ConfigChange is taken in any cycle but a stop (it
          // may coincide with an entry change); a take that switches ends it, and a change is
          // only requested while none is pending, so the two never meet.
          if (stop_w[g]) begin
            run_q[g]  <= 1'b0;
            pend_q[g] <= 1'b0;
            cctv_q[g] <= 1'b0;
          end else begin
            if (restart_w || step_pend_w) begin
              run_q[g] <= 1'b0;
            end else if (take_w[g] && nfirst_q[g]) begin
              run_q[g] <= 1'b1;
            end
            if (restart_w || step_pend_w || take_w[g] && ncfg_q[g]) begin
              cctv_q[g] <= 1'b0;
            end else if (rs_cct_w[g]) begin
              cctv_q[g] <= 1'b1;
            end
            if (take_w[g] && ncfg_q[g]) begin
              pend_q[g]  <= 1'b0;
              operv_q[g] <= 1'b1;
            end else if (chg_w[g]) begin
              pend_q[g] <= 1'b1;
            end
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
          // Next entry: written by a job (armed one edge later) or, at a take, from the
          // cycle-start entry (armed); gone at a flush. A take comes before a job's write in
          // the same cycle (the job was for the entry taken before; the take also kills it).
          // A take moves the second cycle-start entry into the first; each is used once.
          if (flush_w) begin
            nv_q[g]   <= 1'b0;
            nrdy_q[g] <= 1'b0;
          end else if (take_w[g]) begin
            nv_q[g]   <= bv_q[g];
            nrdy_q[g] <= bv_q[g];
          end else if (wr_nxt_w[g]) begin
            nv_q[g]   <= 1'b1;
            nrdy_q[g] <= same_w ? nv_q[g] : 1'b0;
          end else begin
            nrdy_q[g] <= nv_q[g];
          end
          if (flush_w) begin
            bv_q[g] <= 1'b0;
          end else if (take_w[g]) begin
            bv_q[g] <= b2v_q[g];
          end else if (wr_nxt_w[g]) begin
            bv_q[g] <= j_bv_w;
          end
          if (flush_w || take_w[g]) begin
            b2v_q[g] <= 1'b0;
          end else if (wr_nxt_w[g]) begin
            b2v_q[g] <= j_b2v_w;
          end
          if (flush_w) begin
            nspec_q[g] <= 1'b0;
          end else if (take_w[g]) begin
            nspec_q[g] <= bv_q[g];
          end else if (wr_nxt_w[g]) begin
            nspec_q[g] <= 1'b0;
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
        if (take_w[g] && bv_q[g]) begin
          nw_q[g*64+:64]     <= bw_q[g*64+:64];
          nidx_q[g*4+:4]     <= 4'd0;
          ns_sec_q[g*48+:48] <= bs_sec_q[g*48+:48];
          ns_ns_q[g*30+:30]  <= bs_ns_q[g*30+:30];
          noff_q[g*31+:31]   <= {1'b0, bw_q[g*64+VG_PSG_ENT_IVL_LSB+:30]};
          nfirst_q[g]        <= 1'b1;
          ncfg_q[g]          <= bcfg_q[g];
        end else if (wr_nxt_w[g]) begin
          nw_q[g*64+:64]     <= j_word_w;
          nidx_q[g*4+:4]     <= j_idx_w;
          ns_sec_q[g*48+:48] <= j_sn_sec_w;
          ns_ns_q[g*30+:30]  <= j_sn_ns_w;
          noff_q[g*31+:31]   <= j_off_w[31] ? 31'h7fff_ffff : j_off_w[30:0];
          nfirst_q[g]        <= j_wrap_w;
          ncfg_q[g]          <= j_wrap_w && j_cfg_w;
        end
        // The second cycle-start entry starts at CCT (a refetch, which changes CCT, flushes it).
        if (take_w[g]) begin
          bw_q[g*64+:64]     <= b2w_q[g*64+:64];
          bs_sec_q[g*48+:48] <= ccts_q[g*48+:48];
          bs_ns_q[g*30+:30]  <= cctn_q[g*30+:30];
          bcfg_q[g]          <= 1'b1;
        end else if (wr_nxt_w[g]) begin
          bw_q[g*64+:64]     <= j_bw_w;
          bs_sec_q[g*48+:48] <= j_bs_sec_w;
          bs_ns_q[g*30+:30]  <= j_bs_ns_w;
          bcfg_q[g]          <= j_bcfg_w;
        end
        if (wr_nxt_w[g]) begin
          b2w_q[g*64+:64] <= j_b2w_w;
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
  // Resolver (one for all gates; it does not start while a start job waits)
  // ---------------------------------------------------------------------------------------
  reg       st_pend_q;  // a start job waits for the sequencer
  reg [2:0] st_gate_q;
  reg       st_cfg_q;

  vg_psfp_gates_rsv #(
    .GATES  (G),
    .LEAD_NS(VG_PSFP_GCL_LEAD_NS)
  ) u_rsv (
    .clk         (clk),
    .dp_rst_n    (dp_rst_n),
    .time_sec    (time_sec),
    .time_ns     (time_ns),
    .rc_req      (rc_req_q),
    .rr_req      (rr_req_q),
    .stop        (stop_w),
    .chg         (chg_w),
    .step        (step_w),
    .st_wait     (st_pend_q),
    .adm_base_sec(cfg_base_sec),
    .adm_base_ns (cfg_base_ns),
    .adm_cycle   (cfg_cycle),
    .op_base_sec (obs_q),
    .op_base_ns  (obn_q),
    .op_cycle    (ocyc_q),
    .rc_go       (rc_go_w),
    .rr_go       (rr_go_w),
    .rs_cct      (rs_cct_w),
    .rs_rst      (rs_rst_w),
    .rs_gate     (rs_gate_w),
    .rs_kind     (rs_kind_w),
    .rs_sec      (rs_sec),
    .rs_ns       (rs_ns),
    .rs_past     (rs_past),
    .rs_run      (rs_run_w)
  );

  // ---------------------------------------------------------------------------------------
  // Sequencer: P0..P3 (a start job enters at P2), the register access between jobs
  // ---------------------------------------------------------------------------------------
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_P0 = 3'd1;
  localparam [2:0] S_P1 = 3'd2;
  localparam [2:0] S_P2 = 3'd3;
  localparam [2:0] S_P3 = 3'd4;

  reg     [  2:0] sq_q;
  reg     [  2:0] sq_nx;
  reg     [  2:0] jg_q;  // gate of the job
  reg             jst_q;  // start job
  reg             jkill_q;
  reg     [  2:0] pf_gate_w;
  reg             pf_any_w;
  integer         m;
  wire            sw_take_w;
  wire            st_take_w;
  wire            pf_take_w;
  wire    [G-1:0] jhit_w;
  wire    [G-1:0] st_hit_w;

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
        st_gate_q <= rs_gate_w;
        st_cfg_q  <= rs_kind_w;
      end
      // A take of the job's gate (from its cycle-start entry) changes the current entry.
      if (st_take_w || pf_take_w) begin
        jkill_q <= 1'b0;
      end else if (((stop_w | step_w | rs_cct_w | take_w) & jhit_w) != {G{1'b0}}) begin
        jkill_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (st_take_w) begin
      jg_q  <= st_gate_q;
      jst_q <= 1'b1;
    end else if (pf_take_w) begin
      jg_q  <= pf_gate_w;
      jst_q <= 1'b0;
    end
  end

  // P3: the next entry of gate jg_q (unless killed) and its cycle-start entry, from the job
  // datapath; a take of that gate in the same cycle takes precedence over the write.
  assign wr_nxt_w = (sq_q == S_P3 && !jkill_q) ? jhit_w : {G{1'b0}};

  vg_psfp_gates_job #(
    .GATES      (G),
    .GCL_ENTRIES(GCL_ENTRIES)
  ) u_job (
    .clk     (clk),
    .rst_n   (rst_n),
    .p0      (sq_q == S_P0),
    .p1      (sq_q == S_P1),
    .p2      (sq_q == S_P2),
    .st_take (st_take_w),
    .jg      (jg_q),
    .jst     (jst_q),
    .st_cfg  (st_cfg_q),
    .st_sec  (rs_sec),
    .st_ns   (rs_ns),
    .sw_take (sw_take_w),
    .sw_we   (sw_we),
    .sw_gate (sw_gate),
    .sw_oper (sw_oper),
    .sw_entry(sw_entry),
    .sw_wdata(sw_wdata),
    .sw_rdata(sw_rdata),
    .cidx    (cidx_q),
    .cw      (cw_q),
    .cs_sec  (cs_sec_q),
    .cs_ns   (cs_ns_q),
    .coff    (coff_q),
    .sc_sec  (sc_sec_q),
    .sc_ns   (sc_ns_q),
    .olen    (olen_q),
    .ocyc    (ocyc_q),
    .oext    (oext_q),
    .obank   (obank_q),
    .pend    (pend_q),
    .cctv    (cctv_q),
    .ccts    (ccts_q),
    .cctn    (cctn_q),
    .j_wrap  (j_wrap_w),
    .j_cfg   (j_cfg_w),
    .j_word  (j_word_w),
    .j_idx   (j_idx_w),
    .j_sn_sec(j_sn_sec_w),
    .j_sn_ns (j_sn_ns_w),
    .j_off   (j_off_w),
    .j_bv    (j_bv_w),
    .j_bcfg  (j_bcfg_w),
    .j_bw    (j_bw_w),
    .j_bs_sec(j_bs_sec_w),
    .j_bs_ns (j_bs_ns_w),
    .j_b2v   (j_b2v_w),
    .j_b2w   (j_b2w_w)
  );

  assign busy     = (sq_q != S_IDLE) || st_pend_q || rs_run_w || (pf_req_q != {G{1'b0}}) ||
      (rc_req_q != {G{1'b0}}) || (rr_req_q != {G{1'b0}});


endmodule
