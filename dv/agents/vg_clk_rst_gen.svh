// Clock and reset generator of one domain: sets the period (nominal frequency in MHz and a
// ppm offset, positive is faster) and drives the active-low reset. Reset assertion is
// asynchronous (at any time, also under traffic); release is at a random point after a given
// number of rising edges, since every domain synchronizes its own reset.
class vg_clk_rst_gen;
  string            name;
  virtual vg_clk_if vif;

  function new(string name, virtual vg_clk_if vif);
    this.name = name;
    this.vif = vif;
  endfunction

  function void set_rate(real mhz, real ppm = 0.0, real phase_ps = 0.0);
    vif.ppm = ppm;
    vif.phase_ps = phase_ps;
    vif.period_ps = 1.0e6 / mhz;
  endfunction

  function void set_ppm(real ppm);
    vif.ppm = ppm;
  endfunction

  function real period_ps();
    return vif.period_ps * (1.0 - vif.ppm * 1.0e-6);
  endfunction

  task assert_reset();
    vif.rst_n = 1'b0;
  endtask

  task release_reset(int cycles = 4);
    repeat (cycles) @(posedge vif.clk);
    #($urandom_range(1000, 1) * vif.period_ps / 1000.0);
    vif.rst_n = 1'b1;
  endtask

  // Asserts the reset at a point inside a cycle of a reference clock (any domain's): frac (0 to
  // 1, exclusive) of that clock's period after its next rising edge, so the assertion falls
  // between the clock edges, at a sub-cycle point the caller draws.
  task assert_reset_in_cycle(virtual vg_clk_if ref_clk, real frac);
    @(posedge ref_clk.clk);
    #(frac * ref_clk.period_ps * (1.0 - ref_clk.ppm * 1.0e-6));
    vif.rst_n = 1'b0;
  endtask

  // Asynchronous pulse: assert now, hold for cycles edges, release.
  task pulse_reset(int cycles = 8);
    assert_reset();
    release_reset(cycles);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask
endclass
