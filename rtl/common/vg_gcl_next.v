// vg_gcl_next: next cycle start of a gate control list (the standard's SetCycleStartTime).
//
// Function: from a cycle start S of a list with cycle time OCT and extension OCTE: sA = S +
// OCT (loaded with ld), lim = sA + OCTE (loaded with step, the cycle after ld); then res = CCT
// when the change may take this start (pend_ok at ld), ConfigChangeTime is valid and CCT <=
// lim, else sA (use_cct says which). A change whose ConfigChangeTime falls inside the cycle
// truncates it; one within OCTE after its end extends it. Used by the transmission selector's
// cycle timer and by the stream gates' prefetch (doc/uarch/psfp.rst, "Shared list modules").
// Latency: res and use_cct are valid from the cycle after step (combinational from the
// registers and the CCT inputs) and hold until the next ld.
// Handshakes: none; ld and step are one-cycle strobes of the caller's sequence.
module vg_gcl_next (
  // Clock (the registers are datapath: loaded only by ld and step)
  input  wire        clk,
  // Sequence strobes
  input  wire        ld,
  input  wire        step,
  // Cycle start, cycle time, extension, whether a pending change may take this start
  input  wire [47:0] base_sec,
  input  wire [29:0] base_ns,
  input  wire [29:0] oct,
  input  wire [29:0] octe,
  input  wire        pend_ok,
  // ConfigChangeTime
  input  wire        cct_valid,
  input  wire [47:0] cct_sec,
  input  wire [29:0] cct_ns,
  // Result
  output wire        use_cct,
  output wire [47:0] res_sec,
  output wire [29:0] res_ns
);
  `include "vg_gcl_time.vh"

  reg  [47:0] sa_sec_q;
  reg  [29:0] sa_ns_q;
  reg  [29:0] ext_q;
  reg         pend_q;
  reg  [47:0] lim_sec_q;
  reg  [29:0] lim_ns_q;
  wire [77:0] sa_w;
  wire [77:0] lim_w;

  assign sa_w  = nadd(base_sec, base_ns, oct);
  assign lim_w = nadd(sa_sec_q, sa_ns_q, ext_q);

  always @(posedge clk) begin
    if (ld) begin
      sa_sec_q <= sa_w[77:30];
      sa_ns_q  <= sa_w[29:0];
      ext_q    <= octe;
      pend_q   <= pend_ok;
    end else if (step) begin
      lim_sec_q <= lim_w[77:30];
      lim_ns_q  <= lim_w[29:0];
    end
  end

  assign use_cct = pend_q && cct_valid && tge(lim_sec_q, lim_ns_q, cct_sec, cct_ns);
  assign res_sec = use_cct ? cct_sec : sa_sec_q;
  assign res_ns  = use_cct ? cct_ns : sa_ns_q;

endmodule
