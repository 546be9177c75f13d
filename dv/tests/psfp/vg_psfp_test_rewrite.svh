// psfp_rewrite_25g: tables rewritten under traffic, link partner at 25G, back-to-back frames of
// 64 to 512 octets. Four kinds of frames: (DA A, VID A), (DA B, VID B) and the crossed (DA A,
// VID B), (DA B, VID A). Identification entry 0 is rewritten between (A, A) to handle 0 and
// (B, B) to handle 1, so that an entry made of both (the fields of the old and of the new
// entry) would identify a crossed frame, which neither entry does; filter 0 is rewritten
// between (gate 0 open with IPV 3, no limit) and (gate 1 open with IPV 6, maximum SDU 300), so
// that a mixture shows as a class or discard neither entry gives; filter 1 (handle 1, gate 2
// open with IPV 1) stays. Frames of no stream pass with the class of their PCP. No meter; a
// rewrite every 3 to 9 us, 60 rewrites. A frame decided within the unit page's commit window
// of a commit may see the old or the new entry, never a mixture (unit page, "Register
// conventions"); every other frame the entry in effect. Every host frame against the model, then the counters.
class vg_psfp_test_rewrite extends vg_psfp_test_base;
  localparam bit [47:0] DA_A = 48'h02_11_22_33_99_0a;
  localparam bit [47:0] DA_B = 48'h02_11_22_33_99_0b;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_06;
  int rewrites = 60;
  bit stop = 1'b0;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 60_000_000;
  endfunction

  task traffic();
    while (!stop) begin
      int k = $urandom_range(3);
      bit [47:0] da = k[0] ? DA_B : DA_A;
      bit [11:0] vid = k[1] ? 12'd602 : 12'd601;
      send_frame(stream_frame($urandom_range(512, 64), da, SA0, 1'b1, vid, 3'($urandom),
                              1'b0));
      throttle(6);
    end
  endtask

  task set_entry(bit b);
    pr.write_sid(0, 1'b1, vg_psfp_model::SID_NULL, b ? DA_B : DA_A, vg_psfp_model::TAG_TAGGED,
                 b ? 12'd602 : 12'd601, b ? 1 : 0);
  endtask

  task set_filter(bit b);
    pr.write_filter(0, 1'b1, 1'b0, 0, 1'b1, 0, b ? 1 : 0, b ? 300 : 0, 1'b0, 0, 1'b0);
  endtask

  virtual task run();
    start_psfp(1'b1);
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    commit_window = pr.commit_window;
    pr.write_gate_admin(0, 1'b0, 1'b1, 1'b1, 3'd3, 1'b0, 1'b0);
    pr.write_gate_admin(1, 1'b0, 1'b1, 1'b1, 3'd6, 1'b0, 1'b0);
    pr.write_gate_admin(2, 1'b0, 1'b1, 1'b1, 3'd1, 1'b0, 1'b0);
    pr.write_filter(1, 1'b1, 1'b0, 1, 1'b1, 0, 2, 0, 1'b0, 0, 1'b0);
    clear_psfp_counters();
    set_entry(1'b0);
    set_filter(1'b0);
    fork
      traffic();
      begin
        for (int r = 0; r < rewrites; r++) begin
          #($urandom_range(9000, 3000) * 1ns);
          if (r % 2 == 0) set_entry(r[1]);
          else set_filter(r[1]);
        end
        stop = 1'b1;
      end
    join
    psfp_drain();
    report_psfp("rewrite");
    check_counters("rewrite");
  endtask
endclass
