// psfp_sdu_25g, psfp_sensor_sdu_10g: the maximum SDU size of stream filters, link partner at
// the configuration's speed. Filter 0 (limit 1,000, no blocking): frames at the limit and one
// octet either side, random sizes: only the frames over the limit are discarded
// (NotPassingSDUCount). Filter 1 (limit 1,500, StreamBlockedDueToOversizeFrameEnable): small
// frames pass, one oversize frame blocks the filter (interrupt cause 23, the blocked state reads
// 1), every later frame of the filter is discarded, whatever its size; software clears the
// state and frames pass again. Filter 2 (gateway: limit 9,000 with 9,216-octet frames; sensor:
// 1,200 with 1,518): blocking by a jumbo frame. Filter 3 to a gate that is closed in all of its
// list, with GateClosedDueToInvalidRxEnable: an oversize frame counts as NotPassingSDU (the SDU
// step comes first in the counters), but the unit page queries the gate at the start, before
// the length is known, and a query answered closed sets CLOSED_INV_RX (cause 24): the gate is
// closed after it. (In the order of IEEE 802.1Q the frame would be discarded by the maximum
// SDU size filter and never reach the gate.) The next small frame is discarded by the gate.
class vg_psfp_test_sdu extends vg_psfp_test_base;
  localparam bit [47:0] DA0 = 48'h02_11_22_33_66_01;
  localparam bit [47:0] SA0 = 48'h02_aa_bb_cc_dd_03;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 40_000_000;
  endfunction

  function vg_frame fr(int i, int size);
    return stream_frame(size, DA0 + 48'(i), SA0, 1'b1, 12'(200 + i), 3'($urandom), 1'b0);
  endfunction

  task stream(int i, int sdu, bit block, int g = 0);
    pr.write_sid(i, 1'b1, vg_psfp_model::SID_NULL, DA0 + 48'(i), vg_psfp_model::TAG_TAGGED,
                 12'(200 + i), i);
    pr.write_filter(i, 1'b1, 1'b0, i, 1'b1, 0, g, sdu, 1'b0, 0, block);
  endtask

  // Frame length (octets DA to FCS) of a tagged frame with an SDU of n octets (unit page,
  // "Per filter": the SDU is L - 20 octets for a tagged frame).
  function int len_of_sdu(int n);
    return n + 20;
  endfunction

  virtual task run();
    int big_sdu = gateway ? 9000 : 1200;
    int big_len = gateway ? 9216 : 1518;
    vg_psfp_model::gce_t l[$];
    vg_psfp_model::gce_t e;
    start_psfp(!$test$plusargs("SPEED_10G"));
    env.reg_write(16'h9000, 32'h5);  // PROMISC, BCAST_EN
    pr.write_gate_admin(0, 1'b0, 1'b1, 1'b0, 0, 1'b0, 1'b0);
    // Filter 0: no blocking.
    clear_psfp_counters();
    stream(0, 1000, 1'b0);
    for (int k = 0; k < 60; k++) begin
      int d = k % 3;
      int n = (k < 30) ? len_of_sdu(1000) - 1 + d : $urandom_range(1518, 64);
      send_frame(fr(0, n));
    end
    psfp_drain();
    report_psfp("limit");
    check_counters("limit");
    check_irq("limit");
    // Filters 1 and 2: blocking.
    clear_psfp_counters();
    stream(1, 1500, 1'b1);
    stream(2, big_sdu, 1'b1);
    for (int k = 0; k < 10; k++) send_frame(fr(1, $urandom_range(len_of_sdu(1500), 64)));
    send_frame(fr(1, len_of_sdu(1500) + 1));
    for (int k = 0; k < 10; k++) send_frame(fr(1, $urandom_range(len_of_sdu(1500), 64)));
    for (int k = 0; k < 5; k++) send_frame(fr(2, $urandom_range(len_of_sdu(big_sdu), 64)));
    send_frame(fr(2, big_len));
    for (int k = 0; k < 5; k++) send_frame(fr(2, $urandom_range(512, 64)));
    psfp_drain();
    pr.expect_blocked(1, 1'b1, "blocking, before the clear");
    pr.expect_blocked(2, 1'b1, "blocking, before the clear");
    check_irq("blocking");
    pr.clear_blocked(1);
    pr.clear_blocked(2);
    pr.expect_blocked(1, 1'b0, "blocking, after the clear");
    pr.expect_blocked(2, 1'b0, "blocking, after the clear");
    for (int k = 0; k < 10; k++) send_frame(fr(1, $urandom_range(len_of_sdu(1500), 64)));
    for (int k = 0; k < 5; k++) send_frame(fr(2, $urandom_range(1518, 64)));
    psfp_drain();
    report_psfp("blocking");
    check_counters("blocking");
    check_irq("blocking, after the clear");
    // Filter 3: the maximum SDU size before the gate.
    clear_psfp_counters();
    e.open = 1'b0;
    e.interval = 10_000;
    e.ipv_valid = 1'b0;
    e.ipv = 0;
    e.octet_max = 0;
    l.push_back(e);
    pr.write_gate_admin(1, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0);
    pr.write_gate_list(1, l, 0, 10_000, 0);
    pr.config_change(1);
    stream(3, 800, 1'b0, 1);
    env.g_core.wait_cycles(8000);
    send_frame(fr(3, len_of_sdu(800) + 100));
    psfp_drain();
    pr.expect_gate_closed(1, 1'b1, 1'b0, "an oversize frame at a closed gate");
    check_irq("an oversize frame at a closed gate");
    send_frame(fr(3, 200));
    psfp_drain();
    pr.expect_gate_closed(1, 1'b1, 1'b0, "a small frame at a closed gate");
    check_irq("a small frame at a closed gate");
    report_psfp("sdu before gate");
    check_counters("sdu before gate");
  endtask
endclass
