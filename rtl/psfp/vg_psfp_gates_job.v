// vg_psfp_gates_job: datapath of the stream gates' list jobs: the list RAM and its port select,
// the P0..P3 registers of a prefetch or start job, the next cycle start (vg_gcl_next) and the
// job's results (next entry and the two cycle-start entries of the job's gate).
//
// Function: doc/uarch/psfp.rst, "Stream gates" ("Prefetch", "Cycle-start entry"). P0 reads
// entry i + 1 of the operational bank and forms cand = start + interval and sA; P1 captures it,
// reads entry 0 of the administrative bank and forms lim; P2 decides the wrap (forced for a
// start job) and reads entry 0 of the bank of the cycle at Sn; the results follow in P3. The
// register access (sw_take, between jobs) takes the RAM port in its cycle.
// Latency: the results are valid in P3 (combinational from the P2 registers and the RAM word);
// sw_rdata in the cycle after sw_take (vg_ram_sp, OREG = 0) and held until the next read.
// Handshakes: none; the caller sequences the job (p0..p2 strobes, st_take).
module vg_psfp_gates_job #(
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16
) (
  // Gated core clock; register reset (the RAM wrapper's output stage)
  input  wire                clk,
  input  wire                rst_n,
  // Job sequence: states, job start (start job or prefetch), gate, kind, start job's values
  input  wire                p0,
  input  wire                p1,
  input  wire                p2,
  input  wire                st_take,
  input  wire [         2:0] jg,
  input  wire                jst,
  input  wire                st_cfg,
  input  wire [        47:0] st_sec,
  input  wire [        29:0] st_ns,
  // Register access to the list RAM (between jobs)
  input  wire                sw_take,
  input  wire                sw_we,
  input  wire [         2:0] sw_gate,
  input  wire                sw_oper,
  input  wire [         3:0] sw_entry,
  input  wire [        63:0] sw_wdata,
  output wire [        63:0] sw_rdata,
  // Per gate state read by the job (flattened; gate g at [g*W +: W])
  input  wire [ 4*GATES-1:0] cidx,
  input  wire [64*GATES-1:0] cw,
  input  wire [48*GATES-1:0] cs_sec,
  input  wire [30*GATES-1:0] cs_ns,
  input  wire [31*GATES-1:0] coff,
  input  wire [48*GATES-1:0] sc_sec,
  input  wire [30*GATES-1:0] sc_ns,
  input  wire [ 5*GATES-1:0] olen,
  input  wire [30*GATES-1:0] ocyc,
  input  wire [30*GATES-1:0] oext,
  input  wire [   GATES-1:0] obank,
  input  wire [   GATES-1:0] pend,
  input  wire [   GATES-1:0] cctv,
  input  wire [48*GATES-1:0] ccts,
  input  wire [30*GATES-1:0] cctn,
  // Results (P3): next entry, its index, start, end offset, first of a cycle and switch
  output wire                j_wrap,
  output wire                j_cfg,
  output wire [        63:0] j_word,
  output wire [         3:0] j_idx,
  output wire [        47:0] j_sn_sec,
  output wire [        29:0] j_sn_ns,
  output wire [        31:0] j_off,
  // Results (P3): cycle-start entry, whether there is one and whether it is the switch
  output wire                j_bv,
  output wire                j_bcfg,
  output wire [        63:0] j_bw,
  output wire [        47:0] j_bs_sec,
  output wire [        29:0] j_bs_ns,
  // Results (P3): second cycle-start entry (entry 0 of the new list at CCT), whether there is one
  output wire                j_b2v,
  output wire [        63:0] j_b2w
);
  `include "vg_gcl_time.vh"
  `include "vg_psfp_gate_impl.vh"

  localparam integer EW = $clog2(GCL_ENTRIES);
  // RAM word address {gate, physical bank, entry}; GATES is padded to a power of two.
  localparam integer GW = $clog2(GATES);
  localparam integer DEPTH_P = (1 << GW) * 2 * GCL_ENTRIES;
  localparam integer RAW = $clog2(DEPTH_P);

  generate
    if (GATES < 2 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_job_gates u_param_error ();
    end
    if (GCL_ENTRIES < 2 || GCL_ENTRIES > 16 || (1 << EW) != GCL_ENTRIES) begin : g_check_ge
      vg_param_error_psfp_gates_job_gcl_entries u_param_error ();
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

  reg            jcut_q;  // the current entry is the list's last or has reached the cycle time
  reg  [   47:0] cand_sec_q;
  reg  [   29:0] cand_ns_q;
  reg  [   63:0] e1_q;  // entry i + 1
  reg  [   63:0] ea_q;  // entry 0 of the administrative bank
  reg            wrap_q;
  reg            jcfg_q;
  reg  [   47:0] sn_sec_q;
  reg  [   29:0] sn_ns_q;
  reg  [RAW-1:0] ram_addr_w;
  wire [ GW-1:0] jx_w;
  wire           n_use_cct;
  wire [   47:0] n_res_sec;
  wire [   29:0] n_res_ns;
  wire [   77:0] cand_w;
  wire           ram_ce_w;
  wire [   63:0] ram_rdata_w;
  wire [    4:0] inext_w;
  wire           wrap_w;
  wire           p2_bank_w;

  assign jx_w     = jg[GW-1:0];
  // P0: entry i + 1 of the operational bank, cand = start + interval, sA (vg_gcl_next).
  assign inext_w  = {1'b0, cidx[jg*4+:4]} + 5'd1;
  assign cand_w   = nadd(cs_sec[jg*48+:48], cs_ns[jg*30+:30], cw[jg*64+VG_PSG_ENT_IVL_LSB+:30]);
  // P2: wrap to entry 0 of the next cycle (forced for a start job).
  assign wrap_w   = jst || jcut_q || tge(cand_sec_q, cand_ns_q, n_res_sec, n_res_ns);

  always @(posedge clk) begin
    if (st_take) begin
      jcfg_q   <= st_cfg;
      sn_sec_q <= st_sec;
      sn_ns_q  <= st_ns;
    end
    if (p0) begin
      cand_sec_q <= cand_w[77:30];
      cand_ns_q  <= cand_w[29:0];
      jcut_q     <= (inext_w >= olen[jg*5+:5]) || (coff[jg*31+:31] >= {1'b0, ocyc[jg*30+:30]});
    end
    if (p1) begin
      e1_q <= ram_rdata_w;
    end
    if (p2) begin
      ea_q   <= ram_rdata_w;
      wrap_q <= wrap_w;
      if (!jst) begin
        jcfg_q   <= n_use_cct;
        sn_sec_q <= n_res_sec;
        sn_ns_q  <= n_res_ns;
      end
    end
  end

  vg_gcl_next u_next (
    .clk      (clk),
    .ld       (p0),
    .step     (p1),
    .base_sec (sc_sec[jg*48+:48]),
    .base_ns  (sc_ns[jg*30+:30]),
    .oct      (ocyc[jg*30+:30]),
    .octe     (oext[jg*30+:30]),
    .pend_ok  (1'b1),
    .cct_valid(pend[jx_w] && cctv[jx_w]),
    .cct_sec  (ccts[jg*48+:48]),
    .cct_ns   (cctn[jg*30+:30]),
    .use_cct  (n_use_cct),
    .res_sec  (n_res_sec),
    .res_ns   (n_res_ns)
  );

  // P3: the next entry, and the cycle-start entry: entry 0 at Sn after an entry i + 1; after a
  // wrap that is not the switch, entry 0 of the new list at CCT while a change is pending.
  assign j_wrap   = wrap_q;
  assign j_cfg    = jcfg_q;
  assign j_word   = wrap_q ? ram_rdata_w : e1_q;
  assign j_idx    = wrap_q ? 4'd0 : cidx[jg*4+:4] + 4'd1;
  assign j_sn_sec = wrap_q ? sn_sec_q : cand_sec_q;
  assign j_sn_ns  = wrap_q ? sn_ns_q : cand_ns_q;
  assign j_off    = wrap_q ? {2'b00, ram_rdata_w[VG_PSG_ENT_IVL_LSB+:30]} :
      {1'b0, coff[jg*31+:31]} + {2'b00, e1_q[VG_PSG_ENT_IVL_LSB+:30]};
  assign j_bv     = !wrap_q || (!jst && !jcfg_q && pend[jx_w] && cctv[jx_w]);
  assign j_bcfg   = wrap_q || jcfg_q;
  assign j_bw     = wrap_q ? ea_q : ram_rdata_w;
  assign j_bs_sec = wrap_q ? ccts[jg*48+:48] : sn_sec_q;
  assign j_bs_ns  = wrap_q ? cctn[jg*30+:30] : sn_ns_q;
  // After an entry i + 1 whose cycle-start entry is entry 0 of the running list at Sn while a
  // change is pending (so CCT is after Sn): entry 0 of the new list at CCT follows it.
  assign j_b2v    = !wrap_q && !jcfg_q && pend[jx_w] && cctv[jx_w];
  assign j_b2w    = ea_q;

  // List RAM: P0 reads entry i + 1, P1 entry 0 of the administrative bank, P2 entry 0 of the
  // next cycle's bank; the register access between jobs.
  assign p2_bank_w = (jst ? jcfg_q : n_use_cct) ^ obank[jx_w];
  assign ram_ce_w  = sw_take || p0 || p1 || p2;

  always @* begin
    if (sw_take) begin
      ram_addr_w = ram_addr(sw_gate[GW-1:0], sw_oper ^ !obank[sw_gate[GW-1:0]], sw_entry[EW-1:0]);
    end else if (p0) begin
      ram_addr_w = ram_addr(jx_w, obank[jx_w], inext_w[EW-1:0]);
    end else if (p1) begin
      ram_addr_w = ram_addr(jx_w, !obank[jx_w], {EW{1'b0}});
    end else begin
      ram_addr_w = ram_addr(jx_w, p2_bank_w, {EW{1'b0}});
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
    .we   (sw_take && sw_we),
    .addr (ram_addr_w),
    .wdata(sw_wdata),
    .rdata(ram_rdata_w)
  );

  assign sw_rdata = ram_rdata_w;

  wire unused_w = &{1'b0, sw_gate, sw_entry};

endmodule
