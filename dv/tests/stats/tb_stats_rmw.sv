// Unit test of the statistics unit (vg_stats) on its own, written from the statistics unit page
// (doc/uarch/stats.rst), the stats window (doc/registers.rst) and the event records
// (doc/interfaces.rst "Statistics events"). Expected counts come from vg_stats_model.
// Phases (each ends with the sources idle and every counter compared exactly over the bus):
// - directed: every counter written and read back (64-bit, through STATS_WR_HI); undefined
//   counter offsets answer PSLVERR; a CLEAR sweep with the unit idle zeroes every counter;
// - forwarding: bursts of records in consecutive cycles on one source and on two sources of
//   one pipe at once (one counter updated in consecutive cycles);
// - a read in the same cycle as an update (reads issued while a source bursts);
// - snapshot during a burst: the snapshot bank must hold exactly the events whose record was
//   valid in the cycle of the SNAPSHOT write (the request cycle on the register bus) or before;
// - clear-on-read under traffic: the values the reads return plus the final count equal the
//   model total;
// - CLEAR with events during the sweep: each counter ends between the events after the sweep
//   and the events after a point 200 cycles before the command;
// - low/high atomicity: TX_FRAMES and TX_OCTETS preloaded near 2^32 by a write, then read as
//   pairs while the frames carry them into the high word: pairs never decrease and never
//   exceed the model count;
// - sustained worst case of the page: a 64-octet frame slot every 10.5 cycles on every source
//   (back-to-back RX PFC frames with all classes, TX PFC frames with all classes, merge and
//   queue events, classifier events), software reads every 12 cycles, and a phase of
//   back-to-back TX PFC frames with all classes and no software access;
// - random: records on every source at random rates within the page's event rates, random
//   reads, clear-on-read reads and snapshots;
// - with +OVERRATE (test stats_overrate, built without the statistics checkers), instead:
//   beyond the page's rates on purpose (every source 8 records in consecutive cycles, three
//   times): if events are lost, OVERFLOW and STATS_OVF_COUNT report it and clear;
// Otherwise OVERFLOW and STATS_OVF_COUNT must stay 0 and stats_irq_ev[1] never pulse; every request gets
// exactly one ack 1 to 15 cycles after it; a cycle watchdog.
// Lint waivers: the monitor updates the model with blocking assignments at clock edges.
/* verilator lint_off BLKSEQ */
module tb_stats_rmw;
  timeunit 1ps; timeprecision 1fs;
