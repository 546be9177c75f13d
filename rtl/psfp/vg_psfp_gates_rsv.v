// vg_psfp_gates_rsv: the stream gates' one base-time resolver (vg_gcl_resolve) and its
// arbitration over the gates' requests (ConfigChangeTime of a change, start time of a restart).
//
// Function: doc/uarch/psfp.rst, "Stream gates", "Resolver sharing". When idle and no start job
// waits, the lowest gate with a request starts a resolution (rc_go or rr_go one cycle; a CCT
// request before a restart request of the same gate) from the administrative (CCT) or the
// operational (restart) base time and cycle time. A gate stopped, restarted or asked again
// while its resolution runs drops the result; otherwise rs_cct or rs_rst names the gate for
// one cycle, with rs_sec, rs_ns and rs_past (base before the time of the request).
// Latency: the result 4 to 117 cycles after the go (vg_gcl_resolve); rs_gate and rs_kind hold
// from the go until the next go.
// Handshakes: rc_req / rr_req are held by the engine until the go; the results are strobes.
module vg_psfp_gates_rsv #(
  parameter integer GATES   = 8,
  parameter integer LEAD_NS = 8192
) (
  // Gated core clock and datapath reset
  input  wire                clk,
  input  wire                dp_rst_n,
  // Registered PTP time
  input  wire [        47:0] time_sec,
  input  wire [        29:0] time_ns,
  // Requests, the events that drop a running resolution, a start job waiting
  input  wire [   GATES-1:0] rc_req,
  input  wire [   GATES-1:0] rr_req,
  input  wire [   GATES-1:0] stop,
  input  wire [   GATES-1:0] chg,
  input  wire [   GATES-1:0] step,
  input  wire                st_wait,
  // Administrative and operational base time and cycle time per gate
  input  wire [48*GATES-1:0] adm_base_sec,
  input  wire [30*GATES-1:0] adm_base_ns,
  input  wire [30*GATES-1:0] adm_cycle,
  input  wire [48*GATES-1:0] op_base_sec,
  input  wire [30*GATES-1:0] op_base_ns,
  input  wire [30*GATES-1:0] op_cycle,
  // Go strobes (the engine clears the request)
  output wire [   GATES-1:0] rc_go,
  output wire [   GATES-1:0] rr_go,
  // Result addressed to a gate, its gate and kind (1: CCT), time and past flag
  output wire [   GATES-1:0] rs_cct,
  output wire [   GATES-1:0] rs_rst,
  output reg  [         2:0] rs_gate,
  output reg                 rs_kind,
  output wire [        47:0] rs_sec,
  output wire [        29:0] rs_ns,
  output wire                rs_past,
  // A resolution runs
  output reg                 rs_run
);
  localparam integer G = GATES;
  localparam integer GW = $clog2(GATES);

  generate
    if (GATES < 2 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_rsv_gates u_param_error ();
    end
  endgenerate

  reg              kill_q;
  reg     [   2:0] rq_gate_w;
  reg              rq_any_w;
  wire    [GW-1:0] rq_ix_w;
  wire             rq_cct_w;
  wire             start_w;
  wire             done_w;
  wire             busy_w;
  wire             ok_w;
  wire    [ G-1:0] rq_hit_w;
  wire    [ G-1:0] hit_w;
  integer          k;

  always @* begin
    rq_gate_w = 3'd0;
    rq_any_w  = 1'b0;
    for (k = G - 1; k >= 0; k = k - 1) begin
      if (rc_req[k] || rr_req[k]) begin
        rq_gate_w = k[2:0];
        rq_any_w  = 1'b1;
      end
    end
  end

  assign rq_ix_w  = rq_gate_w[GW-1:0];
  assign rq_cct_w = rc_req[rq_ix_w];
  assign rq_hit_w = {{(G - 1) {1'b0}}, 1'b1} << rq_gate_w;
  assign start_w  = rq_any_w && !rs_run && !st_wait;
  assign rc_go    = start_w ? (rc_req & rq_hit_w) : {G{1'b0}};
  assign rr_go    = start_w ? (~rc_req & rr_req & rq_hit_w) : {G{1'b0}};

  vg_gcl_resolve #(
    .LEAD_NS(LEAD_NS)
  ) u_resolve (
    .clk     (clk),
    .rst_n   (dp_rst_n),
    .start   (start_w),
    .now_sec (time_sec),
    .now_ns  (time_ns),
    .base_sec(rq_cct_w ? adm_base_sec[rq_ix_w*48+:48] : op_base_sec[rq_ix_w*48+:48]),
    .base_ns (rq_cct_w ? adm_base_ns[rq_ix_w*30+:30] : op_base_ns[rq_ix_w*30+:30]),
    .cycle   (rq_cct_w ? adm_cycle[rq_ix_w*30+:30] : op_cycle[rq_ix_w*30+:30]),
    .busy    (busy_w),
    .done    (done_w),
    .res_sec (rs_sec),
    .res_ns  (rs_ns),
    .past    (rs_past)
  );

  // A gate stopped, restarted or asked again during its resolution drops the result.
  assign hit_w  = {{(G - 1) {1'b0}}, 1'b1} << rs_gate;
  assign ok_w   = rs_run && done_w && !kill_q && ((stop | rc_req | rr_req) & hit_w) == {G{1'b0}};
  assign rs_cct = (ok_w && rs_kind) ? hit_w : {G{1'b0}};
  assign rs_rst = (ok_w && !rs_kind) ? hit_w : {G{1'b0}};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      rs_run  <= 1'b0;
      rs_gate <= 3'd0;
      rs_kind <= 1'b0;
      kill_q  <= 1'b0;
    end else if (start_w) begin
      rs_run  <= 1'b1;
      rs_gate <= rq_gate_w;
      rs_kind <= rq_cct_w;
      kill_q  <= 1'b0;
    end else if (done_w) begin
      rs_run <= 1'b0;
    end else if (rs_run && ((stop | chg | step) & hit_w) != {G{1'b0}}) begin
      kill_q <= 1'b1;
    end
  end

  wire unused_w = &{1'b0, busy_w};

endmodule
