// tx_ct_latency_cg_25g: gateway at 25G, cut-through express latency with clock gating on as the
// driver's vg_init sets it (PWR_CG_HOLD 0x10, PWR_CG_EN every gate, 0x1FF). The measurement and
// its checks are those of tx_ct_latency (vg_test_tx_ct_latency.svh: TXQ_CT_EN every class,
// TXQ_CT_THRESH one buffer line, every class express; latency from the clk_host edge that
// transfers the frame's first beat, TVALID and TREADY high, to the clk_tx_pma edge that samples
// the PMA word holding the sync header of its /S/ block, in core cycles; at most 32 core cycles,
// the requirement), on single frames of 200 to 1500 octets with FCS, each sent into an idle
// port whose gates have all closed: before each frame PWR_CG_STATUS is read until every gate
// reads stopped (at most 400 reads; a gate still running fails the frame), then the frame
// follows after the random idle time of the base. n_frames 120 (+N_FRAMES=<n>). Prints METRIC
// tx_ct_latency_cg_cycles max <v>. TREADY is low while the TXQ_HOST gate is closed (the power
// page's run mask), so the base's check that it never falls does not apply; the count of
// clk_host cycles with TREADY low is printed.
class vg_test_tx_ct_latency_cg extends vg_test_tx_ct_latency;
  int n_not_closed = 0;

  function new(vg_env env, int tx_bytes);
    super.new(env, tx_bytes);
    name = "tx_ct_latency_cg_25g";
    n_frames = 120;
    len_lo = 200;
    len_hi = 1500;
    void'($value$plusargs("N_FRAMES=%d", n_frames));
  endfunction

  virtual task before_frame(string tag, int k);
    bit [31:0] v;
    int        n = 0;
    do begin
      rd(16'h0048, v);  // PWR_CG_STATUS
      n++;
    end while (v[8:0] != 0 && n < 400);
    if (v[8:0] != 0) begin
      n_not_closed++;
      fail($sformatf("%s frame %0d: PWR_CG_STATUS 0x%08x after %0d reads: gates %s running", tag,
                     k, v, n, vg_pwr_model::mask_names(v[8:0])));
    end
  endtask

  virtual task run();
    real w;
    bring_up(1'b1, 1518);
    wr(16'h4000, 32'hff);  // TXQ_CT_EN: all classes
    wr(16'h4004, 32);  // TXQ_CT_THRESH: one line
    wr(16'h5000, 0);  // TSEL_PMAC_MAP: all express
    wr(16'h0044, 32'h10);  // PWR_CG_HOLD (vg_init)
    wr(16'h0040, 32'h1ff);  // PWR_CG_EN: every gate (vg_init)
    probe.enabled = 1'b1;
    env.g_core.wait_cycles(2000);
    clear_counters();
    hmon.arm_tready();
    measure("tx_ct_latency_cg", 1'b1, 1'b0, w);
    $display("METRIC tx_ct_latency_cg_cycles max %0.3f cycles", w);
    $display("INFO  %s: worst %0.2f core cycles, target at most %0.0f; TREADY low on %0d clk_host cycles",
             name, w, target, hmon.ready_low_cycles);
    check_counters("end");
    close_sb();
  endtask
endclass
