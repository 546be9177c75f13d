// vg_gcl_resolve: first cycle start of a schedule at or after a time, without a divide.
//
// Function: on start, with N = now + LEAD_NS: result = base when base >= N, else the
// first base + k * cycle at or after N. The remainder r = (N - base) mod cycle is built
// bit-serially over the mixed seconds/nanoseconds difference (Ds seconds, Dn ns):
// rs = Ds mod cycle (48 steps), a = rs * 10^9 mod cycle (30 steps over the bits of 10^9),
// rn = Dn mod cycle (30 steps), r = (a + rn) mod cycle; result = N + (cycle - r), or N when
// r = 0. Every state does at most one add or subtract of up to 48 bits and a select (the
// resolution is not on a per-frame path, so cycles are spent instead of logic depth).
// past: base is before now (the time of the request).
// Latency: done pulses 4 cycles after start when base >= N, else 117 cycles after it;
// result and past hold until the next start. A start while busy restarts.
// Handshakes: start one cycle; done one cycle.
module vg_gcl_resolve #(
  parameter integer LEAD_NS = 8192  // lead of the result over now, ns, 1 to 999999999
) (
  // Clock and reset
  input  wire        clk,
  input  wire        rst_n,
  // Request
  input  wire        start,
  input  wire [47:0] now_sec,
  input  wire [29:0] now_ns,
  input  wire [47:0] base_sec,
  input  wire [29:0] base_ns,
  input  wire [29:0] cycle,
  // Result
  output reg         busy,
  output reg         done,
  output reg  [47:0] res_sec,
  output reg  [29:0] res_ns,
  output reg         past
);
  `include "vg_gcl_time.vh"

  generate
    if (LEAD_NS < 1 || LEAD_NS > 999999999) begin : g_check_lead
      vg_param_error_gcl_resolve_lead_ns u_param_error ();
    end
  endgenerate

  localparam [29:0] LEAD = LEAD_NS[29:0];

  // States.
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LEAD = 4'd1;  // N = now + lead
  localparam [3:0] ST_DIFF = 4'd2;  // base >= N; raw differences of ns and seconds
  localparam [3:0] ST_BRW = 4'd3;  // base >= N: done; else Dn, Ds with the ns borrow
  localparam [3:0] ST_SEC = 4'd4;  // rs = Ds mod cycle
  localparam [3:0] ST_PRE = 4'd5;  // rs - cycle, rs - 2 cycle for the product steps
  localparam [3:0] ST_MUL = 4'd6;  // a = rs * 10^9 mod cycle
  localparam [3:0] ST_NS = 4'd7;  // rn = Dn mod cycle
  localparam [3:0] ST_ADD = 4'd8;  // a + rn
  localparam [3:0] ST_MOD = 4'd9;  // r = (a + rn) mod cycle
  localparam [3:0] ST_SUB = 4'd10;  // cycle - r, or 0 when r = 0
  localparam [3:0] ST_FIN = 4'd11;  // result = N + (cycle - r)
  localparam [29:0] BILLION = 30'd1000000000;
  localparam [5:0] SEC_STEPS = 6'd48;
  localparam [5:0] NS_STEPS = 6'd30;

  reg [ 3:0] st_q;
  reg [ 5:0] step_q;  // steps left in ST_SEC, ST_MUL, ST_NS
  reg [47:0] now_sec_q;
  reg [29:0] now_ns_q;
  reg [47:0] n_sec_q;
  reg [29:0] n_ns_q;
  reg [47:0] b_sec_q;
  reg [29:0] b_ns_q;
  reg [29:0] t_q;  // cycle
  reg        b_ge_n_q;  // base >= N
  reg [47:0] ds_q;  // seconds difference, shifted left one bit per step
  reg [30:0] dn_q;  // ns difference (raw in ST_BRW), shifted left one bit per step
  reg [30:0] rs_q;  // below cycle
  reg [32:0] rsm1_q;  // rs - cycle (two's complement)
  reg [32:0] rsm2_q;  // rs - 2 cycle
  reg [32:0] mt1_q;  // -cycle
  reg [32:0] mt2_q;  // -2 cycle
  reg [32:0] a_q;  // below cycle (a + rn in ST_MOD)
  reg [30:0] rn_q;  // below cycle
  reg [29:0] add_q;  // cycle - r

  // One remainder step: 2 * r + bit, minus the cycle when it reaches it (the subtract's borrow
  // selects, so the step is one subtract and a select).
  function [30:0] rstep;
    input [30:0] r;
    input bit_in;
    input [29:0] t;
    reg [31:0] x;  // below 2^31 (r is below the cycle)
    reg [31:0] d;  // signed: x - t lies within (-2^30, 2^31)
    begin
      x = {r, bit_in};
      d = x - {2'b00, t};
      rstep = d[31] ? x[30:0] : d[30:0];
    end
  endfunction

  // Product step: 2a + bit * rs reduced by 0, 1 or 2 cycles. The three candidates are formed
  // in parallel, each as 2a plus one precomputed operand, and the largest reduction that stays
  // non-negative is taken.
  wire        mul_bit = BILLION[step_q[4:0]-5'd1];
  wire [32:0] a2 = {a_q[31:0], 1'b0};
  wire [32:0] ax0 = a2 + (mul_bit ? {2'b00, rs_q} : 33'd0);
  wire [32:0] ax1 = a2 + (mul_bit ? rsm1_q : mt1_q);
  wire [32:0] ax2 = a2 + (mul_bit ? rsm2_q : mt2_q);
  wire [32:0] a_nx = !ax2[32] ? ax2 : (!ax1[32] ? ax1 : ax0);
  // Final remainder: a + rn reduced by one cycle.
  wire [32:0] r_red = a_q + mt1_q;
  wire [32:0] r_fin = r_red[32] ? a_q : r_red;
  // Raw differences (ST_DIFF) and their borrow correction (ST_BRW).
  wire        b_ge_n = tge(b_sec_q, b_ns_q, n_sec_q, n_ns_q);
  wire [30:0] dn_raw = {1'b0, n_ns_q} - {1'b0, b_ns_q};
  wire [47:0] ds_raw = n_sec_q - b_sec_q;
  wire        borrow = dn_q[30];
  wire [30:0] dn_fix = dn_q + {1'b0, BILLION};
  wire [47:0] ds_fix = ds_q - 48'd1;
  wire [77:0] n_w = nadd(now_sec_q, now_ns_q, LEAD);
  wire [77:0] fin_w = nadd(n_sec_q, n_ns_q, add_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= ST_IDLE;
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        st_q <= ST_LEAD;
        busy <= 1'b1;
      end else begin
        case (st_q)
          ST_LEAD: st_q <= ST_DIFF;
          ST_DIFF: st_q <= ST_BRW;
          ST_BRW: begin
            if (b_ge_n_q) begin
              st_q <= ST_IDLE;
              busy <= 1'b0;
              done <= 1'b1;
            end else begin
              st_q <= ST_SEC;
            end
          end
          ST_SEC: st_q <= (step_q == 6'd1) ? ST_PRE : ST_SEC;
          ST_PRE: st_q <= ST_MUL;
          ST_MUL: st_q <= (step_q == 6'd1) ? ST_NS : ST_MUL;
          ST_NS:  st_q <= (step_q == 6'd1) ? ST_ADD : ST_NS;
          ST_ADD: st_q <= ST_MOD;
          ST_MOD: st_q <= ST_SUB;
          ST_SUB: st_q <= ST_FIN;
          ST_FIN: begin
            st_q <= ST_IDLE;
            busy <= 1'b0;
            done <= 1'b1;
          end
          default: st_q <= ST_IDLE;
        endcase
      end
    end
  end

  // Step counter: 48 in ST_SEC, then 30 in ST_MUL (loaded in ST_PRE) and 30 in ST_NS.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 6'd0;
    end else if (st_q == ST_BRW) begin
      step_q <= SEC_STEPS;
    end else if ((st_q == ST_PRE) || ((st_q == ST_MUL) && (step_q == 6'd1))) begin
      step_q <= NS_STEPS;
    end else if (step_q != 6'd0) begin
      step_q <= step_q - 6'd1;
    end
  end

  // Request capture; N in ST_LEAD.
  always @(posedge clk) begin
    if (start) begin
      now_sec_q <= now_sec;
      now_ns_q  <= now_ns;
      b_sec_q   <= base_sec;
      b_ns_q    <= base_ns;
      t_q       <= cycle;
      past      <= (base_sec < now_sec) || ((base_sec == now_sec) && (base_ns < now_ns));
    end
    if (st_q == ST_LEAD) begin
      n_sec_q <= n_w[77:30];
      n_ns_q  <= n_w[29:0];
    end
  end

  // Differences and remainder steps.
  always @(posedge clk) begin
    case (st_q)
      ST_DIFF: begin
        b_ge_n_q <= b_ge_n;
        ds_q     <= ds_raw;
        dn_q     <= dn_raw;
        mt1_q    <= 33'd0 - {3'b000, t_q};
        mt2_q    <= 33'd0 - {2'b00, t_q, 1'b0};
      end
      ST_BRW: begin
        ds_q <= borrow ? ds_fix : ds_q;
        dn_q <= borrow ? dn_fix : dn_q;
        rs_q <= 31'd0;
        a_q  <= 33'd0;
        rn_q <= 31'd0;
      end
      ST_SEC: begin
        rs_q <= rstep(rs_q, ds_q[47], t_q);
        ds_q <= {ds_q[46:0], 1'b0};
      end
      ST_PRE: begin
        rsm1_q <= {2'b00, rs_q} + mt1_q;
        rsm2_q <= {2'b00, rs_q} + mt2_q;
      end
      ST_MUL: a_q <= a_nx;
      ST_NS: begin
        rn_q <= rstep(rn_q, dn_q[29], t_q);
        dn_q <= {dn_q[29:0], 1'b0};
      end
      ST_ADD: a_q <= a_q + {2'b00, rn_q};
      ST_MOD: a_q <= r_fin;
      ST_SUB: add_q <= (a_q[29:0] == 30'd0) ? 30'd0 : (t_q - a_q[29:0]);
      default: a_q <= a_q;
    endcase
  end

  // Result (reset: the register window shows ConfigChangeTime 0 before the first request).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_sec <= 48'd0;
      res_ns  <= 30'd0;
    end else if (st_q == ST_BRW && b_ge_n_q) begin
      res_sec <= b_sec_q;
      res_ns  <= b_ns_q;
    end else if (st_q == ST_FIN) begin
      res_sec <= fin_w[77:30];
      res_ns  <= fin_w[29:0];
    end
  end

endmodule
