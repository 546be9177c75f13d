// Power-management model of the top-level tests, written from the power page ("Clock gating",
// "Quiesce") and the register map (pwr window, gate numbers, interrupt causes): register
// offsets and fields, gate names and domains, the gate of each register window, the drain
// bound PWR_Q_BOUND and the requirement's targets (every gated clock off within 64 core cycles
// of idle; quiesce accept within one maximum frame time plus 100 core cycles).
// vg_pwr_probe holds the bench's power probe (vg_pwr_if), set by the harness.
class vg_pwr_probe;
  static virtual vg_pwr_if vif;
endclass

class vg_pwr_model;
  // Gate numbers (register map, "Gate numbers").
  localparam int NG = 9;
  localparam int G_TXQ_HOST = 0;
  localparam int G_TXQ_CORE = 1;
  localparam int G_TSEL = 2;
  localparam int G_TXMM = 3;
  localparam int G_TXFR = 4;
  localparam int G_RXMAC = 5;
  localparam int G_RXCLS_CORE = 6;
  localparam int G_RXCLS_HOST = 7;
  localparam int G_STATS = 8;
  // pwr window.
  localparam bit [15:0] A_MAX_FRAME_LEN = 16'h0014;
  localparam bit [15:0] A_IRQ_CAUSE = 16'h0020;
  localparam bit [15:0] A_IRQ_MASK = 16'h0024;
  localparam bit [15:0] A_CG_EN = 16'h0040;
  localparam bit [15:0] A_CG_HOLD = 16'h0044;
  localparam bit [15:0] A_CG_STATUS = 16'h0048;
  localparam bit [15:0] A_Q_STATUS = 16'h004c;
  localparam bit [15:0] A_WAKE = 16'h0050;
  localparam bit [15:0] A_Q_BOUND = 16'h0054;
  localparam bit [15:0] A_Q_TIME = 16'h0058;
  // PWR_Q_STATUS fields.
  localparam int Q_RUN = 0;
  localparam int Q_DRAIN = 1;
  localparam int Q_QUIESCED = 2;
  localparam int Q_DENIED = 3;
  localparam int R_WAKE_PENDING = 8;
  localparam int R_BOUND = 9;
  localparam int R_FC_ACTIVE = 10;
  // Interrupt causes.
  localparam int IRQ_QUIESCE_ACC = 18;
  localparam int IRQ_QUIESCE_DENY = 19;
  localparam int IRQ_WAKE = 20;
  // Reset values and targets.
  localparam bit [8:0] CG_ALL = 9'h1ff;
  localparam int HOLD_RESET = 16;
  localparam int CG_OFF_TARGET = 64;  // requirement: gated within 64 cycles of idle
  localparam int Q_MARGIN = 100;  // requirement: one maximum frame time plus 100 cycles

  static string gate_name[NG] = '{
      "TXQ_HOST",
      "TXQ_CORE",
      "TSEL",
      "TXMM",
      "TXFR",
      "RXMAC",
      "RXCLS_CORE",
      "RXCLS_HOST",
      "STATS"
  };

  static function bit host_domain(int g);
    return g == G_TXQ_HOST || g == G_RXCLS_HOST;
  endfunction

  // Gate of a register window (address bits [15:12]); -1 for the windows that never wait.
  static function int window_gate(int w);
    case (w)
      4: return G_TXQ_CORE;
      5: return G_TSEL;
      6: return G_TXMM;
      7: return G_TXFR;
      8: return G_RXMAC;
      9: return G_RXCLS_CORE;
      11: return G_STATS;
      default: return -1;
    endcase
  endfunction

  // One RW register per gated window that no test traffic depends on, with the mask of its
  // field, for write-then-read checks while the window is closed.
  static function void window_scratch(int w, output bit [15:0] addr, output bit [31:0] mask);
    case (w)
      4: begin addr = 16'h4004; mask = 32'h0000_00f0; end  // TXQ_CT_THRESH (CT_EN 0)
      5: begin addr = 16'h503c; mask = 32'h0000_ffff; end  // GCL_GB_MARGIN (GATE_ENABLE 0)
      6: begin addr = 16'h6008; mask = 32'h0000_00ff; end  // TXMM_VERIFY_TIME (no verify)
      7: begin addr = 16'h7030; mask = 32'hffff_ffff; end  // TXFR_FC_SA_LO
      8: begin addr = 16'h8004; mask = 32'hffff_ffff; end  // RXM_STATION_LO
      9: begin addr = 16'h9178; mask = 32'hffff_ffff; end  // RXC_UC_LO[15] (entry not valid)
      default: begin addr = 16'hb010; mask = 32'hffff_ffff; end  // STATS_WR_HI
    endcase
  endfunction

  // Gates that can stop with PWR_CG_EN = m (power page, wake terms): a gate whose wake terms
  // include the enable of a gate held open stays open too. TXQ_CORE: TXQ_HOST and TSEL;
  // TXMM: TXQ_HOST (early TX wake); TSEL: TXMM; TXFR: TXMM; RXCLS_CORE: RXMAC; STATS:
  // TXQ_CORE, TXMM, TXFR, RXMAC, RXCLS_CORE. RXCLS_CORE and RXCLS_HOST follow each other's
  // idle flag, never the other's
  // enable or PWR_CG_EN bit, so a gate of the two that is held open does not hold the other.
  // RXMAC is no wake of TXMM (received frames open TXMM only through the merge-event input,
  // for a verify or respond event).
  static function bit [8:0] closable(bit [8:0] m);
    bit [8:0] c = m;
    for (int it = 0; it < NG; it++) begin
      if (!c[G_TXQ_HOST] || !c[G_TSEL]) c[G_TXQ_CORE] = 1'b0;
      if (!c[G_TXQ_HOST]) c[G_TXMM] = 1'b0;
      if (!c[G_TXMM]) c[G_TSEL] = 1'b0;
      if (!c[G_TXMM]) c[G_TXFR] = 1'b0;
      if (!c[G_RXMAC]) c[G_RXCLS_CORE] = 1'b0;
      if (!c[G_TXQ_CORE] || !c[G_TXMM] || !c[G_TXFR] || !c[G_RXMAC] || !c[G_RXCLS_CORE])
        c[G_STATS] = 1'b0;
    end
    return c;
  endfunction

  // A legal value for the scratch register of window w from a random word: TXQ_CT_THRESH
  // 64..112 octets, TXMM_VERIFY_TIME 1..64 ms, the others the word under the field mask.
  static function bit [31:0] scratch_value(int w, bit [31:0] r);
    bit [15:0] a;
    bit [31:0] m;
    window_scratch(w, a, m);
    if (w == 4) return 32'h40 + (r & 32'h30);
    if (w == 6) return 32'h1 + (r & 32'h3f);
    return r & m;
  endfunction

  // Maximum frame time at the active speed, core cycles: MAX_FRAME_LEN + 8 (preamble, SFD) + 12
  // (IPG) octets, (L + 20) / 8 at 25G and (L + 20) * 5 / 16 at 10G, rounded up.
  static function int unsigned max_frame_cycles(int unsigned max_len, bit s25g);
    int unsigned o = max_len + 20;
    return s25g ? (o + 7) / 8 : (o * 5 + 15) / 16;
  endfunction

  // PWR_Q_BOUND and the requirement's accept target (the same figure).
  static function int unsigned q_bound(int unsigned max_len, bit s25g);
    return max_frame_cycles(max_len, s25g) + Q_MARGIN;
  endfunction

  static function string mask_names(bit [8:0] m);
    string s = "";
    for (int g = 0; g < NG; g++)
      if (m[g]) s = {s, (s == "") ? "" : " ", gate_name[g]};
    return (s == "") ? "none" : s;
  endfunction
endclass