`include "vg_stats_model.svh"

  parameter int NUM_CLASSES = 8;
  localparam int NSRC = 7;
  localparam bit [11:0] A_CTRL = 12'h000;
  localparam bit [11:0] A_CMD = 12'h004;
  localparam bit [11:0] A_STATUS = 12'h008;
  localparam bit [11:0] A_OVF = 12'h00c;
  localparam bit [11:0] A_WR_HI = 12'h010;
  localparam longint WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1280 clk = ~clk;

  logic        st_v    [NSRC];
  logic [13:0] st_len  [NSRC];
  logic [ 2:0] st_cls  [NSRC];
  logic [15:0] st_fl   [NSRC];
  logic [ 7:0] st_vec  [NSRC];
  logic        rb_req;
  logic        rb_wr;
  logic [11:0] rb_addr;
  logic [31:0] rb_wdata;
  wire         rb_ack;
  wire  [31:0] rb_rdata;
  wire         rb_err;
  wire  [ 1:0] irq_ev;

  vg_stats #(
    .NUM_CLASSES(NUM_CLASSES)
  ) dut (
    .clk_core       (clk),
    .clk_core_aon   (clk),
    .dp_rst_core_n  (rst_n),
    .rst_core_n     (rst_n),
    // Ungated unit bench: the clock always runs; the idle flag and wake term are not used here.
    .pwr_run_stats  (1'b1),
    .stats_idle     (),
    .stats_tsu_ev_pending(),
    .txq_st_valid   (st_v[0]),
    .txq_st_len     (st_len[0]),
    .txq_st_class   (st_cls[0]),
    .txq_st_flags   (st_fl[0]),
    .txq_st_vec     (st_vec[0]),
    .txmm_st_valid  (st_v[1]),
    .txmm_st_len    (st_len[1]),
    .txmm_st_class  (st_cls[1]),
    .txmm_st_flags  (st_fl[1]),
    .txmm_st_vec    (st_vec[1]),
    .txfr_st_valid  (st_v[2]),
    .txfr_st_len    (st_len[2]),
    .txfr_st_class  (st_cls[2]),
    .txfr_st_flags  (st_fl[2]),
    .txfr_st_vec    (st_vec[2]),
    .tsu_st_valid   (st_v[3]),
    .tsu_st_len     (st_len[3]),
    .tsu_st_class   (st_cls[3]),
    .tsu_st_flags   (st_fl[3]),
    .tsu_st_vec     (st_vec[3]),
    .rxm_st_valid   (st_v[4]),
    .rxm_st_len     (st_len[4]),
    .rxm_st_class   (st_cls[4]),
    .rxm_st_flags   (st_fl[4]),
    .rxm_st_vec     (st_vec[4]),
    .rxm_mm_st_valid(st_v[5]),
    .rxm_mm_st_len  (st_len[5]),
    .rxm_mm_st_class(st_cls[5]),
    .rxm_mm_st_flags(st_fl[5]),
    .rxm_mm_st_vec  (st_vec[5]),
    .rxc_st_valid   (st_v[6]),
    .rxc_st_len     (st_len[6]),
    .rxc_st_class   (st_cls[6]),
    .rxc_st_flags   (st_fl[6]),
    .rxc_st_vec     (st_vec[6]),
    // The per stream filter record and window (pipe PSF) are held idle in this bench.
    .psf_st_valid   (1'b0),
    .psf_st_filter  (5'd0),
    .psf_st_flags   (8'd0),
    .rb_req_stats   (rb_req),
    .rb_wr          (rb_wr),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_lock        (1'b0),
    .stats_rb_ack   (rb_ack),
    .stats_rb_rdata (rb_rdata),
    .stats_rb_err   (rb_err),
    .rb_req_stats_psf  (1'b0),
    .stats_psf_rb_ack  (),
    .stats_psf_rb_rdata(),
    .stats_psf_rb_err  (),
    .stats_irq_ev   (irq_ev)
  );

  vg_stats_model m = new(NUM_CLASSES);
  int            errors = 0;
  longint        cycle = 0;
  int            snap_pulses = 0;
  int            ovf_pulses = 0;
  int            outstanding = 0;
  int            req_age = 0;
  int            max_ack_lat = 0;
  longint        sw_ops = 0;
  bit [63:0]     snap_exp[bit [11:0]];
  bit            snap_taken = 0;
  bit [63:0]     tot_at_clr[bit [11:0]];
  bit            clr_seen = 0;
  bit            allow_ovf = 0;

  function void err(string s);
    errors++;
    if (errors <= 30) $display("ERROR: [stats] %s (cycle %0d)", s, cycle);
  endfunction

  // ---------------------------------------------------------------- monitor (rising edge)
  // Runs at the rising edge and sees the records and the request being sampled.
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (rst_n) begin
      for (int s = 0; s < NSRC; s++)
      if (st_v[s])
        m.apply(vg_stats_model::src_e'(s), int'(st_len[s]), int'(st_cls[s]), st_fl[s],
                st_vec[s]);
      if (rb_req && rb_wr && rb_addr == A_CMD && rb_wdata[0]) begin
        foreach (m.all_offs[i]) snap_exp[m.all_offs[i]] = m.expected(m.all_offs[i]);
        snap_taken = 1;
      end
      if (rb_req && rb_wr && rb_addr == A_CMD && rb_wdata[1]) clr_seen = 1;
      if (irq_ev[0]) snap_pulses++;
      if (irq_ev[1]) begin
        ovf_pulses++;
        if (!allow_ovf) err("stats_irq_ev[1] (event lost) pulsed");
      end
      // One ack per request, 1 to 15 cycles after it.
      if (rb_ack) begin
        if (outstanding == 0) err("ack without a request");
        else outstanding--;
        if (req_age > max_ack_lat) max_ack_lat = req_age;
      end
      if (outstanding != 0) begin
        req_age++;
        if (req_age > 15) begin
          err("no ack 15 cycles after a request");
          outstanding = 0;
        end
      end
      if (rb_req) begin
        if (outstanding != 0) err("request while one is outstanding (bench)");
        outstanding++;
        req_age = 0;
      end
    end
  end

  // ---------------------------------------------------------------- register bus
  task automatic rb_op(input bit wr, input bit [11:0] a, input bit [31:0] d,
                       output bit [31:0] q, output bit e);
    @(negedge clk);
    rb_req   = 1'b1;
    rb_wr    = wr;
    rb_addr  = a;
    rb_wdata = d;
    @(negedge clk);
    rb_req = 1'b0;
    while (rb_ack !== 1'b1) @(negedge clk);
    q = rb_rdata;
    e = rb_err;
    sw_ops++;
    rb_wr    = 1'b0;
    rb_addr  = '0;
    rb_wdata = '0;
  endtask

  task automatic rd(input bit [11:0] a, output bit [31:0] q, input bit exp_err = 1'b0);
    bit e;
    rb_op(1'b0, a, 32'h0, q, e);
    if (e !== exp_err) err($sformatf("read 0x%03x: PSLVERR %0b, expected %0b", a, e, exp_err));
  endtask

  task automatic wr(input bit [11:0] a, input bit [31:0] d, input bit exp_err = 1'b0);
    bit [31:0] q;
    bit e;
    rb_op(1'b1, a, d, q, e);
    if (e !== exp_err) err($sformatf("write 0x%03x: PSLVERR %0b, expected %0b", a, e, exp_err));
  endtask

  task automatic rd64(input bit [11:0] off, output bit [63:0] v);
    bit [31:0] lo;
    bit [31:0] hi;
    rd(off, lo);
    rd(off + 12'h4, hi);
    v = {hi, lo};
  endtask

  task automatic wr64(input bit [11:0] off, input bit [63:0] v);
    wr(A_WR_HI, v[63:32]);
    wr(off, v[31:0]);
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------- event generation
  // mode 0: idle; 1: random within the page's rates; 2: worst case (64-octet slots);
  // 3: back-to-back TX PFC with all classes; 4: bursts in consecutive cycles.
  int mode = 0;
  int prob[NSRC] = '{default: 50};
  int at[NSRC];
  bit gen_busy = 0;

  function automatic int rnd_len();
    int r = $urandom_range(99);
    if (r < 30) return 64;
    if (r < 45) return $urandom_range(127, 65);
    if (r < 55) return $urandom_range(255, 128);
    if (r < 63) return $urandom_range(511, 256);
    if (r < 71) return $urandom_range(1023, 512);
    if (r < 85) return $urandom_range(1518, 1024);
    if (r < 95) return $urandom_range(9000, 1519);
    return 16383 - $urandom_range(3);
  endfunction

  function automatic bit [7:0] rnd_vec();
    return ($urandom_range(3) == 0) ? 8'hff : 8'($urandom);
  endfunction

  // One record for source s; worst = 1 gives the 64-octet worst case kinds.
  task automatic make_rec(int s, int worst, output bit [13:0] len, output bit [2:0] cls,
                          output bit [15:0] fl, output bit [7:0] vec);
    int r;
    len = 14'($urandom);
    cls = 3'($urandom_range(NUM_CLASSES - 1));
    fl  = '0;
    vec = 8'($urandom);
    case (s)
      0, 1: fl[$urandom_range(5)] = 1'b1;
      3: fl[0] = 1'b1;
      5: fl[$urandom_range(5)] = 1'b1;
      2: begin  // txfr
        r = $urandom_range(99);
        len = 14'((worst != 0) ? 64 : rnd_len());
        if (worst == 2 || r < 8) begin
          len = 64;
          fl[4] = 1'b1;  // MAC control
          fl[2] = 1'b1;  // multicast DA
          fl[0] = 1'b1;
          fl[9] = 1'b1;  // PFC
          vec = (worst == 2) ? 8'hff : rnd_vec();
        end else if (r < 14) begin
          len = 64;
          fl[4] = 1'b1;
          fl[2] = 1'b1;
          fl[0] = 1'b1;
          fl[8] = 1'b1;  // PAUSE
        end else begin
          if ($urandom_range(7) == 0) fl[6] = 1'b1;
          else fl[0] = 1'b1;
          r = $urandom_range(2);
          if (r == 1) fl[1] = 1'b1;
          if (r == 2) fl[2] = 1'b1;
          if ($urandom_range(3) == 0) fl[3] = 1'b1;
          if (len == 64 && $urandom_range(1)) fl[7] = 1'b1;
          if ($urandom_range(3) == 0) fl[5] = 1'b1;
        end
      end
      4: begin  // rxm
        r = $urandom_range(99);
        len = 14'((worst != 0) ? 64 : rnd_len());
        if (worst == 2 || r < 8) begin
          len = 64;
          fl[0] = 1'b1;
          fl[2] = 1'b1;
          fl[4] = 1'b1;
          fl[14] = 1'b1;
          vec = (worst == 2) ? 8'hff : rnd_vec();
        end else if (r < 12) begin
          len = 64;
          fl[0] = 1'b1;
          fl[2] = 1'b1;
          fl[4] = 1'b1;
          fl[13] = 1'b1;
        end else if (r < 15) begin
          len = 64;
          fl[0] = 1'b1;
          fl[4] = 1'b1;
          fl[15] = 1'b1;
        end else if (r < 25 && worst == 0) begin
          // A length error: runt, oversize or jabber, good or bad FCS.
          r = $urandom_range(2);
          len = (r == 0) ? 14'($urandom_range(63, 1)) : (r == 1) ?
              14'($urandom_range(9728, 1519)) : 14'($urandom_range(16383, 9729));
          if ($urandom_range(1)) fl[6] = 1'b1;
          if (len < 64) fl[8] = 1'b1;
          if (len > 1518) fl[10] = 1'b1;
          if (len > 9728) fl[9] = 1'b1;
        end else if (r < 45) begin
          // FCS, code, SFD or link error in a frame of legal length.
          if (len > 1518 || len < 64) len = 14'($urandom_range(1518, 64));
          case ($urandom_range(3))
            0: fl[6] = 1'b1;
            1: fl[7] = 1'b1;
            2: fl[11] = 1'b1;
            default: fl[12] = 1'b1;
          endcase
        end else begin
          if (len > 1518) len = 1518;
          fl[0] = 1'b1;
          r = $urandom_range(2);
          if (r == 1) fl[1] = 1'b1;
          if (r == 2) fl[2] = 1'b1;
        end
        if ($urandom_range(3) == 0) fl[3] = 1'b1;
        if ($urandom_range(3) == 0) fl[5] = 1'b1;
      end
      6: begin  // rxc
        len = 14'((worst != 0) ? 64 : rnd_len());
        if (len > 1518) len = 1518;
        // In the worst case the RX frames are PFC frames, which the classifier does not
        // store: a drop.
        if (worst != 0) fl[$urandom_range(4, 1)] = 1'b1;
        else fl[$urandom_range(4)] = 1'b1;
      end
      default: ;
    endcase
  endtask

  task automatic drive_src(int s, int worst);
    bit [13:0] len;
    bit [2:0] cls;
    bit [15:0] fl;
    bit [7:0] vec;
    make_rec(s, worst, len, cls, fl, vec);
    st_v[s]   = 1'b1;
    st_len[s] = len;
    st_cls[s] = cls;
    st_fl[s]  = fl;
    st_vec[s] = vec;
  endtask

  // Event generator: one process, inputs change at the falling edge.
  initial begin : gen
    int slot_len;
    int slot_pos;
    bit slot_odd;
    for (int s = 0; s < NSRC; s++) begin
      st_v[s] = 0;
      st_len[s] = 0;
      st_cls[s] = 0;
      st_fl[s] = 0;
      st_vec[s] = 0;
    end
    slot_pos = 0;
    slot_len = 10;
    slot_odd = 0;
    forever begin
      @(negedge clk);
      for (int s = 0; s < NSRC; s++) st_v[s] = 1'b0;
      if (mode == 0) begin
        slot_pos = 0;
        gen_busy = 0;
        continue;
      end
      gen_busy = 1;
      if (mode == 4) begin
        for (int s = 0; s < NSRC; s++) if (at[s] > 0) begin
          drive_src(s, 0);
          at[s]--;
        end
        continue;
      end
      if (slot_pos == 0) begin
        // A new 64-octet slot: 10 and 11 cycles alternately (10.5 cycles at 25G).
        slot_len = slot_odd ? 11 : 10;
        slot_odd = ~slot_odd;
        for (int s = 0; s < NSRC; s++) begin
          if (mode == 1) at[s] = ($urandom_range(99) < prob[s]) ? $urandom_range(slot_len - 1)
              : -1;
          else at[s] = 0;
        end
      end
      for (int s = 0; s < NSRC; s++) if (at[s] == slot_pos) begin
        if (mode == 1) drive_src(s, 0);
        else if (mode == 2) drive_src(s, (s == 4 || (s == 2 && slot_odd)) ? 2 : 1);
        else if (mode == 3) begin
          if (s == 2) drive_src(s, 2);
        end
      end
      slot_pos = (slot_pos + 1 == slot_len) ? 0 : slot_pos + 1;
    end
  end

  // Bursts: n records in consecutive cycles on the given sources (mode 4).
  task automatic burst(int src_mask, int n);
    int o0 = ovf_pulses;
    @(negedge clk);
    for (int s = 0; s < NSRC; s++) at[s] = src_mask[s] ? n : 0;
    mode = 4;
    idle_cycles(n + 1);
    mode = 0;
    idle_cycles(30);
    if (ovf_pulses != o0)
      $display("INFO  burst of %0d records on sources 0x%02x: %0d event-lost pulses", n,
               src_mask, ovf_pulses - o0);
  endtask

  // Stops the sources and waits until every event has been counted.
  task automatic drain();
    mode = 0;
    idle_cycles(400);
  endtask

  // ---------------------------------------------------------------- checks
  task automatic check_all(string when);
    bit [63:0] v;
    int bad = 0;
    foreach (m.all_offs[i]) begin
      bit [11:0] off = m.all_offs[i];
      rd64(off, v);
      if (v != m.expected(off)) begin
        bad++;
        err($sformatf("%s: %s = %0d, model %0d", when, vg_stats_model::name(off), v,
                      m.expected(off)));
      end
    end
    $display("INFO  %s: %0d counters compared, %0d mismatches, %0d events so far", when,
             m.all_offs.size(), bad, m.events);
  endtask

  task automatic check_status_clean(string when);
    bit [31:0] q;
    rd(A_STATUS, q);
    if (q[3]) err({when, ": STATUS.OVERFLOW set"});
    rd(A_OVF, q);
    if (q != 0) err($sformatf("%s: STATS_OVF_COUNT = %0d", when, q));
  endtask

  task automatic wait_status_clear(int bitn, string what);
    bit [31:0] q;
    int n = 0;
    do begin
      rd(A_STATUS, q);
      n++;
    end while (q[bitn] && n < 2000);
    if (q[bitn]) err({what, " never ended"});
  endtask

  task automatic clear_idle();
    wr(A_CMD, 32'h2);
    wait_status_clear(2, "CLEAR sweep");
    m.clear_all();
  endtask

  task automatic snapshot_and_check(string when, bit during_traffic);
    bit [31:0] q;
    bit [63:0] v;
    int bad = 0;
    int p0 = snap_pulses;
    snap_taken = 0;
    wr(A_CMD, 32'h1);
    if (!snap_taken) err("bench: SNAPSHOT write not seen");
    do rd(A_STATUS, q); while (!q[0] && q[1]);
    if (!q[0]) err({when, ": SNAP_DONE not set after the snapshot"});
    if (during_traffic) drain();
    if (snap_pulses != p0 + 1)
      err($sformatf("%s: %0d snapshot-done pulses, expected 1", when, snap_pulses - p0));
    wr(A_CTRL, 32'h2);
    foreach (m.all_offs[i]) begin
      bit [11:0] off = m.all_offs[i];
      rd64(off, v);
      if (v != snap_exp[off]) begin
        bad++;
        err($sformatf("%s: snapshot %s = %0d, expected %0d (records up to the SNAPSHOT cycle)",
                      when, vg_stats_model::name(off), v, snap_exp[off]));
      end
    end
    wr(A_CTRL, 32'h0);
    $display("INFO  %s: snapshot of %0d counters compared, %0d mismatches", when,
             m.all_offs.size(), bad);
  endtask

  // ---------------------------------------------------------------- phases
  task automatic ph_write_read();
    bit [63:0] v;
    bit [63:0] w;
    bit [31:0] q;
    int undef[$] = '{12'h400 + 8 * 24, 12'h400 + 8 * 31, 12'h500 + 8 * 7, 12'h500 + 8 * 15,
                     12'h500 + 8 * 40, 12'h500 + 8 * 63, 12'h800 + 8 * 28, 12'h900 + 8 * 7,
                     12'h900 + 8 * 48, 12'h900 + 8 * 63, 12'h014, 12'h3fc, 12'h700, 12'hc00};
    for (int c = NUM_CLASSES; c < 8; c++) begin
      undef.push_back(12'h500 + 8 * (16 + c));
      undef.push_back(12'h500 + 8 * (32 + c));
      undef.push_back(12'h900 + 8 * (16 + c));
      undef.push_back(12'h900 + 8 * (40 + c));
    end
    foreach (m.all_offs[i]) begin
      w = {$urandom, $urandom};
      wr64(m.all_offs[i], w);
      m.set(m.all_offs[i], w);
    end
    check_all("write/read of every counter");
    // A high-word write is ignored.
    wr(m.all_offs[0] + 12'h4, 32'h1234_5678);
    rd64(m.all_offs[0], v);
    if (v != m.expected(m.all_offs[0])) err("a high-word write changed the counter");
    foreach (undef[i]) begin
      rd(12'(undef[i]), q, 1'b1);
      if (q != 0) err($sformatf("undefined 0x%03x reads 0x%08x", undef[i], q));
      wr(12'(undef[i]), 32'hdead_beef, 1'b1);
    end
    check_all("after undefined accesses");
    clear_idle();
    check_all("after CLEAR (idle)");
  endtask

  task automatic ph_forwarding();
    // One source in consecutive cycles (same counters back to back), two and all sources of
    // one direction at once, then everything.
    for (int s = 0; s < NSRC; s++) burst(1 << s, 8);
    burst(7'b0000011, 8);  // txq + txmm: pipe A, consecutive updates
    burst(7'b0001001, 8);  // txq + tsu
    burst(7'b0000101, 6);  // txq + txfr
    burst(7'b1010000, 6);  // rxm + rxc
    burst(7'b1100000, 8);  // rxm_mm + rxc
    burst(7'b0001111, 2);
    burst(7'b1110000, 2);
    drain();
    check_all("forwarding bursts");
  endtask

  // Reads of the counters a burst is updating, at random offsets into the burst (one
  // source at a time, 8 records in consecutive cycles: within the source FIFO), then reads
  // under the worst-case slots, where pipe A updates in most cycles.
  task automatic rd_bounded(bit [11:0] off, ref bit [63:0] prev[bit [11:0]], input string what);
    bit [63:0] v;
    rd64(off, v);
    if (v < prev[off] || v > m.expected(off))
      err($sformatf("%s: %s = %0d outside [%0d, %0d]", what, vg_stats_model::name(off), v,
                    prev[off], m.expected(off)));
    prev[off] = v;
  endtask

  task automatic ph_read_during_update();
    bit [63:0] prev[bit [11:0]];
    bit [11:0] offs[$] = '{12'h450, 12'h480, 12'h4b0, 12'h400, 12'h408, 12'h510, 12'h580,
                           12'h800, 12'h808, 12'h8c8, 12'h8d0, 12'h980, 12'h9c0};
    int src_of[$] = '{0, 1, 3, 2, 2, 2, 2, 4, 4, 6, 6, 6, 6};
    foreach (m.all_offs[i]) prev[m.all_offs[i]] = m.expected(m.all_offs[i]);
    for (int k = 0; k < 60; k++) begin
      int j = $urandom_range(offs.size() - 1);
      fork
        burst(1 << src_of[j], 8);
        begin
          idle_cycles($urandom_range(12));
          rd_bounded(offs[j], prev, "read during a burst");
        end
      join
    end
    mode = 2;
    repeat (300) begin
      rd_bounded(m.all_offs[$urandom_range(m.all_offs.size() - 1)], prev,
                 "read during worst-case slots");
      idle_cycles($urandom_range(12, 5));
    end
    drain();
    check_all("reads during updates");
  endtask

  // Beyond the page's rates on purpose: every source bursts 8 records in consecutive cycles,
  // three times in a row. Events may be lost; OVERFLOW must then be set, STATS_OVF_COUNT be
  // non-zero and both clear (W1C, write of the counter); the counters are cleared after.
  task automatic ph_overflow_report();
    bit [31:0] q;
    bit [31:0] n;
    int p0 = ovf_pulses;
    allow_ovf = 1;
    repeat (3) begin
      @(negedge clk);
      for (int s = 0; s < NSRC; s++) at[s] = 8;
      mode = 4;
      idle_cycles(9);
    end
    drain();
    rd(A_STATUS, q);
    rd(A_OVF, n);
    $display("INFO  over-rate bursts: %0d event-lost pulses, STATS_OVF_COUNT %0d, OVERFLOW %0b",
             ovf_pulses - p0, n, q[3]);
    if (ovf_pulses != p0) begin
      if (!q[3]) err("events were lost (stats_irq_ev[1]) but STATUS.OVERFLOW is 0");
      if (n < ovf_pulses - p0)
        err($sformatf("STATS_OVF_COUNT %0d below the %0d event-lost pulses", n,
                      ovf_pulses - p0));
      wr(A_STATUS, 32'h8);
      wr(A_OVF, 32'h0);
      rd(A_STATUS, q);
      if (q[3]) err("STATUS.OVERFLOW not cleared by a write of 1");
      rd(A_OVF, q);
      if (q != 0) err("STATS_OVF_COUNT not cleared by a write");
    end else if (q[3] || n != 0) begin
      err("OVERFLOW or STATS_OVF_COUNT set without an event-lost pulse");
    end
    allow_ovf = 0;
    clear_idle();
    check_all("after the over-rate bursts and CLEAR");
  endtask

  task automatic ph_snapshot_burst();
    for (int k = 0; k < 3; k++) begin
      mode = 2;
      idle_cycles(100 + 37 * k);
      snapshot_and_check($sformatf("snapshot during a worst-case burst %0d", k), 1);
      check_all("after the snapshot burst");
    end
    // Snapshot in the middle of consecutive-cycle bursts.
    fork
      burst(7'b1111111, 8);
      begin
        idle_cycles(3);
        snapshot_and_check("snapshot during a consecutive-cycle burst", 1);
      end
    join
    check_all("after the consecutive-cycle snapshot");
  endtask

  task automatic cor_read(bit [11:0] off);
    bit [63:0] v;
    rd64(off, v);
    if (v > m.expected(off))
      err($sformatf("clear-on-read %s = %0d above the model %0d", vg_stats_model::name(off), v,
                    m.expected(off)));
    m.corsum[off] += v;
  endtask

  task automatic ph_cor_traffic();
    mode = 1;
    wr(A_CTRL, 32'h1);
    repeat (300) begin
      cor_read(m.all_offs[$urandom_range(m.all_offs.size() - 1)]);
      idle_cycles($urandom_range(6));
    end
    // Every counter once more, under traffic.
    foreach (m.all_offs[i]) cor_read(m.all_offs[i]);
    wr(A_CTRL, 32'h0);
    drain();
    check_all("clear-on-read under traffic");
  endtask

  task automatic ph_clear_traffic();
    bit [63:0] tot_pre[bit [11:0]];
    bit [63:0] tot_done[bit [11:0]];
    bit [63:0] v;
    int bad = 0;
    for (int k = 0; k < 2; k++) begin
      mode = (k == 0) ? 1 : 2;
      idle_cycles(50);
      foreach (m.all_offs[i]) tot_pre[m.all_offs[i]] = m.tot[m.all_offs[i]];
      idle_cycles(200);
      clr_seen = 0;
      wr(A_CMD, 32'h2);
      if (!clr_seen) err("bench: CLEAR write not seen");
      wait_status_clear(2, "CLEAR sweep under traffic");
      foreach (m.all_offs[i]) tot_done[m.all_offs[i]] = m.tot[m.all_offs[i]];
      idle_cycles(300);
      drain();
      foreach (m.all_offs[i]) begin
        bit [11:0] off = m.all_offs[i];
        bit [63:0] lo = m.tot[off] - tot_done[off];
        bit [63:0] hi = m.tot[off] - tot_pre[off];
        rd64(off, v);
        if (v < lo || v > hi) begin
          bad++;
          err($sformatf("CLEAR under traffic: %s = %0d outside [%0d, %0d]",
                        vg_stats_model::name(off), v, lo, hi));
        end
      end
      $display("INFO  CLEAR under traffic %0d: %0d counters in bounds, %0d outside", k,
               m.all_offs.size() - bad, bad);
      clear_idle();
      check_all("after CLEAR (idle) following the traffic clear");
    end
  endtask

  task automatic ph_carry();
    bit [63:0] v;
    bit [63:0] prev[2];
    bit [11:0] offs[2] = '{12'h400, 12'h408};  // TX_FRAMES, TX_OCTETS
    wr64(offs[0], 64'h0000_0000_ffff_ff00);
    m.set(offs[0], 64'h0000_0000_ffff_ff00);
    wr64(offs[1], 64'h0000_0000_ffff_c000);
    m.set(offs[1], 64'h0000_0000_ffff_c000);
    prev[0] = m.expected(offs[0]);
    prev[1] = m.expected(offs[1]);
    mode = 2;
    repeat (400) begin
      for (int j = 0; j < 2; j++) begin
        rd64(offs[j], v);
        if (v < prev[j] || v > m.expected(offs[j]))
          err($sformatf("carry: %s pair 0x%016x outside [0x%016x, 0x%016x] (torn pair?)",
                        vg_stats_model::name(offs[j]), v, prev[j], m.expected(offs[j])));
        prev[j] = v;
      end
    end
    drain();
    if (m.expected(offs[0]) < 64'h1_0000_0000 || m.expected(offs[1]) < 64'h1_0000_0000)
      err("bench: carry phase did not cross 2^32");
    check_all("low/high atomicity across the carry");
  endtask

  task automatic ph_worst();
    bit [31:0] q;
    mode = 2;
    repeat (1500) begin
      rd(m.all_offs[$urandom_range(m.all_offs.size() - 1)], q);
      idle_cycles(12);
    end
    drain();
    check_status_clean("worst case with software reads");
    check_all("worst case (64-octet slots on every source, PFC all classes)");
    mode = 3;
    idle_cycles(20000);
    drain();
    check_status_clean("back-to-back TX PFC with all classes");
    check_all("back-to-back TX PFC with all classes");
  endtask

  task automatic ph_random(int rounds);
    bit [31:0] q;
    bit [63:0] v;
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < NSRC; s++) prob[s] = $urandom_range(100);
      mode = 1;
      repeat ($urandom_range(400, 100)) begin
        int k = $urandom_range(9);
        bit [11:0] off = m.all_offs[$urandom_range(m.all_offs.size() - 1)];
        if (k < 5) begin
          rd64(off, v);
          if (v > m.expected(off)) err($sformatf("random: %s = %0d above the model %0d",
                                                 vg_stats_model::name(off), v, m.expected(off)));
        end else if (k < 8) begin
          wr(A_CTRL, 32'h1);
          cor_read(off);
          wr(A_CTRL, 32'h0);
        end else begin
          rd(A_STATUS, q);
          if (q[3]) err("random: OVERFLOW set");
        end
        idle_cycles($urandom_range(12));
      end
      if ($urandom_range(1)) snapshot_and_check($sformatf("random round %0d snapshot", r), 1);
      drain();
      check_all($sformatf("random round %0d", r));
      check_status_clean($sformatf("random round %0d", r));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    rb_req = 0;
    rb_wr = 0;
    rb_addr = 0;
    rb_wdata = 0;
    #1 rst_n = 1'b0;
    #10000 rst_n = 1'b1;
    idle_cycles(10);
    check_status_clean("after reset");
    if ($test$plusargs("OVERRATE")) begin
      clear_idle();
      ph_overflow_report();
      ph_random(2);
      finish_test();
    end
    ph_write_read();
    ph_forwarding();
    ph_read_during_update();
    ph_snapshot_burst();
    ph_cor_traffic();
    ph_clear_traffic();
    ph_carry();
    ph_worst();
    ph_random(6);
    check_status_clean("end");
    finish_test();
  end

  task automatic finish_test();
    $display("INFO  events %0d, software operations %0d, longest ack %0d cycles, cycles %0d",
             m.events, sw_ops, max_ack_lat, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask
endmodule
