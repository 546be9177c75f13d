// Gate control list time functions, shared by the transmission selector's list modules, the
// base-time resolver, the next-start rule and the stream gates (doc/uarch/psfp.rst, "Shared
// list modules"). Times: 48-bit seconds, 30-bit nanoseconds below 10^9; durations below 10^9.
// Included inside each module that uses it; no include guard: functions are module scope.
// Normalizing add of a duration below 10^9 to a time. The sum and the sum minus 10^9 are
// formed in parallel from the operands (the second as one three-operand add), and the sign of
// the second selects; the seconds increment runs beside them.
function [77:0] nadd;
  input [47:0] sec;
  input [29:0] ns;
  input [29:0] d;
  reg [29:0] sum;  // used only when below 10^9, so 30 bits hold it
  reg [30:0] sum_m;  // signed: ns + d - 10^9 lies within +-10^9
  begin
    sum   = ns + d;
    sum_m = {1'b0, ns} + {1'b0, d} - 31'd1000000000;
    if (!sum_m[30]) begin
      nadd = {sec + 48'd1, sum_m[29:0]};
    end else begin
      nadd = {sec, sum};
    end
  end
endfunction

// a >= b for two times (seconds compared first).
function tge;
  input [47:0] a_sec;
  input [29:0] a_ns;
  input [47:0] b_sec;
  input [29:0] b_ns;
  begin
    tge = (a_sec > b_sec) || ((a_sec == b_sec) && (a_ns >= b_ns));
  end
endfunction

// a - b in ns, saturated to 0 below and to 2^31 - 1 above.
function [30:0] tdiff;
  input [47:0] a_sec;
  input [29:0] a_ns;
  input [47:0] b_sec;
  input [29:0] b_ns;
  reg [47:0] sd;
  reg [32:0] nd;
  reg [32:0] r;
  begin
    sd = a_sec - b_sec;
    nd = {3'b000, a_ns} - {3'b000, b_ns};
    if (sd[47]) begin
      r = 33'd0;
    end else if (sd == 48'd0) begin
      r = nd;
    end else if (sd == 48'd1) begin
      r = nd + 33'd1000000000;
    end else if (sd == 48'd2) begin
      r = nd + 33'd2000000000;
    end else begin
      r = {2'b00, 31'h7fff_ffff};
    end
    if (r[32]) begin
      tdiff = 31'd0;
    end else if (r[31]) begin
      tdiff = 31'h7fff_ffff;
    end else begin
      tdiff = r[30:0];
    end
  end
endfunction
