// Base of the power tests of the amended rules of the power page ("Clock gating",
// "Quiesce"): the power test base with its quiesce helpers (vg_pwr_test_quiesce: accept and
// deny checks against the bound of the model), plus a gate-off measurement of the test's own
// for phases in which the gating monitor cannot open an idle gap (a received word that is not
// idle leaves the rate adapter in every cycle of a link fault, and a held host RX stream keeps
// the block holding frames): the idle moment is given by the test (the end of its last
// register access, the end of the last TX line frame), and every gate of a mask must have had
// its last gated edge within the requirement's 64 core cycles of it.
class vg_pwr_test_rev_base extends vg_pwr_test_quiesce;
  int own_off_max = -1;  // worst gate-off time of own_off_check, core cycles
  int own_checks = 0;

  function new(string name, vg_env env, bit s25g);
    super.new(name, env, s25g, vg_pwr_test_quiesce::QUIESCE);
  endfunction

  function longint now();
    return longint'(env.g_core.vif.cycles);
  endfunction

  // The core cycle at which the last register access and the last TX line frame ended: the
  // test waits for both to be quiet, then returns the cycle.
  task settle_idle(output longint t_idle);
    while (env.line_mon.dfr.state != 0) env.g_core.wait_cycles(1);
    t_idle = now();
  endtask

  // Every gate of mask has had its last edge at most CG_OFF_TARGET core cycles after t_idle
  // and none runs at t_idle + span (span above the target); nothing else opened a gate.
  task own_off_check(bit [8:0] mask, longint t_idle, int span, string when);
    int    worst = -1;
    string who = "";
    while (now() < t_idle + span) env.g_core.wait_cycles(1);
    for (int g = 0; g < vg_pwr_model::NG; g++) begin
      int off;
      if (!mask[g]) continue;
      if (chk.running()[g]) begin
        fail($sformatf("%s: gate %s still running %0d cycles after idle", when,
                       vg_pwr_model::gate_name[g], span));
        off = span;
      end else off = (chk.last_on[g] > t_idle) ? int'(chk.last_on[g] - t_idle) : 0;
      if (off > worst) begin
        worst = off;
        who = vg_pwr_model::gate_name[g];
      end
    end
    own_checks++;
    if (worst > own_off_max) own_off_max = worst;
    $display("INFO  %s: %s: gates %s off at most %0d core cycles after idle (%s)", name, when,
             vg_pwr_model::mask_names(mask), worst, who);
    if (worst > vg_pwr_model::CG_OFF_TARGET)
      fail($sformatf("%s: gate %s off %0d core cycles after idle, target %0d", when, who, worst,
                     vg_pwr_model::CG_OFF_TARGET));
  endtask

  // Wait until every gate of mask is stopped (max_cycles at most, then fail).
  task wait_closed(bit [8:0] mask, int max_cycles, string when);
    int n = 0;
    while ((chk.running() & mask) != 0 && n < max_cycles) begin
      env.g_core.wait_cycles(1);
      n++;
    end
    if ((chk.running() & mask) != 0)
      fail($sformatf("%s: %s still running %0d cycles later", when,
                     vg_pwr_model::mask_names(chk.running() & mask), max_cycles));
  endtask

  // Edge count of each gated clock (power probe).
  function void edge_counts(output longint e[vg_pwr_model::NG]);
    for (int g = 0; g < vg_pwr_model::NG; g++) e[g] = chk.vif.edges[g];
  endfunction

  task write_txmm_ctrl(bit [31:0] v);
    env.reg_write(16'h6000, v);
  endtask

  // Common end: stop traffic, scoreboards and timestamp completions, the gating monitor's
  // verdict (judge) with its METRIC (gap_metric), the accept-time METRIC (q_metric: a request
  // must have been accepted).
  task rev_end(bit judge, bit gap_metric, bit q_metric);
    stop_feeders();
    final_checks(judge, gap_metric);
    if (q_metric) begin
      if (n_acc > 0) vg_report::metric("quiesce_accept_cycles_max", acc_max, "core cycles");
      else fail("no quiesce accepted");
    end
  endtask
endclass
