// Gating monitor of the power tests (power page, "Clock gating" and "Quiesce"), from the gated
// clocks of the bench's power probe (vg_pwr_if) and the external interfaces only:
// - Idle gaps: the block is idle from its last activity (the last word of a frame at the PMA
//   TX interface, seen by the line monitor's deframer; the last beat on the host TX, host RX or
//   completion stream; the end of the last register access), whichever is latest. At the end
//   of every gap longer than the limit, each gate in expect_mask must have stopped, and the
//   cycle of its last edge after the start of the gap is its off time; the largest over the
//   gates and gaps is cg_off_cycles_max, which must not exceed off_limit (the requirement's
//   64 core cycles at the reset hold). A gate still running at the end of such a gap fails.
//   A gap is judged at the first stimulus that may open a gate (host TVALID, an APB access, a
//   partner frame, the fall of the quiesce request or the rise of deny), which also restarts
//   the idle time; a gap that ends with output alone (a host RX or completion beat, a TX line
//   frame) had work in flight and is not judged. A partner frame is activity from its first
//   word on the RX line until its last word has left the rate adapter for the RX MAC (the PCS
//   and the rate adapter are not gated; the power page's idle moment). The fall of the quiesce
//   request and a deny release the stops, and the units reopen for the frames the stops held:
//   a gap ends there.
// - dft_cg_test_en high: every gate runs (from settle_until on).
// - Gates with PWR_CG_EN 0 (cg_en_mask) never stop while the sequencer runs (q_active 0),
//   from settle_until on (after a change of the mask). A gate enabled but held open by the
//   enable of a disabled gate among its wake terms (not in expect_mask) is not judged either
//   way: the power page names the enable as the wake term, the reading that such a gate never
//   stops is not checked.
// - Quiesce ingress (q_active 1): once accept is seen no host TX beat is taken until the
//   request falls; before accept (and without deny) no new host TX frame starts later than
//   stop_grace host cycles after the request (the frame in progress may finish).
// Times are in clk_core cycles (host-domain gates included).
class vg_pwr_checker;
  string             name;
  virtual vg_pwr_if  vif;
  vg_env             env;
  bit       [8:0]    expect_mask = '0;
  bit       [8:0]    cg_en_mask = '0;  // PWR_CG_EN as written
  int                off_limit = vg_pwr_model::CG_OFF_TARGET;
  bit                q_active = 1'b0;
  longint            settle_until = 0;
  int                stop_grace = 8;
  bit                gaps_on = 1'b1;
  // Results.
  longint            t_act = 0;
  longint            last_on[vg_pwr_model::NG];
  longint            prev_edges[vg_pwr_model::NG];
  int                cg_off_max = -1;
  int                gaps_judged = 0;
  int                gaps_short = 0;
  int                gaps_busy = 0;
  longint            host_cycles = 0;
  longint            req_host_cycle = -1;
  bit                tx_in_frame = 1'b0;
  int                quiesced_beats = 0;
  int                late_starts = 0;
  longint            late_at = -1;
  longint            late_after = 0;
  int                errors_left = 20;
  longint            last_frames = 0;
  bit                gap_open = 1'b0;
  string             gap_end_why = "";
  bit                req_prev = 1'b0;
  bit                deny_prev = 1'b0;

  function new(string name, vg_env env);
    this.name = name;
    this.env = env;
    vif = vg_pwr_probe::vif;
    foreach (last_on[g]) begin
      last_on[g] = 0;
      prev_edges[g] = 0;
    end
  endfunction

  function longint now();
    return longint'(env.g_core.vif.cycles);
  endfunction

  function void err(string msg);
    if (errors_left > 0) vg_report::error(name, msg);
    else vg_report::errors++;
    errors_left--;
  endfunction

  // Set the gates expected to close (PWR_CG_EN as written) and skip the never-stop check for
  // a while, so that a mask change has taken effect.
  function void set_mask(bit [8:0] m, int settle = 200, bit [8:0] en = '1);
    expect_mask = m;
    cg_en_mask = en;
    settle_until = now() + settle;
  endfunction

  function bit line_busy();
    return env.line_mon.dfr.state != 0 || longint'(env.line_mon.dfr.frames) != last_frames;
  endfunction

  // Close the idle gap that ends at cycle t (activity resumes, or the test asks).
  function void close_gap(longint t);
    longint len = t - t_act;
    int     worst = -1;
    string  who = "";
    if (!gaps_on) return;
    if (len <= off_limit + 8) begin
      if (len > 8) gaps_short++;
      return;
    end
    for (int g = 0; g < vg_pwr_model::NG; g++) begin
      int off;
      if (!expect_mask[g]) continue;
      if (t - last_on[g] <= 3) begin
        err($sformatf("gate %s still running at the end of an idle gap of %0d cycles (%s)",
                      vg_pwr_model::gate_name[g], len, gap_end_why));
        off = int'(len);
      end else off = (last_on[g] > t_act) ? int'(last_on[g] - t_act) : 0;
      if (off > worst) begin
        worst = off;
        who = vg_pwr_model::gate_name[g];
      end
    end
    if (worst < 0) return;
    gaps_judged++;
    if (worst > cg_off_max) cg_off_max = worst;
    if (worst > off_limit)
      err($sformatf("gate %s off %0d cycles after the block went idle (limit %0d)", who, worst,
                    off_limit));
    vg_report::debug(name, $sformatf("idle gap of %0d cycles: all gates off after %0d (%s)", len,
                                     worst, who));
  endfunction

  function void close_gap_now();
    gap_end_why = "the test";
    if (gap_open) close_gap(now());
    gap_open = 1'b0;
    t_act = now();
  endfunction

  // Current run state of the gated clocks: 1 = an edge within the last 3 core cycles.
  function bit [8:0] running();
    bit [8:0] r = '0;
    for (int g = 0; g < vg_pwr_model::NG; g++) r[g] = (now() - last_on[g] <= 3);
    return r;
  endfunction

  task run_core();
    forever begin
      bit stim;
      bit outp;
      @(posedge vif.clk_core);
      for (int g = 0; g < vg_pwr_model::NG; g++) begin
        if (vif.edges[g] != prev_edges[g]) last_on[g] = now();
        prev_edges[g] = vif.edges[g];
      end
      // Stimulus that may open a gate (host TVALID, an access, a partner frame on the RX line
      // or leaving the rate adapter, the fall of the quiesce request) and output activity
      // (host RX and completion beats, a TX line frame) end the gap being watched and restart
      // the idle time. Only a gap ended by a stimulus is judged: one ended by output alone had
      // work in flight (a received frame on its way to the host).
      stim = vif.host_tx_valid === 1'b1 || vif.apb_busy === 1'b1 ||
          !env.serdes.lp.framer.idle() || vif.rx_ra_busy === 1'b1 ||
          (req_prev && vif.quiesce_req !== 1'b1) || (!deny_prev && vif.quiesce_deny === 1'b1);
      req_prev = vif.quiesce_req === 1'b1;
      deny_prev = vif.quiesce_deny === 1'b1;
      outp = vif.host_tx_beat === 1'b1 || vif.host_rx_beat === 1'b1 ||
          vif.cpl_beat === 1'b1 || line_busy();
      if (gap_open && (stim || outp))
        gap_end_why = $sformatf(
            "tx_valid %0b tx_beat %0b rx_beat %0b cpl %0b apb %0b line %0b rx_line %0b %s %0b",
            vif.host_tx_valid === 1'b1, vif.host_tx_beat === 1'b1, vif.host_rx_beat === 1'b1,
            vif.cpl_beat === 1'b1, vif.apb_busy === 1'b1, line_busy(),
            !env.serdes.lp.framer.idle(), "rx_ra", vif.rx_ra_busy === 1'b1);
      last_frames = env.line_mon.dfr.frames;
      if (stim || outp) begin
        if (gap_open && stim) close_gap(now());
        else if (gap_open && now() - t_act > off_limit + 8) gaps_busy++;
        gap_open = 1'b0;
        t_act = now();
      end else gap_open = 1'b1;
      if (vif.dft_cg_test_en === 1'b1 && now() > settle_until) begin
        for (int g = 0; g < vg_pwr_model::NG; g++)
          if (now() - last_on[g] > 3)
            err($sformatf("gate %s stopped while dft_cg_test_en is high",
                          vg_pwr_model::gate_name[g]));
      end else if (!q_active && now() > settle_until)
        for (int g = 0; g < vg_pwr_model::NG; g++)
          if (!cg_en_mask[g] && now() - last_on[g] > 3)
            err($sformatf("gate %s stopped with PWR_CG_EN[%0d] 0 and no quiesce",
                          vg_pwr_model::gate_name[g], g));
    end
  endtask

  task run_host();
    forever begin
      bit first;
      @(posedge vif.clk_host);
      host_cycles++;
      if (vif.quiesce_req !== 1'b1) req_host_cycle = -1;
      else if (req_host_cycle < 0) req_host_cycle = host_cycles;
      if (vif.host_tx_beat === 1'b1) begin
        first = !tx_in_frame;
        tx_in_frame = !vif.host_tx_last;
        if (q_active && req_host_cycle >= 0 && vif.quiesce_accept === 1'b1) begin
          quiesced_beats++;
          err("host TX beat taken while quiesced (quiesce_accept high)");
        end else if (q_active && req_host_cycle >= 0 && vif.quiesce_deny !== 1'b1 && first &&
                     host_cycles - req_host_cycle > stop_grace) begin
          // The stops are released with deny, which reaches the port through its own
          // synchronizer: a start is late only if deny does not follow within 4 host cycles.
          late_at = host_cycles;
          late_after = host_cycles - req_host_cycle;
        end
      end
      if (late_at >= 0 && vif.quiesce_deny === 1'b1) late_at = -1;
      if (late_at >= 0 && host_cycles - late_at > 4) begin
        late_starts++;
        err($sformatf("new host TX frame taken %0d host cycles after the quiesce request",
                      late_after));
        late_at = -1;
      end
    end
  endtask

  task run();
    fork
      run_core();
      run_host();
    join_none
  endtask

  // Verdict of the gap measurement: prints the METRIC and fails if no gap could be judged.
  function void report(bit print_metric = 1'b1);
    close_gap_now();
    $display("INFO  %s: %0d idle gaps judged, %0d shorter than the limit, %0d %s, worst %0d",
             name, gaps_judged, gaps_short, gaps_busy, "ended by output alone (not judged)",
             cg_off_max);
    if (gaps_judged == 0) err("no idle gap long enough to judge the gating");
    else if (print_metric) vg_report::metric("cg_off_cycles_max", cg_off_max, "core cycles");
  endfunction
endclass
